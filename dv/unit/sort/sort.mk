SORT_BUILD := $(BUILD)/sort
SORT_TESTS := directed random backtoback reset
SORT_SEEDS := 1 2
SORT_VFLAGS := --binary --timing --assert -j $(UNIT_JOBS) -Wno-fatal -Wno-lint -Wno-style \
  --x-initial unique --x-assign unique --top-module gal_sort_tb

.PHONY: test-sort

TEST_TARGETS += test-sort

$(SORT_BUILD)/obj/Vgal_sort_tb: rtl/gal_pkg.sv rtl/sort/sort.f $(wildcard rtl/sort/*.sv) \
  dv/chk/gal_sort_chk.sv dv/unit/sort/gal_sort_tb.sv
	@mkdir -p $(SORT_BUILD)
	$(VERILATOR) $(SORT_VFLAGS) --Mdir $(SORT_BUILD)/obj rtl/gal_pkg.sv -F rtl/sort/sort.f \
	  dv/chk/gal_sort_chk.sv dv/unit/sort/gal_sort_tb.sv > $(SORT_BUILD)/build.txt 2>&1 \
	  || { tail -40 $(SORT_BUILD)/build.txt; exit 1; }

test-sort: $(SORT_BUILD)/obj/Vgal_sort_tb
	@status=0; \
	for test in $(SORT_TESTS); do \
	  for seed in $(SORT_SEEDS); do \
	    out=$(SORT_BUILD)/$$test.$$seed.txt; \
	    timeout 600 $(SORT_BUILD)/obj/Vgal_sort_tb +TEST=$$test +SEED=$$seed \
	      +verilator+rand+reset+2 +verilator+seed+$$seed > $$out 2>&1; \
	    rc=$$?; \
	    if [ $$rc -eq 0 ] && grep -q "^TEST sort_$$test PASS" $$out; then \
	      echo "TEST sort_$$test.$$seed PASS"; \
	    else \
	      echo "TEST sort_$$test.$$seed FAIL (exit $$rc, see $$out)"; \
	      grep -m 5 -E "ERROR|Error|Assertion" $$out; \
	      status=1; \
	    fi; \
	  done; \
	done; \
	exit $$status
