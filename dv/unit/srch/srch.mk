SRCH_BUILD := $(BUILD)/srch
SRCH_SEEDS := 1 2 3 4 5 6 7 8
SRCH_TESTS := decode_basic decode_overlap gather_error write_error bad_code abort_gather \
  abort_staged abort_decode abort_write abort_at_accept abort_verdict search_basic search_sizes \
  search_threshold search_bad_list search_abort search_full search_abort_list search_abort_sizes \
  search_carry search_random search_engines search_choice search_stop random search_refill \
  store_withdraw reset idle_after store_covers
# one object per generated file, so that a mutant copy recompiles only the files its line
# changes, whatever its job count
SRCH_VFLAGS := --binary --timing --assert -j $(UNIT_JOBS) --output-groups 0 -Wno-fatal \
  -Wno-lint -Wno-style --x-initial unique --x-assign unique --top-module gal_srch_tb \
  $(BUILD_VFLAGS)

.PHONY: test-srch

TEST_TARGETS += test-srch

$(SRCH_BUILD)/obj/Vgal_srch_tb: rtl/gal_pkg.sv rtl/srch/srch.f $(wildcard rtl/srch/*.sv) \
  $(wildcard dv/unit/srch/*.sv*) dv/chk/gal_srch_chk.sv dv/chk/gal_srch_store_chk.sv \
  dv/chk/gal_stream_chk.sv
	@mkdir -p $(SRCH_BUILD)
	$(VERILATOR) $(SRCH_VFLAGS) --Mdir $(SRCH_BUILD)/obj -Idv/unit/srch rtl/gal_pkg.sv \
	  -F rtl/srch/srch.f dv/chk/gal_stream_chk.sv dv/chk/gal_srch_chk.sv \
	  dv/chk/gal_srch_store_chk.sv dv/unit/srch/gal_srch_tb.sv > $(SRCH_BUILD)/build.txt 2>&1 \
	  || { tail -40 $(SRCH_BUILD)/build.txt; exit 1; }

# a test passes only with its own pass line from a run that reached its end, so a crash, an
# assertion or a time-out fails every test of that seed
test-srch: $(SRCH_BUILD)/obj/Vgal_srch_tb
	@status=0; \
	for seed in $(SRCH_SEEDS); do \
	  out=$(SRCH_BUILD)/run.$$seed.txt; \
	  timeout 600 $(SRCH_BUILD)/obj/Vgal_srch_tb +seed=$$seed \
	    +verilator+rand+reset+2 +verilator+seed+$$seed > $$out 2>&1; \
	  rc=$$?; \
	  complete=0; \
	  if grep -q "^srch testbench: [0-9]* errors" $$out; then complete=1; fi; \
	  grep -E "^(overlap|refill|store covers)" $$out | sed "s/^/seed $$seed: /"; \
	  for test in $(SRCH_TESTS); do \
	    if [ $$complete -eq 1 ] && grep -q "^TEST srch_$$test PASS" $$out; then \
	      echo "TEST srch_$$test.$$seed PASS"; \
	    else \
	      echo "TEST srch_$$test.$$seed FAIL (exit $$rc, see $$out)"; \
	      status=1; \
	    fi; \
	  done; \
	  if [ $$rc -ne 0 ]; then status=1; fi; \
	  grep -m 10 -E "ERROR|Error|Assertion|failed" $$out; \
	done; \
	exit $$status

# bounded proof of the checker invariants at depth 27 (a whole DECODE job with its record
# completes at step 26), the buffer rules by induction, and the cover of that job. The build's
# defines are added to every read_slang line, so the proof runs at the engine count of the build
.PHONY: formal-srch

SRCH_FORMAL_DEFINES := $(addprefix -D ,$(BUILD_DEFINES))

formal-srch:
	@mkdir -p $(SRCH_BUILD)/formal
	@status=0; \
	for task in bmc buffers cover; do \
	  if (cd dv/unit/srch && sby --dumpcfg gal_srch.sby $$task | \
	    sed 's/^read_slang /read_slang $(SRCH_FORMAL_DEFINES) /' | \
	    timeout 3600 sby -f -d $(CURDIR)/$(SRCH_BUILD)/formal/$$task) \
	    > $(SRCH_BUILD)/formal/$$task.txt 2>&1 && \
	    grep -q "DONE (PASS" $(SRCH_BUILD)/formal/$$task.txt; then \
	    echo "TEST srch_formal_$$task PASS"; \
	  else \
	    echo "TEST srch_formal_$$task FAIL (see $(SRCH_BUILD)/formal/$$task.txt)"; \
	    status=1; \
	  fi; \
	done; \
	exit $$status
