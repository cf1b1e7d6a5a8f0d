SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c
export TMPDIR := /tmp

BUILD := build
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

TOP := gal_top
RTL_F := rtl/gal.f

# a named build of gal_pkg from syn/builds.mk (make test-rrec LAYOUT_BUILD=n128), or its defines
# given whole (BUILD_DEFINES="GAL_LIST_MAX=4"); full size when neither is given
include syn/builds.mk
LAYOUT_BUILD ?=
ifneq ($(LAYOUT_BUILD),)
ifeq ($(origin BUILD_DEFINES_$(LAYOUT_BUILD)),undefined)
$(error LAYOUT_BUILD=$(LAYOUT_BUILD) is not a build of syn/builds.mk)
endif
endif
BUILD_DEFINES ?= $(BUILD_DEFINES_$(LAYOUT_BUILD))
BUILD_VFLAGS = $(addprefix +define+,$(BUILD_DEFINES))

# a base size of the build: $(call build_size,GAL_LIST_MAX,8)
build_size = $(or $(patsubst $(1)=%,%,$(filter $(1)=%,$(BUILD_DEFINES))),$(2))

# builds and test runs use every core unless told otherwise
JOBS ?= $(shell nproc)

# a unit testbench's code is mostly one large file, and the test stage runs several of them
# side by side, so each unit build takes at most two jobs
UNIT_JOBS ?= $(if $(filter 1,$(JOBS)),1,2)

# generated C++ goes through ccache where the machine has it, so a mutant copy reuses the
# objects that its one changed line leaves alone
ifneq ($(shell command -v ccache),)
export OBJCACHE := ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR := $(CURDIR)
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime
endif

# each unit and the top level add their test targets here
TEST_TARGETS :=

