CONS_BUILD := $(BUILD)/cons
CONS_SEEDS := 1 2 3
CONS_CASES := dv/tests/cases/cons_pi.txt dv/tests/cases/cons_enc.txt
CONS_C := dv/model/gal_model.c dv/model/gal_model_dpi.c
CONS_VFLAGS := --binary --timing --assert -j $(UNIT_JOBS) -Wno-fatal -Wno-lint -Wno-style \
  --x-initial unique --x-assign unique --top-module gal_cons_tb -Idv/model \
  -CFLAGS -I$(abspath dv/model) \
  $(BUILD_VFLAGS) $(addprefix -CFLAGS -D,$(filter GAL_NODE_MAX=%,$(BUILD_DEFINES)))
CONS_SRC := rtl/gal_pkg.sv -F rtl/common/common.f -F rtl/cons/cons.f dv/chk/gal_stream_chk.sv \
  dv/chk/gal_cons_chk.sv dv/unit/cons/gal_cons_tb.sv $(CONS_C)
CONS_DEPS := rtl/gal_pkg.sv rtl/cons/cons.f $(wildcard rtl/cons/*.sv) $(wildcard rtl/common/*.sv) \
  $(wildcard dv/unit/cons/*.sv) dv/chk/gal_cons_chk.sv dv/chk/gal_stream_chk.sv \
  dv/model/gal_model_dpi.svh $(CONS_C)

.PHONY: test-cons cons-vectors

TEST_TARGETS += test-cons

# the committed vectors in dv/tests/cases come from this target
cons-vectors:
	python3 dv/py/cons_vectors.py dv/tests/cases 1

$(CONS_BUILD)/obj/Vgal_cons_tb: $(CONS_DEPS)
	@mkdir -p $(CONS_BUILD)
	$(VERILATOR) $(CONS_VFLAGS) --Mdir $(CONS_BUILD)/obj $(CONS_SRC) > $(CONS_BUILD)/build.txt 2>&1 \
	  || { tail -40 $(CONS_BUILD)/build.txt; exit 1; }

# a run that stops early prints no pass line, so it fails
test-cons: $(CONS_BUILD)/obj/Vgal_cons_tb $(CONS_CASES)
	@status=0; \
	for seed in $(CONS_SEEDS); do \
	  variant=obj; \
	  out=$(CONS_BUILD)/run.$$variant.$$seed.txt; \
	  timeout 600 $(CONS_BUILD)/$$variant/Vgal_cons_tb +seed=$$seed \
	    +verilator+rand+reset+2 +verilator+seed+$$seed > $$out 2>&1; \
	  rc=$$?; \
	  grep -E "^cons (build|encoder|skipped|cycles)" $$out | sed "s/^/$$variant seed $$seed: /"; \
	  for test in cons_params cons_build cons_enc cons_mixed; do \
	    if [ $$rc -eq 0 ] && grep -q "^TEST $$test PASS" $$out && grep -q "^TEST cons PASS" $$out \
	      && ! grep -q -E "Assertion failed|%Error" $$out; then \
	      echo "TEST $$test.$$variant.$$seed PASS"; \
	    else \
	      echo "TEST $$test.$$variant.$$seed FAIL (exit $$rc, see $$out)"; \
	      status=1; \
	    fi; \
	  done; \
	  grep -m 10 -E "ERROR|%Error|Assertion" $$out; \
	done; \
	exit $$status
