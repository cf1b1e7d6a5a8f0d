FORMAL_BUILD := $(BUILD)/formal

# unit:task pairs, each one SymbiYosys run with its own time bound in its sby file
FORMAL_PROOFS := sort:rule sort:slots sort:selection \
  dma_rd:flight dma_rd:issue dma_rd:address dma_rd:release dma_rd:data dma_rd:cover \
  host:rings host:dispatch host:completion host:cover \
  srch:held srch:buffers srch:jobs srch:writes srch:cover

# a proof passes only on its own DONE (PASS) line, so a failed, undecided, timed-out or crashed
# run fails; the wall-clock bound here only catches a run that hangs past its own timeout
.PHONY: formal

formal:
	@mkdir -p $(FORMAL_BUILD)
	@rm -f $(FORMAL_BUILD)/*.out
	@for proof in $(FORMAL_PROOFS); do \
	  unit=$${proof%%:*}; task=$${proof##*:}; \
	  name=formal_$${unit}_$${task}; \
	  dir=dv/formal; [ $$unit = srch ] && dir=dv/unit/srch; \
	  log=$(CURDIR)/$(FORMAL_BUILD)/$$name.txt; \
	  start=$$(date +%s); \
	  (cd $$dir && timeout 1800 sby -f -d $(CURDIR)/$(FORMAL_BUILD)/$$name gal_$$unit.sby $$task) \
	    > $$log 2>&1; \
	  rc=$$?; \
	  seconds=$$(( $$(date +%s) - start )); \
	  if [ $$rc -eq 0 ] && grep -q "DONE (PASS" $$log; then \
	    echo "TEST $$name PASS ($$seconds s)"; \
	  else \
	    verdict=$$(grep -o "DONE ([A-Z]*" $$log | tail -1 | cut -c7-); \
	    echo "TEST $$name FAIL ($${verdict:-no result}, exit $$rc, $$seconds s, see $$log)"; \
	  fi; \
	done > $(FORMAL_BUILD)/formal.out
	@cat $(FORMAL_BUILD)/formal.out
	@python3 dv/summarize.py $(FORMAL_BUILD) dv/formal/known_failures.txt