-include dv/model/model.mk
-include $(sort $(wildcard dv/unit/*/*.mk))
-include dv/tb/tb.mk
-include dv/mutants/mutants.mk
-include dv/formal/formal.mk
include dv/cov/cov.mk
-include dv/gate/gate.mk

# these testbenches take minutes to compile with optimization and seconds to run without it,
# so they and their mutant copies are built at -O0 (OPT comes last on the compile lines of
# Verilator's makefiles). the others lose at -O0 about as much in their runs as they save in
# compile, so they keep Verilator's default
QUICK_OPT ?= -O0
QUICK_BUILDS := $(DMA_BUILD)/obj/Vgal_dma_tb $(DMA_BUILD)/ram_array/Vgal_ram_tb \
  $(DMA_BUILD)/ram_macros/Vgal_ram_tb $(HOST_BUILD)/Vgal_host_tb $(SRCH_BUILD)/obj/Vgal_srch_tb \
  $(ENC_BUILD)/obj/Vgal_enc_tb $(ENC_BUILD)/cons/Vgal_enc_tb
$(QUICK_BUILDS): export OPT := $(QUICK_OPT)

.PHONY: all lint lint-verilator lint-slang lint-builds elab test test-builds synth synth-top pnr \
  pnr-route pnr-report pnr-corners

all: lint test elab

lint: lint-verilator lint-slang lint-builds

lint-verilator:
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) -F $(RTL_F) $(BUILD_VFLAGS)

lint-slang:
	$(SLANG) --top $(TOP) -F $(RTL_F) $(addprefix -D ,$(BUILD_DEFINES))

# every layout build, linted whole
lint-builds: $(addprefix lint-build-,$(LAYOUT_BUILDS))

lint-build-%:
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) -F $(RTL_F) \
	  $(addprefix +define+,$(BUILD_DEFINES_$*))
	$(SLANG) --top $(TOP) -F $(RTL_F) $(addprefix -D ,$(BUILD_DEFINES_$*))

elab:
	@mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/yosys.txt \
	  -p 'read_slang -F $(RTL_F) --top $(TOP) $(addprefix -D ,$(BUILD_DEFINES)); script syn/elab.ys'

TEST_JOBS ?= $(JOBS)
TEST_FIRST := test-top test-engine test-enc test-crc test-dma
TEST_ORDER = $(foreach t,$(TEST_FIRST),$(filter $(t),$(TEST_TARGETS))) $(filter-out $(TEST_FIRST),$(TEST_TARGETS))

# targets run side by side, each into its own file, and are printed in order
test:
	@mkdir -p $(BUILD)/test
	@rm -f $(BUILD)/test/*.out $(BUILD)/test/*.seconds
	@rm -rf $(COV_DATA)
	@printf '%s\n' $(TEST_ORDER) | xargs -P $(TEST_JOBS) -I{} sh -c \
	  'start=$$(date +%s); \
	  $(MAKE) --no-print-directory {} > $(BUILD)/test/{}.out 2>&1 || echo "TEST {} FAIL (target exited non-zero)" >> $(BUILD)/test/{}.out; \
	  echo "$$(( $$(date +%s) - start )) s" > $(BUILD)/test/{}.seconds'
	@for t in $(TEST_TARGETS); do echo "== $$t ($$(cat $(BUILD)/test/$$t.seconds))"; cat $(BUILD)/test/$$t.out; done
	@python3 dv/summarize.py $(BUILD)/test dv/known_failures.txt

# unit tests of the layout units at their layout builds, each build in its own folder. Not part
# of test or CI
BUILD_TESTS_list2-n128 := test-engine
BUILD_TESTS_list2-n64 := test-crc
BUILD_TESTS_list1-n128 := test-engine
BUILD_TESTS_list1-n64 := test-crc
BUILD_TESTS_n128 := test-rrec
BUILD_TESTS_enc-n128 := test-cons test-enc
BUILD_TESTS_basestation := test-rrec test-cons test-crc test-engine test-host test-enc

test-builds:
	@status=0; \
	$(foreach b,$(LAYOUT_BUILDS),for t in $(BUILD_TESTS_$(b)); do \
	  echo "== $$t at $(b)"; \
	  $(MAKE) --no-print-directory $$t LAYOUT_BUILD=$(b) BUILD=$(BUILD)/builds/$(b) || status=1; \
	done; ) \
	exit $$status

# the rtl folder of a unit or of one of its parts: gal_enc_load is built from rtl/enc/enc.f
unit_dir = $(word 2,$(subst _, ,$(1)))

# layout of one unit from the shared config: make pnr UNIT=gal_sort
UNIT ?= gal_sort
UNIT_DIR ?= $(call unit_dir,$(UNIT))
FLOW_HOME ?= /opt/orfs/flow
NUM_CORES ?= 4

PNR_WORK = $(abspath $(BUILD)/pnr/$(UNIT))
PNR_FLOW = $(MAKE) -C $(PNR_WORK) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath syn/config.mk) DESIGN_NAME=$(UNIT) \
  UNIT_F=$(abspath rtl/$(UNIT_DIR)/$(UNIT_DIR).f) \
  WORK_HOME=$(PNR_WORK) GAL_LAYOUT=1 NUM_CORES=$(NUM_CORES)

pnr:
	@mkdir -p $(PNR_WORK)
	$(PNR_FLOW)
	$(PNR_FLOW) run RUN_SCRIPT=$(abspath syn/pnr_corners.tcl) RUN_LOG_NAME_STEM=corners
	python3 syn/pnr_report.py $(PNR_WORK) $(UNIT)

# detailed routing and the later stages of a run whose global route is in PNR_WORK
pnr-route:
	$(PNR_FLOW) do-5_2_route do-5_3_fillcell do-5_route do-5_route.sdc do-finish
	$(PNR_FLOW) run RUN_SCRIPT=$(abspath syn/pnr_corners.tcl) RUN_LOG_NAME_STEM=corners
	python3 syn/pnr_report.py $(PNR_WORK) $(UNIT) --target '`pnr-route UNIT=$(UNIT)`'

# the layout row of a finished run: make pnr-report UNIT=<module>
pnr-report:
	python3 syn/pnr_report.py $(PNR_WORK) $(UNIT)

# the corner report of a finished run again, against the tree's SDC, and its row:
# make pnr-corners UNIT=<module>. the old report goes first, because it is newer than the final
# database and would pass for a new one if the step did not start
pnr-corners:
	rm -f $(PNR_WORK)/reports/asap7/$(UNIT)/base/pnr_corners.rpt
	$(PNR_FLOW) run RUN_SCRIPT=$(abspath syn/pnr_corners.tcl) RUN_LOG_NAME_STEM=corners
	python3 syn/pnr_report.py $(PNR_WORK) $(UNIT) --target '`pnr-corners UNIT=$(UNIT)`'

# synthesis and pre-placement timing of the whole design or of one unit:
# make synth [SYNTH_TOP=<module>] [LAYOUT_BUILD=<build>]
SYNTH_TOP ?= $(TOP)
SYNTH_F = $(if $(filter $(TOP),$(SYNTH_TOP)),$(RTL_F),rtl/$(call unit_dir,$(SYNTH_TOP))/$(call unit_dir,$(SYNTH_TOP)).f)
SYNTH_SUFFIX = $(if $(LAYOUT_BUILD),-$(LAYOUT_BUILD))
SYNTH_WORK = $(abspath $(BUILD)/synth/$(SYNTH_TOP)$(SYNTH_SUFFIX))
SYNTH_FLOW = $(MAKE) -C $(SYNTH_WORK) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath syn/config.mk) DESIGN_NAME=$(SYNTH_TOP) \
  UNIT_F=$(abspath $(SYNTH_F)) SYNTH_HIERARCHICAL=1 \
  WORK_HOME=$(SYNTH_WORK) NUM_CORES=$(NUM_CORES) $(if $(LAYOUT_BUILD),LAYOUT_BUILD=$(LAYOUT_BUILD))

SYNTH_RTL = rtl/gal_pkg.sv rtl/common \
  $(if $(filter $(TOP),$(SYNTH_TOP)),rtl,rtl/$(call unit_dir,$(SYNTH_TOP)))

synth:
	@mkdir -p $(SYNTH_WORK)
	@echo "$$(git log -1 --format=%h -- $(SYNTH_RTL))$$(git diff --quiet HEAD -- $(SYNTH_RTL) \
	  || echo ' with uncommitted changes')" > $(SYNTH_WORK)/rtl_commit
	$(SYNTH_FLOW) synth
	$(SYNTH_FLOW) run RUN_SCRIPT=$(abspath syn/timing.tcl) RUN_LOG_NAME_STEM=timing \
	  OPENROAD_HIERARCHICAL=1 > $(SYNTH_WORK)/timing.txt
	@grep -A3 '^worst setup slack' $(SYNTH_WORK)/timing.txt

# whole-design timing from the unit netlists: make synth-top [SYNTH_KEEP=<modules>]
SYNTH_UNITS := gal_host gal_dma gal_srch gal_rrec gal_cons gal_tree gal_node gal_sort gal_crc gal_enc
STA ?= sta

# a unit in SYNTH_KEEP is timed from the netlist it has, even if its sources are newer
SYNTH_KEEP ?=

unit_netlist = $(abspath $(BUILD)/synth/$(1)$(SYNTH_SUFFIX))/results/asap7/$(1)/base/1_2_yosys.v
unit_sources = rtl/gal_pkg.sv $(shell syn/files.sh rtl/common/common.f) \
  $(shell syn/files.sh rtl/$(patsubst gal_%,%,$(1))/$(patsubst gal_%,%,$(1)).f)

# a kept unit without a netlist stops the run rather than synthesizing into a build that may
# belong to another tree
define unit_synth_rule
$(call unit_netlist,$(1)): $(if $(filter $(1),$(SYNTH_KEEP)),,$(call unit_sources,$(1)))
	$(if $(filter $(1),$(SYNTH_KEEP)),@echo "no netlist of $(1) to keep: $$@"; exit 1,$$(MAKE) --no-print-directory synth SYNTH_TOP=$(1))
endef
$(foreach unit,$(SYNTH_UNITS),$(eval $(call unit_synth_rule,$(unit))))

# gal_top's own cells, with the units as black boxes. it is flattened, because the flow's
# hierarchy pass refuses a black box that has no cost
SHELL_WORK = $(abspath $(BUILD)/synth-top/$(TOP)$(SYNTH_SUFFIX))
SHELL_SYNTH = $(SHELL_WORK)/results/asap7/$(TOP)/base/1_2_yosys.v
SHELL_NETLIST = $(SHELL_WORK)/$(TOP).v
SYNTH_NETLISTS = $(foreach unit,$(SYNTH_UNITS),$(call unit_netlist,$(unit))) $(SHELL_NETLIST)

# the black boxes carry every parameter of their modules, which OpenSTA cannot read. gal_top
# overrides none of them, so they are dropped. gal_engine is flattened into the shell, so the
# engine units are named g_engine[<e>].u_engine.u_<unit> in it
$(SHELL_NETLIST): rtl/top/gal_top.sv rtl/top/gal_engine.sv rtl/common/gal_rst_sync.sv rtl/gal_pkg.sv
	@mkdir -p $(SHELL_WORK)
	@echo "$$(git log -1 --format=%h -- $^)$$(git diff --quiet HEAD -- $^ \
	  || echo ' with uncommitted changes')" > $(SHELL_WORK)/rtl_commit
	$(MAKE) -C $(SHELL_WORK) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
	  DESIGN_NAME=$(TOP) UNIT_F=$(abspath $(RTL_F)) SYNTH_BLACKBOXES="$(SYNTH_UNITS)" \
	  SYNTH_HIERARCHICAL=0 WORK_HOME=$(SHELL_WORK) NUM_CORES=$(NUM_CORES) \
	  $(if $(LAYOUT_BUILD),LAYOUT_BUILD=$(LAYOUT_BUILD)) $(SHELL_SYNTH)
	perl -0pe 's/^(  gal_\w+) #\(\n.*?^  \) (\S+ +\()$$/$$1 $$2/gms' $(SHELL_SYNTH) > $@

.NOTPARALLEL: synth-top

# the flow's variables at gal_top: $(call top_flow_var,WC_LIB_FILES)
top_flow_var = $(shell $(MAKE) -s --no-print-directory -C $(SHELL_WORK) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath syn/config.mk) DESIGN_NAME=$(TOP) WORK_HOME=$(SHELL_WORK) \
  print-$(1) | sed -n 's/^$(1): //p')

synth-top: $(SYNTH_NETLISTS)
	$(eval TOP_LIBS := $(call top_flow_var,WC_LIB_FILES))
	$(eval TOP_MIN_LIBS := $(call top_flow_var,BC_LIB_FILES))
	$(eval TOP_PORT_BUFFER := $(call top_flow_var,MIN_BUF_CELL_AND_PORTS))
	TOP_NETLISTS="$^" TOP_LIBS="$(TOP_LIBS)" TOP_MIN_LIBS="$(TOP_MIN_LIBS)" \
	  TOP_PORT_BUFFER="$(TOP_PORT_BUFFER)" TOP_SDC=$(abspath syn/constraint.sdc) \
	  /usr/bin/time -f 'sta peak %M KB, %e s' $(STA) -no_init -no_splash -exit syn/top_timing.tcl \
	  > $(BUILD)/synth-top/timing.txt 2>&1 || { tail -20 $(BUILD)/synth-top/timing.txt; exit 1; }
	python3 syn/top_report.py $(BUILD)/synth-top/timing.txt $(SYNTH_UNITS) --build $(BUILD) \
	  $(if $(LAYOUT_BUILD),--suffix=$(SYNTH_SUFFIX))
