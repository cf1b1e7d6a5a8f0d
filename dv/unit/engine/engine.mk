ENGINE_BUILD := $(BUILD)/engine
ENGINE_TESTS := directed random noisy clean zero ties roots cover abort abort_fg reset bench abandon noise
ENGINE_SEEDS := 1 2
ENGINE_VFLAGS := --binary --timing --assert -j $(JOBS) --output-split 20000 --output-split-cfuncs 2000 \
  --output-groups 0 -MAKEFLAGS "-f $(CURDIR)/dv/tb/tb_cxx.mk" -Wno-fatal -Wno-lint -Wno-style \
  --x-initial unique --x-assign unique --top-module gal_engine_tb \
  -Idv/model -CFLAGS -I$(abspath dv/model) \
  $(BUILD_VFLAGS) $(addprefix -CFLAGS -D,$(filter GAL_NODE_MAX=%,$(BUILD_DEFINES)))
ENGINE_C := dv/model/gal_model.c dv/model/gal_model_dpi.c dv/unit/engine/gal_engine_tb_dpi.c
ENGINE_CHK := dv/chk/gal_tree_chk.sv dv/chk/gal_node_chk.sv dv/chk/gal_sort_chk.sv \
  dv/chk/gal_crc_chk.sv

ENGINE_SOURCES := rtl/gal_pkg.sv -F rtl/common/common.f -F rtl/sort/sort.f -F rtl/node/node.f \
  -F rtl/tree/tree.f -F rtl/crc/crc.f rtl/top/gal_engine.sv $(ENGINE_CHK) \
  dv/unit/engine/gal_engine_tb.sv $(ENGINE_C)
ENGINE_DEPS := rtl/gal_pkg.sv rtl/tree/tree.f rtl/node/node.f rtl/crc/crc.f rtl/common/common.f \
  rtl/top/gal_engine.sv \
  $(wildcard rtl/tree/*.sv rtl/node/*.sv rtl/sort/*.sv rtl/crc/*.sv rtl/common/*.sv) \
  $(wildcard dv/unit/engine/*) $(ENGINE_CHK) \
  $(wildcard dv/model/*.c dv/model/*.h dv/model/*.svh) dv/tb/tb_cxx.mk

.PHONY: test-engine

TEST_TARGETS += test-engine

$(ENGINE_BUILD)/obj/Vgal_engine_tb: $(ENGINE_DEPS)
	@mkdir -p $(ENGINE_BUILD)
	$(VERILATOR) $(ENGINE_VFLAGS) --Mdir $(ENGINE_BUILD)/obj $(ENGINE_SOURCES) \
	  > $(ENGINE_BUILD)/build.txt 2>&1 || { tail -40 $(ENGINE_BUILD)/build.txt; exit 1; }

# the runs go side by side and each prints its lines in one write as it ends, so a mutant
# copy is stopped at the first failing run without waiting for the rest
ENGINE_RUN_JOBS ?= $(JOBS)

test-engine: $(ENGINE_BUILD)/obj/Vgal_engine_tb
	@for test in $(ENGINE_TESTS); do \
	  for seed in $(ENGINE_SEEDS); do \
	    echo "$$test $$seed"; \
	  done; \
	done | xargs -P $(ENGINE_RUN_JOBS) -L 1 sh -c ' \
	  test=$$0; \
	  seed=$$1; \
	  out=$(ENGINE_BUILD)/$$test.$$seed.txt; \
	  trace=$(ENGINE_BUILD)/trace.$$test.$$seed.txt; \
	  rm -f $$trace; \
	  GAL_MODEL_TRACE=$$trace timeout 600 $(ENGINE_BUILD)/obj/Vgal_engine_tb \
	    +TEST=$$test +SEED=$$seed +TRACE=$$trace \
	    +verilator+rand+reset+2 +verilator+seed+$$seed > $$out 2>&1; \
	  rc=$$?; \
	  if [ $$rc -eq 0 ] && grep -q "^TEST engine_$$test PASS" $$out \
	    && ! grep -q -E "Assertion failed|%Error" $$out; then \
	    verdict="TEST engine_$$test.$$seed PASS"; \
	    status=0; \
	  elif [ $$rc -eq 0 ] && grep -q "^TEST engine_$$test SKIP" $$out; then \
	    verdict="TEST engine_$$test.$$seed SKIP"; \
	    status=0; \
	  else \
	    verdict="TEST engine_$$test.$$seed FAIL (exit $$rc, see $$out)"; \
	    status=1; \
	  fi; \
	  lines=$$(grep "^ENGINE" $$out; \
	    echo "$$verdict"; \
	    [ $$status -eq 0 ] || grep -m 5 -E "ERROR|Error|Assertion" $$out); \
	  printf "%s\n" "$$lines"; \
	  exit $$status'
