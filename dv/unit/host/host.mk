HOST_BUILD := $(BUILD)/host
HOST_SEED ?= 1
HOST_RTL := rtl/gal_pkg.sv rtl/common/gal_fifo.sv rtl/common/gal_reg_slice.sv
HOST_SOURCES := $(HOST_RTL) $(wildcard rtl/host/*.sv) rtl/host/host.f dv/chk/gal_host_chk.sv \
    dv/chk/gal_stream_chk.sv dv/unit/host/gal_host_tb.sv

TEST_TARGETS += test-host

.PHONY: test-host

# one object per generated file, so that a mutant copy recompiles only the files its line
# changes, whatever its job count
$(HOST_BUILD)/Vgal_host_tb: $(HOST_SOURCES)
	@mkdir -p $(HOST_BUILD)
	$(VERILATOR) --binary --timing --assert -j $(UNIT_JOBS) --output-groups 0 -Wno-fatal \
	  -Wno-lint -Wno-style --x-initial unique --x-assign unique $(call cov_vflags,host,gal_host_tb) \
	  --top-module gal_host_tb -Mdir $(HOST_BUILD) -o Vgal_host_tb \
	  $(HOST_RTL) -F rtl/host/host.f dv/chk/gal_stream_chk.sv \
	  dv/chk/gal_host_chk.sv dv/unit/host/gal_host_tb.sv > $(HOST_BUILD)/build.txt 2>&1 \
	  || { tail -40 $(HOST_BUILD)/build.txt; exit 1; }

# the register header must compile as C11 with its layout checks
test-host: $(HOST_BUILD)/Vgal_host_tb
	@if gcc -std=c11 -Wall -Wextra -Werror -pedantic -fsyntax-only -x c sw/gal_regs.h; then \
	  echo "TEST host_regs_header PASS"; else echo "TEST host_regs_header FAIL"; fi
	$(HOST_BUILD)/Vgal_host_tb +seed=$(HOST_SEED) +verilator+rand+reset+2 \
	  +verilator+seed+$(HOST_SEED)
