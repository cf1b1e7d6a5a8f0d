GATE_BUILD := $(BUILD)/gate

# the build folder whose synthesis and layout results are run, this one unless given
GATE_SOURCE ?= $(BUILD)
GATE_PNR = $(abspath $(GATE_SOURCE)/pnr/$(UNIT))
GATE_UNIT_NETLISTS = $(foreach unit,$(SYNTH_UNITS),$(abspath \
  $(GATE_SOURCE)/synth/$(unit)$(SYNTH_SUFFIX))/results/asap7/$(unit)/base/1_2_yosys.v)
GATE_SHELL = $(abspath $(GATE_SOURCE)/synth-top/$(TOP)$(SYNTH_SUFFIX))/$(TOP).v

# the final netlist of the unit's layout, else the netlist of its layout's or its own synthesis,
# at LAYOUT_BUILD when given. gal_top is run on the unit netlists and its own netlist from
# make synth-top, at LAYOUT_BUILD when given
GATE_SYNTH = $(abspath $(GATE_SOURCE)/synth/$(UNIT)$(SYNTH_SUFFIX))
GATE_NETLIST ?= $(if $(filter $(TOP),$(UNIT)),$(GATE_UNIT_NETLISTS) $(GATE_SHELL),$(firstword \
  $(wildcard $(GATE_PNR)/results/asap7/$(UNIT)/base/6_final.v \
  $(GATE_PNR)/results/asap7/$(UNIT)/base/1_2_yosys.v \
  $(GATE_SYNTH)/results/asap7/$(UNIT)/base/1_2_yosys.v)))

# the file list that port types are read from, of the tree that the netlists were made from
GATE_RTL ?= $(RTL_F)

# a layout is made at the unit's layout build, so its netlists take that build's struct layouts
GATE_DEFINES ?= $(or $(BUILD_DEFINES),$(if $(filter $(GATE_PNR)/%,$(GATE_NETLIST)), \
  $(BUILD_DEFINES_$(LAYOUT_BUILD_$(UNIT)))))

# seconds and GiB of address space for each of iverilog and vvp, 0 for no memory limit
GATE_TIMEOUT ?= 1800
GATE_MEMORY ?= 0

.PHONY: gate-reset

gate-reset:
	@test -n "$(GATE_NETLIST)" || { echo "TEST gate_reset_$(UNIT) FAIL" \
	  "(no netlist of $(UNIT) in $(GATE_SOURCE)/pnr or $(GATE_SOURCE)/synth)"; exit 1; }
	python3 dv/gate/gate_reset.py --unit $(UNIT) --netlist $(abspath $(GATE_NETLIST)) \
	  --rtl $(GATE_RTL) $(addprefix --define ,$(GATE_DEFINES)) \
	  --cells $(FLOW_HOME)/platforms/asap7/verilog/stdcell --out $(abspath $(GATE_BUILD)/$(UNIT)) \
	  --timeout $(GATE_TIMEOUT) --memory $(GATE_MEMORY)

# one top-level test on the whole-design netlist from make synth-top, in Verilator
GATE_DECODE := $(GATE_BUILD)/decode
GATE_TEST ?= decode_latency
GATE_CELLS := $(addprefix $(FLOW_HOME)/platforms/asap7/verilog/stdcell/, \
  asap7sc7p5t_AO_RVT_TT_201020.v asap7sc7p5t_INVBUF_RVT_TT_201020.v \
  asap7sc7p5t_OA_RVT_TT_201020.v asap7sc7p5t_SEQ_RVT_TT_220101.v \
  asap7sc7p5t_SIMPLE_RVT_TT_201020.v empty.v)
GATE_LIMIT = $(if $(filter-out 0,$(GATE_MEMORY)),ulimit -v $$(( $(GATE_MEMORY) * 1048576 )) &&)
GATE_TIME = /usr/bin/time -f '%C: %e s, peak %M KB'

GATE_BIN := $(GATE_DECODE)/obj/Vgal_tb

# the probes bind into gal_engine and gal_srch_store, which the netlists do not contain. the
# tests that read them refuse to run without them
GATE_TB_SRC := $(filter-out %/gal_tb_cover.sv %_probe.sv,$(TB_SRC))

