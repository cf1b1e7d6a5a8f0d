# line, branch and cover-point data from the test runs themselves: every testbench is built with
# coverage and each run writes its own file under $(COV_DATA); make COV=0 builds without it
COV ?= 1
COV_DIR := $(BUILD)/cov
COV_DATA := $(COV_DIR)/data
COV_MODE := $(COV_DIR)/mode.txt
COV_EXCLUSIONS := dv/cov/exclusions.txt

# $(call cov_vflags,<data file stem>,<testbench top>). the data folder and the file are named
# relative to the tree, because the generated code holds both and a mutant copy with its own
# absolute path would miss ccache on those files. every run starts in the tree
ifeq ($(COV),1)
cov_vflags = --coverage-line --coverage-user +define+GAL_COV_NAME=\"$(1)\" \
  +define+GAL_COV_TOP=$(2) +define+GAL_COV_DIR=\"$(COV_DATA)\" dv/cov/gal_cov_file.sv
else
cov_vflags =
endif

# a change of COV rebuilds every testbench, and a run always finds the data folder
.PHONY: cov-force
cov-force:

$(COV_MODE): cov-force
	@mkdir -p $(COV_DATA)
	@echo 'COV=$(COV)' | cmp -s - $@ || echo 'COV=$(COV)' > $@

# the unit makefiles own their flags, so coverage is added here for each testbench
CRC_VFLAGS += $(call cov_vflags,crc,gal_crc_tb)
RREC_VFLAGS += $(call cov_vflags,rrec,gal_rrec_tb)
DEINT_VFLAGS += $(call cov_vflags,rrec_deint,gal_rrec_deint_tb)
ENGINE_VFLAGS += $(call cov_vflags,engine,gal_engine_tb)
CONS_VFLAGS += $(call cov_vflags,cons,gal_cons_tb)
SORT_VFLAGS += $(call cov_vflags,sort,gal_sort_tb)
SRCH_VFLAGS += $(call cov_vflags,srch,gal_srch_tb)
DMA_VFLAGS += $(call cov_vflags,dma,gal_dma_tb)

$(CRC_BUILD)/obj/Vgal_crc_tb $(RREC_BUILD)/obj/Vgal_rrec_tb $(DEINT_BUILD)/obj/Vgal_rrec_deint_tb \
  $(ENGINE_BUILD)/obj/Vgal_engine_tb \
  $(CONS_BUILD)/obj/Vgal_cons_tb $(SORT_BUILD)/obj/Vgal_sort_tb $(SRCH_BUILD)/obj/Vgal_srch_tb \
  $(DMA_BUILD)/obj/Vgal_dma_tb $(DMA_BUILD)/ram_array/Vgal_ram_tb \
  $(DMA_BUILD)/ram_macros/Vgal_ram_tb $(ENC_BUILD)/obj/Vgal_enc_tb $(ENC_BUILD)/cons/Vgal_enc_tb \
  $(HOST_BUILD)/Vgal_host_tb $(TB_BIN): $(COV_MODE) dv/cov/gal_cov_file.sv

# one data file per run of every test target, so a run that crashed or never ran is missed
COV_EXPECT = $(foreach t,$(TB_TESTS),top.$(t).$(TB_SEED)) \
  $(foreach t,$(ENGINE_TESTS),$(foreach s,$(ENGINE_SEEDS),engine.$(t).$(s))) \
  $(foreach t,$(CRC_TESTS),$(foreach s,$(CRC_SEEDS),crc.$(t).$(s))) \
  $(foreach t,$(DMA_TESTS),$(foreach s,$(DMA_SEEDS),dma.$(t).$(s))) \
  dma_ram_array.1 dma_ram_macros.1 \
  $(foreach t,$(SORT_TESTS),$(foreach s,$(SORT_SEEDS),sort.$(t).$(s))) \
  $(foreach s,$(SRCH_SEEDS),srch.$(s)) $(foreach s,$(RREC_SEEDS),rrec.$(s)) \
  $(foreach s,$(RREC_SEEDS),rrec_deint.$(s)) \
  $(foreach s,$(CONS_SEEDS),cons.$(s)) $(foreach s,$(ENC_SEEDS),enc.$(s)) \
  $(foreach s,$(ENC_CONS_SEEDS),enc_cons.$(s)) \
  host.$(HOST_SEED)

.PHONY: coverage

# reads the data that make test left behind
coverage:
	python3 dv/cov/report.py --data $(COV_DATA) --out $(COV_DIR) --exclusions $(COV_EXCLUSIONS) \
	  --expect $(COV_EXPECT)
