DMA_BUILD := $(BUILD)/dma
DMA_TESTS := directed outstanding in_flight page gather gather_rate gather_queue gather_latency \
  read_errors error_clients write_errors random reset stall stall_gather fairness
DMA_SEEDS := 1 2 3
DMA_VFLAGS := --binary --timing --assert -j $(UNIT_JOBS) -Wno-fatal -Wno-lint -Wno-style \
  --x-initial unique --x-assign unique --top-module gal_dma_tb

.PHONY: test-dma test-dma-ram

TEST_TARGETS += test-dma test-dma-ram

$(DMA_BUILD)/obj/Vgal_dma_tb: rtl/gal_pkg.sv rtl/dma/dma.f $(wildcard rtl/dma/*.sv) $(wildcard rtl/common/*.sv) $(wildcard dv/unit/dma/*.sv) $(wildcard dv/chk/*.sv)
	@mkdir -p $(DMA_BUILD)
	$(VERILATOR) $(DMA_VFLAGS) --Mdir $(DMA_BUILD)/obj \
	  rtl/gal_pkg.sv -F rtl/common/common.f -F rtl/dma/dma.f \
	  dv/chk/gal_axi_chk.sv dv/chk/gal_stream_chk.sv dv/chk/gal_dma_chk.sv dv/chk/gal_dma_rd_chk.sv dv/chk/gal_dma_wr_chk.sv dv/chk/gal_ram_1r1w_chk.sv \
	  dv/unit/dma/gal_dma_tb_pkg.sv dv/unit/dma/gal_dma_tb_mem.sv \
	  dv/unit/dma/gal_dma_tb.sv dv/unit/dma/gal_dma_tb_bind.sv > $(DMA_BUILD)/build.txt 2>&1 \
	  || { tail -40 $(DMA_BUILD)/build.txt; exit 1; }

test-dma: $(DMA_BUILD)/obj/Vgal_dma_tb
	@status=0; \
	for test in $(DMA_TESTS); do \
	  for seed in $(DMA_SEEDS); do \
	    out=$(DMA_BUILD)/$$test.$$seed.txt; \
	    timeout 600 $(DMA_BUILD)/obj/Vgal_dma_tb +TEST=$$test +SEED=$$seed \
	      +verilator+rand+reset+2 +verilator+seed+$$seed > $$out 2>&1; \
	    rc=$$?; \
	    if [ $$rc -eq 0 ] && grep -q "^TEST dma_$$test PASS" $$out; then \
	      echo "TEST dma_$$test.$$seed PASS"; \
	    else \
	      echo "TEST dma_$$test.$$seed FAIL (exit $$rc, see $$out)"; \
	      grep -m 5 -E "ERROR|Error|Assertion|%Error" $$out; \
	      status=1; \
	    fi; \
	  done; \
	done; \
	exit $$status

# the wrappers against the macro models, and the same test on the behavioral arrays
DMA_RAM_FILES := rtl/common/gal_ram_sp.sv rtl/common/gal_ram_1r1w.sv \
  dv/chk/gal_ram_1r1w_chk.sv dv/unit/dma/gal_ram_tb_sp.sv dv/unit/dma/gal_ram_tb_1r1w.sv \
  dv/unit/dma/gal_ram_tb.sv
DMA_RAM_VFLAGS := --binary --timing --assert -j $(UNIT_JOBS) -Wno-fatal -Wno-lint -Wno-style \
  --x-initial unique --x-assign unique --top-module gal_ram_tb

$(DMA_BUILD)/ram_array/Vgal_ram_tb: $(DMA_RAM_FILES)
	@mkdir -p $(DMA_BUILD)
	$(VERILATOR) $(DMA_RAM_VFLAGS) $(call cov_vflags,dma_ram_array,gal_ram_tb) \
	  --Mdir $(DMA_BUILD)/ram_array $(DMA_RAM_FILES) \
	  > $(DMA_BUILD)/ram_array.txt 2>&1 || { tail -40 $(DMA_BUILD)/ram_array.txt; exit 1; }

$(DMA_BUILD)/ram_macros/Vgal_ram_tb: $(DMA_RAM_FILES) $(wildcard rtl/common/gal_ram_*.sv) $(wildcard rtl/common/macros/*)
	@mkdir -p $(DMA_BUILD)
	$(VERILATOR) $(DMA_RAM_VFLAGS) $(call cov_vflags,dma_ram_macros,gal_ram_tb) \
	  +define+GAL_ASAP7_MACROS --Mdir $(DMA_BUILD)/ram_macros \
	  -F rtl/common/macros/macros.f -F rtl/common/ram_macro.f $(DMA_RAM_FILES) \
	  > $(DMA_BUILD)/ram_macros.txt 2>&1 || { tail -40 $(DMA_BUILD)/ram_macros.txt; exit 1; }

test-dma-ram: $(DMA_BUILD)/ram_array/Vgal_ram_tb $(DMA_BUILD)/ram_macros/Vgal_ram_tb
	@status=0; \
	for build in ram_array ram_macros; do \
	  out=$(DMA_BUILD)/$$build.run.txt; \
	  timeout 300 $(DMA_BUILD)/$$build/Vgal_ram_tb +SEED=1 +verilator+rand+reset+2 \
	    +verilator+seed+1 > $$out 2>&1; \
	  rc=$$?; \
	  if [ $$rc -eq 0 ] && grep -q "^TEST dma_$$build PASS" $$out; then \
	    echo "TEST dma_$$build PASS"; \
	  else \
	    echo "TEST dma_$$build FAIL (exit $$rc, see $$out)"; \
	    grep -m 5 -E "ERROR|Error" $$out; \
	    status=1; \
	  fi; \
	done; \
	exit $$status