# the netlists' C++ is compiled without optimization. at -O1 a file took 8 s against 1 s, for
# some 600 files at top-small, and a gate-level test runs a few thousand cycles at most
GATE_OPT ?= $(QUICK_OPT)

.PHONY: gate-decode gate-decode-build

# the model is built on its own so that its compile can be held under a lock and the run not.
# gate-decode rebuilds it only when it is missing or older than a netlist
gate-decode-build: $(TB_CASE_FILES) $(TB_DIR)/gal_model.so
	@for netlist in $(GATE_UNIT_NETLISTS) $(GATE_SHELL); do test -f $$netlist \
	  || { echo "TEST gate_$(GATE_TEST) FAIL (missing netlist $$netlist)"; exit 1; }; done
	@rm -rf $(GATE_DECODE)
	@mkdir -p $(GATE_DECODE)
	python3 dv/gate/gate_top.py --rtl rtl/top/gal_top.sv --netlist $(GATE_SHELL) \
	  --testbench $(GATE_TB_SRC) $(wildcard dv/tb/*.svh) \
	  --cells $(GATE_CELLS) \
	  --replace dv/gate/gal_gate_cells.v \
	  --units $(GATE_UNIT_NETLISTS) --out $(abspath $(GATE_DECODE))
	$(GATE_LIMIT) $(GATE_TIME) $(VERILATOR) --cc --exe --main --timing -fno-gate -j $(TB_JOBS) \
	  --hierarchical $(GATE_DECODE)/units.vlt \
	  --output-split 20000 --output-split-cfuncs 2000 --output-groups 0 --x-initial unique \
	  --x-assign unique --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style --top-module gal_tb \
	  -Mdir $(GATE_DECODE)/obj -o Vgal_tb -Idv/tb -Idv/model -CFLAGS "-I$(CURDIR)/dv/model" \
	  $(addprefix -CFLAGS -D,$(TB_MODEL_DEFINES)) $(BUILD_VFLAGS) \
	  $(GATE_DECODE)/cells.v rtl/gal_pkg.sv -F rtl/common/macros/macros.f \
	  $(addprefix $(GATE_DECODE)/,$(addsuffix .v,$(SYNTH_UNITS)) \
	  gal_top_netlist.v gal_top.sv gal_tb_cover.sv) $(GATE_TB_SRC) \
	  $(filter %/gal_axi_chk.sv %/gal_axil_chk.sv,$(TB_CHK)) \
	  $(addprefix $(CURDIR)/,$(TB_C)) > $(GATE_DECODE)/build.txt 2>&1 \
	  || { tail -20 $(GATE_DECODE)/build.txt; exit 1; }
	$(GATE_LIMIT) $(GATE_TIME) $(MAKE) --no-print-directory -C $(GATE_DECODE)/obj -j $(TB_JOBS) \
	  -f Vgal_tb_hier.mk OPT_FAST=$(GATE_OPT) OPT_SLOW=$(GATE_OPT) \
	  >> $(GATE_DECODE)/build.txt 2>&1 \
	  || { tail -20 $(GATE_DECODE)/build.txt; exit 1; }
	@grep -h '^.*: [0-9.]* s, peak' $(GATE_DECODE)/build.txt | sed 's/^\([^ ]*\) .*: /\1: /'

gate-decode: $(TB_CASE_FILES) $(TB_DIR)/gal_model.so
	@stale=0; for netlist in $(GATE_UNIT_NETLISTS) $(GATE_SHELL); do \
	  test $(GATE_BIN) -nt $$netlist || stale=1; done; \
	  test $$stale = 0 || $(MAKE) --no-print-directory gate-decode-build
	$(GATE_LIMIT) $(GATE_TIME) $(GATE_BIN) +TEST=$(GATE_TEST) +SEED=$(TB_SEED) \
	  +verilator+seed+$(TB_SEED) $(TB_RUN) > $(GATE_DECODE)/run.txt 2>&1 || true
	@tail -3 $(GATE_DECODE)/run.txt
	@grep -q "^TEST $(GATE_TEST) PASS" $(GATE_DECODE)/run.txt \
	  && echo "TEST gate_$(GATE_TEST) PASS" || { echo "TEST gate_$(GATE_TEST) FAIL"; exit 1; }
