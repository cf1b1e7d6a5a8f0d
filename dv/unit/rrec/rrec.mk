RREC_BUILD := $(BUILD)/rrec
RREC_SEEDS := 1 2 3
# one object per generated file, so that a mutant copy recompiles only the files its line
# changes, whatever its job count
RREC_VFLAGS := --binary --timing --assert -j $(UNIT_JOBS) --output-groups 0 -Wno-fatal \
  -Wno-lint -Wno-style --x-initial unique --x-assign unique --top-module gal_rrec_tb \
  $(BUILD_VFLAGS)

.PHONY: test-rrec

TEST_TARGETS += test-rrec

$(RREC_BUILD)/obj/Vgal_rrec_tb: rtl/gal_pkg.sv rtl/rrec/rrec.f $(wildcard rtl/rrec/*.sv) \
  $(wildcard dv/unit/rrec/*.sv) dv/chk/gal_rrec_chk.sv dv/chk/gal_stream_chk.sv
	@mkdir -p $(RREC_BUILD)
	$(VERILATOR) $(RREC_VFLAGS) --Mdir $(RREC_BUILD)/obj rtl/gal_pkg.sv -F rtl/rrec/rrec.f \
	  dv/chk/gal_stream_chk.sv dv/chk/gal_rrec_chk.sv dv/unit/rrec/gal_rrec_tb.sv \
	  > $(RREC_BUILD)/build.txt 2>&1 \
	  || { tail -40 $(RREC_BUILD)/build.txt; exit 1; }

# a run that stops early prints no pass line, so it fails
test-rrec: $(RREC_BUILD)/obj/Vgal_rrec_tb
	@status=0; \
	for seed in $(RREC_SEEDS); do \
	  out=$(RREC_BUILD)/run.$$seed.txt; \
	  timeout 600 $(RREC_BUILD)/obj/Vgal_rrec_tb +seed=$$seed \
	    +verilator+rand+reset+2 +verilator+seed+$$seed > $$out 2>&1; \
	  rc=$$?; \
	  grep -E "^rrec (stream|fills|directed)" $$out | sed "s/^/seed $$seed: /"; \
	  if [ $$rc -eq 0 ] && grep -q "^TEST rrec PASS" $$out \
	    && ! grep -q -E "Assertion failed|%Error" $$out; then \
	    echo "TEST rrec.$$seed PASS"; \
	  else \
	    echo "TEST rrec.$$seed FAIL (exit $$rc, see $$out)"; \
	    grep -m 10 -E "ERROR|%Error|Assertion" $$out; \
	    status=1; \
	  fi; \
	done; \
	exit $$status

# channel deinterleaver of uplink segments, against the interleaver of dv/py/enc_ref.py
DEINT_BUILD := $(BUILD)/rrec_deint
DEINT_VFLAGS := --binary --timing --assert -j $(UNIT_JOBS) -Wno-fatal -Wno-lint -Wno-style \
  --x-initial unique --x-assign unique --top-module gal_rrec_deint_tb $(BUILD_VFLAGS)
DEINT_SOURCES := rtl/rrec/gal_rrec_deint_window.sv rtl/rrec/gal_rrec_deint_banks.sv \
  rtl/rrec/gal_rrec_deint.sv

.PHONY: test-rrec-deint

TEST_TARGETS += test-rrec-deint

$(DEINT_BUILD)/obj/Vgal_rrec_deint_tb: rtl/gal_pkg.sv $(DEINT_SOURCES) rtl/common/gal_ram_1r1w.sv \
  rtl/common/gal_ram_1r1w_macro.sv dv/unit/rrec/gal_rrec_deint_tb.sv dv/chk/gal_rrec_deint_chk.sv \
  dv/chk/gal_stream_chk.sv
	@mkdir -p $(DEINT_BUILD)
	$(VERILATOR) $(DEINT_VFLAGS) --Mdir $(DEINT_BUILD)/obj rtl/gal_pkg.sv \
	  rtl/common/gal_ram_1r1w.sv rtl/common/gal_ram_1r1w_macro.sv $(DEINT_SOURCES) \
	  dv/chk/gal_stream_chk.sv dv/chk/gal_rrec_deint_chk.sv dv/unit/rrec/gal_rrec_deint_tb.sv \
	  > $(DEINT_BUILD)/build.txt 2>&1 \
	  || { tail -40 $(DEINT_BUILD)/build.txt; exit 1; }

# each seed draws its own lengths, first lanes and reset points
test-rrec-deint: $(DEINT_BUILD)/obj/Vgal_rrec_deint_tb
	@status=0; \
	for seed in $(RREC_SEEDS); do \
	  cases=$(DEINT_BUILD)/cases.$$seed.txt; \
	  out=$(DEINT_BUILD)/run.$$seed.txt; \
	  python3 dv/unit/rrec/gal_rrec_deint_cases.py --seed $$seed --out $$cases > /dev/null \
	    || { echo "TEST rrec_deint.$$seed FAIL (case generator)"; status=1; continue; }; \
	  timeout 600 $(DEINT_BUILD)/obj/Vgal_rrec_deint_tb +seed=$$seed +cases=$$cases \
	    +verilator+rand+reset+2 +verilator+seed+$$seed > $$out 2>&1; \
	  rc=$$?; \
	  grep -E "^rrec_deint (cases|timing|rate)" $$out | grep -v "^rrec_deint rate case E=" \
	    | sed "s/^/seed $$seed: /"; \
	  if [ $$rc -eq 0 ] && grep -q "^TEST rrec_deint PASS" $$out \
	    && ! grep -q -E "Assertion failed|%Error" $$out; then \
	    echo "TEST rrec_deint.$$seed PASS"; \
	  else \
	    echo "TEST rrec_deint.$$seed FAIL (exit $$rc, see $$out)"; \
	    grep -v "^ERROR rate" $$out | grep -m 10 -E "ERROR|%Error|Assertion"; \
	    status=1; \
	  fi; \
	  if [ $$rc -eq 0 ] && grep -q "^TEST rrec_deint_rate PASS" $$out; then \
	    echo "TEST rrec_deint_rate.$$seed PASS"; \
	  else \
	    echo "TEST rrec_deint_rate.$$seed FAIL (exit $$rc, see $$out)"; \
	    grep -m 10 "^ERROR rate" $$out; \
	    status=1; \
	  fi; \
	done; \
	exit $$status
