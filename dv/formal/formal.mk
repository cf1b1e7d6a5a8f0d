FORMAL_BUILD := $(BUILD)/formal

# unit:task pairs, each one SymbiYosys run with its own time bound in its sby file
FORMAL_PROOFS := sort:rule \
  dma_rd:flight dma_rd:issue dma_rd:address dma_rd:release dma_rd:data dma_rd:cover \
  host:rings host:dispatch host:completion host:cover \
  srch:held srch:buffers srch:jobs srch:writes srch:cover
FORMAL_PROOFS += sort:slots_l2
FORMAL_PROOFS += sort:selection_l2
FORMAL_PROOFS += sort:rule_l4 sort:bridge_l4 sort:witness_l4 sort:bound_l4 sort:row_l4 sort:count_l4
FORMAL_PROOFS += sort:slots_l4
FORMAL_PROOFS += sort:selection_l4
FORMAL_PROOFS += srch_store:order srch_store:order_e1 srch_store:cover
FORMAL_PROOFS += srch_store:cover_withdraw srch_store:cover_wait srch_store:cover_both

# a proof passes only on its own DONE (PASS) line, so a failed, undecided, timed-out or crashed
# run fails; the wall-clock bound here only catches a run that hangs past its own timeout
.PHONY: formal

# the proofs run side by side, and a proof that leaves no result line fails
FORMAL_JOBS ?= $(JOBS)

formal:
	@mkdir -p $(FORMAL_BUILD)
	@rm -f $(FORMAL_BUILD)/*.out $(FORMAL_BUILD)/*.line
	@printf '%s\n' $(FORMAL_PROOFS) | xargs -P $(FORMAL_JOBS) -I{} sh dv/formal/prove.sh {} $(CURDIR)/$(FORMAL_BUILD)
	@for proof in $(FORMAL_PROOFS); do \
	  name=formal_$$(echo $$proof | tr : _); \
	  cat $(FORMAL_BUILD)/$$name.line 2>/dev/null || echo "TEST $$name FAIL (no result line)"; \
	done > $(FORMAL_BUILD)/formal.out
	@cat $(FORMAL_BUILD)/formal.out
	@python3 dv/summarize.py $(FORMAL_BUILD) dv/formal/known_failures.txt
