STORE_BUILD := $(BUILD)/srch_store
STORE_TESTS := random stop full reset
STORE_SEEDS := 1 2 3 4
STORE_ENGINES := 1 2
STORE_VFLAGS := --binary --timing --assert -j $(UNIT_JOBS) -Wno-fatal -Wno-lint -Wno-style \
  --x-initial unique --x-assign unique --top-module gal_srch_store_tb $(BUILD_VFLAGS)
STORE_SRC := rtl/gal_pkg.sv rtl/srch/gal_srch_store.sv dv/chk/gal_srch_store_chk.sv \
  dv/unit/srch/gal_srch_store_tb.sv

.PHONY: test-srch-store

TEST_TARGETS += test-srch-store

# one testbench for each engine count
$(STORE_BUILD)/e%/Vgal_srch_store_tb: $(STORE_SRC)
	@mkdir -p $(STORE_BUILD)
	$(VERILATOR) $(STORE_VFLAGS) +define+GAL_ENGINE_COUNT=$* --Mdir $(STORE_BUILD)/e$* \
	  $(STORE_SRC) > $(STORE_BUILD)/build.e$*.txt 2>&1 \
	  || { tail -40 $(STORE_BUILD)/build.e$*.txt; exit 1; }

# a test passes only with its own pass line and a clean exit, so an assertion, a crash or the
# cycle watchdog fails it
test-srch-store: $(foreach n,$(STORE_ENGINES),$(STORE_BUILD)/e$(n)/Vgal_srch_store_tb)
	@status=0; \
	for engines in $(STORE_ENGINES); do \
	  for test in $(STORE_TESTS); do \
	    for seed in $(STORE_SEEDS); do \
	      out=$(STORE_BUILD)/$$test.e$$engines.$$seed.txt; \
	      timeout 600 $(STORE_BUILD)/e$$engines/Vgal_srch_store_tb +TEST=$$test +SEED=$$seed \
	        +verilator+rand+reset+2 +verilator+seed+$$seed > $$out 2>&1; \
	      rc=$$?; \
	      if [ $$rc -eq 0 ] && grep -q "^TEST srch.store_$$test PASS" $$out \
	        && ! grep -q -E "Assertion failed|%Error" $$out; then \
	        echo "TEST srch.store_$$test.e$$engines.$$seed PASS"; \
	      else \
	        echo "TEST srch.store_$$test.e$$engines.$$seed FAIL (exit $$rc, see $$out)"; \
	        grep -m 5 -E "ERROR|%Error|Assertion" $$out; \
	        status=1; \
	      fi; \
	    done; \
	  done; \
	done; \
	exit $$status
