CRC_BUILD := $(BUILD)/crc
CRC_TESTS := clean flips dense lineage crcpos rnti abort accsat reset close abandon abandon_random
CRC_SEEDS := 1 2
CRC_VFLAGS := --binary --timing --assert -j $(UNIT_JOBS) -Wno-fatal -Wno-lint -Wno-style \
  --x-initial unique --x-assign unique --top-module gal_crc_tb \
  $(BUILD_VFLAGS)

# list size, log2 of N and node size of the build, which the case generator fits its decodes to
CRC_BUILD_SIZES := $(call build_size,GAL_LIST_MAX,8) $(call build_size,GAL_DEC_LOG_N_MAX,9) \
  $(call build_size,GAL_NODE_MAX,32)

.PHONY: test-crc

TEST_TARGETS += test-crc

$(CRC_BUILD)/obj/Vgal_crc_tb: rtl/gal_pkg.sv rtl/common/gal_fifo.sv rtl/crc/crc.f \
  $(wildcard rtl/crc/*.sv) dv/chk/gal_crc_chk.sv dv/unit/crc/gal_crc_tb.sv
	@mkdir -p $(CRC_BUILD)
	$(VERILATOR) $(CRC_VFLAGS) --Mdir $(CRC_BUILD)/obj rtl/gal_pkg.sv rtl/common/gal_fifo.sv \
	  -F rtl/crc/crc.f dv/chk/gal_crc_chk.sv dv/unit/crc/gal_crc_tb.sv > $(CRC_BUILD)/build.txt 2>&1 \
	  || { tail -40 $(CRC_BUILD)/build.txt; exit 1; }

# expected flags, stop levels and verdicts come from py3gpp's CRC and interleaver, and from
# the abandonment rule computed in the case generator
test-crc: $(CRC_BUILD)/obj/Vgal_crc_tb
	@status=0; \
	for test in $(CRC_TESTS); do \
	  for seed in $(CRC_SEEDS); do \
	    cases=$(CRC_BUILD)/$$test.$$seed.cases; \
	    out=$(CRC_BUILD)/$$test.$$seed.txt; \
	    if ! python3 dv/unit/crc/gal_crc_cases.py $$test $$seed $$cases $(CRC_BUILD_SIZES) > $$out 2>&1; then \
	      echo "TEST crc_$$test.$$seed FAIL (case generator, see $$out)"; \
	      status=1; \
	      continue; \
	    fi; \
	    if ! grep -q "^case" $$cases; then \
	      echo "TEST crc_$$test.$$seed SKIP (every decode is above the build, $$(head -1 $$cases))"; \
	      continue; \
	    fi; \
	    timeout 600 $(CRC_BUILD)/obj/Vgal_crc_tb +TEST=$$test +SEED=$$seed +CASES=$$cases \
	      +verilator+rand+reset+2 +verilator+seed+$$seed > $$out 2>&1; \
	    rc=$$?; \
	    if [ $$rc -eq 0 ] && grep -q "^TEST crc_$$test PASS" $$out; then \
	      grep "^crc skipped" $$out | grep -v "skipped 0 " | sed "s/^/crc_$$test.$$seed: /"; \
	      echo "TEST crc_$$test.$$seed PASS"; \
	    elif [ $$rc -eq 0 ] && grep -q "^TEST crc_$$test SKIP" $$out; then \
	      echo "TEST crc_$$test.$$seed SKIP ($$(grep -m 1 "left out" $$out))"; \
	    else \
	      echo "TEST crc_$$test.$$seed FAIL (exit $$rc, see $$out)"; \
	      grep -m 5 -E "ERROR|Error|Assertion" $$out; \
	      status=1; \
	    fi; \
	  done; \
	done; \
	exit $$status
