TB_DIR := $(BUILD)/tb
TB_OBJ := $(TB_DIR)/obj
TB_BIN := $(TB_OBJ)/Vgal_tb
TB_CASES := $(TB_DIR)/cases
TB_SRC := dv/tb/gal_tb_pkg.sv dv/tb/gal_tb_engine_probe.sv dv/tb/gal_tb_store_probe.sv \
	dv/tb/gal_tb_axi_mem.sv dv/tb/gal_tb_axi_mon.sv dv/tb/gal_tb_cover.sv dv/tb/gal_tb.sv
TB_INC := $(wildcard dv/tb/*.svh) dv/model/gal_model_dpi.svh
TB_CHK := $(sort $(wildcard dv/chk/*.sv))
TB_C := $(filter-out dv/model/tools/%,$(sort $(wildcard dv/model/*.c)))
TB_SEED ?= 1
TB_JOBS ?= $(JOBS)
TB_RUN_JOBS ?= $(JOBS)
TB_RUN := +verilator+rand+reset+2 +CASES=$(TB_CASES)

# the model's node size follows the build, so that its schedules stop where gal_cons's do
TB_MODEL_DEFINES := $(filter GAL_NODE_MAX=%,$(BUILD_DEFINES))

# host and memory port tests
TB_TESTS_HOST := reg_access reset_first_access bad_desc desc_fetch_error ring_basic cpl_full \
	cpl_fatal coal_count coal_timer abort_queued reset_traffic reset_quiet reset_encode

# decoder and encoder tests
TB_TESTS_DECODE := decode_clean decode_awgn decode_l1 decode_n32 decode_zero_llr decode_rep_sat \
	decode_b2b decode_latency front_end_time decode_abort decode_bus_error reads_in_flight cpl_order \
	bus_stress ring_priority
TB_TESTS_ENCODE := encode_grid encode_two_seg encode_odd_e encode_bus_error encode_latency split_4k \
	desc_edges encode_abort

# decoder tests on the full node-class set
TB_TESTS_DECODE_FULL := decode_full_clean decode_class_cover decode_full_l1 decode_full_zero \
	decode_full_ties decode_full_rep_sat decode_full_root noise_time

# blind search tests
TB_TESTS_SEARCH := search_bench search_bench_default search_random search_two_sizes search_nested \
	search_size_repeat search_cand_error search_gather_error search_abort search_reset mixed_rings \
	search_cover search_abort_phases search_noise_time search_schedule_reuse threshold_halves

# encoder edges, memory port rules and error responses
TB_TESTS_ENC_AXI := encode_bounds encode_latency_edges encode_strobes encode_one_write \
	encode_bus_errors data_bus_errors axi_rules axi_backpressure encode_abort_write \
	gather_in_flight

# corner cases of the decoder, the search and the reset
TB_TESTS_CORNER := corner_rep_order corner_zero_rule corner_two_sizes corner_abort_sizes \
	corner_reset_async

# ordering, abort, coalescing and reset rules at the ports
TB_TESTS_ORDER := abort_in_flight abort_tail_moves cpl_retry coal_exact index_race tail_back \
	enable_clear fetch_order slot_reuse lite_overlap busy_flags bad_desc_fields cpl_fields \
	reset_async abort_sweep

# searches that decode on two engines at once
TB_TESTS_ENGINE2 := engine2_hit_order engine2_two_sizes engine2_stop engine2_reset \
	engine2_mixed_jobs engine2_stop_random

# the test of the top-small build and its netlists, which also runs at full size
TB_TESTS_GATE := gate_smoke

TB_TESTS := $(TB_TESTS_HOST) $(TB_TESTS_DECODE) $(TB_TESTS_ENCODE) $(TB_TESTS_GATE)
TB_TESTS += $(TB_TESTS_DECODE_FULL) $(TB_TESTS_SEARCH)
TB_TESTS += $(TB_TESTS_ENC_AXI) $(TB_TESTS_CORNER) $(TB_TESTS_ORDER)
TB_TESTS += $(TB_TESTS_ENGINE2)

TB_CASE_FILES := $(addprefix $(TB_CASES)/,decode_clean.txt decode_awgn.txt decode_n32.txt \
	decode_bench.txt decode_long.txt decode_edges.txt encode_grid.txt encode_two_seg.txt \
	encode_odd_e.txt encode_edges.txt encode_latency.txt)
TB_CASE_FILES += $(addprefix $(TB_CASES)/,decode_full.txt decode_cover.txt decode_noise.txt)
TB_CASE_FILES += $(addprefix $(TB_CASES)/,encode_bounds.txt encode_lat_edges.txt encode_strobes.txt)
TB_CASE_FILES += $(TB_CASES)/search_dci.txt $(TB_CASES)/search_bench.txt $(TB_CASES)/search_twin.txt \
	$(TB_CASES)/search_noise.txt
TB_CASE_FILES += $(TB_CASES)/corner_rep.txt
TB_CASE_FILES += $(TB_CASES)/gate_smoke_decode.txt $(TB_CASES)/gate_smoke_encode.txt

TEST_TARGETS += test-top

.PHONY: tb-build tb-ready test-top test-top-3000 test-top-noise test-top-search-noise \
  test-top-search-engines tb-cases

tb-build: $(TB_BIN)

# Verilator's gate pass takes nine tenths of the verilation of this testbench, so it is turned
# off (-fno-gate). verilated alone, then compiled with the flags of dv/tb/tb_cxx.mk
$(TB_BIN): $(TB_SRC) $(TB_INC) $(TB_CHK) $(TB_C) $(shell find rtl -name '*.sv' -o -name '*.f') \
  dv/tb/tb.mk dv/tb/tb_cxx.mk
	@mkdir -p $(TB_OBJ)
	$(VERILATOR) --cc --exe --main --timing --assert -fno-gate -j $(TB_JOBS) --output-split 20000 \
	  --output-split-cfuncs 2000 --output-groups 0 --x-initial unique --x-assign unique \
	  -Wno-fatal $(call cov_vflags,top,gal_tb) --top-module gal_tb -Mdir $(TB_OBJ) -o Vgal_tb \
	  -Idv/tb -Idv/model -CFLAGS "-I$(CURDIR)/dv/model" \
	  $(addprefix -CFLAGS -D,$(TB_MODEL_DEFINES)) $(BUILD_VFLAGS) \
	  -F $(RTL_F) $(TB_CHK) $(TB_SRC) $(addprefix $(CURDIR)/,$(TB_C)) > $(TB_DIR)/build.txt 2>&1 \
	  || (tail -40 $(TB_DIR)/build.txt; exit 1)
	$(MAKE) --no-print-directory -C $(TB_OBJ) -j $(TB_JOBS) -f Vgal_tb.mk -f $(CURDIR)/dv/tb/tb_cxx.mk \
	  >> $(TB_DIR)/build.txt 2>&1 || (tail -40 $(TB_DIR)/build.txt; exit 1)

# top-level test targets may run side by side, so the shared build is made under a lock
tb-ready:
	@mkdir -p $(TB_DIR)
	@flock $(TB_DIR)/build.lock $(MAKE) --no-print-directory $(TB_BIN) $(TB_CASE_FILES) \
	  $(TB_DIR)/gal_model.so

tb-cases: $(TB_CASE_FILES)

$(TB_CASES)/decode_clean.txt: dv/py/gal_cases.py dv/py/nr_polar.py
	@mkdir -p $(TB_CASES)
	python3 dv/py/gal_cases.py decode --count 48 --cycle-modes --seed 11 --out $@

$(TB_CASES)/decode_awgn.txt: dv/py/gal_cases.py dv/py/nr_polar.py
	@mkdir -p $(TB_CASES)
	python3 dv/py/gal_cases.py decode --count 60 --cycle-modes --seed 12 --out $@

$(TB_CASES)/decode_n32.txt: dv/py/gal_cases.py dv/py/nr_polar.py
	@mkdir -p $(TB_CASES)
	python3 dv/py/gal_cases.py decode --count 16 --n32 --seed 13 --out $@

$(TB_CASES)/decode_3000.txt: dv/py/gal_cases.py dv/py/nr_polar.py
	@mkdir -p $(TB_CASES)
	python3 dv/py/gal_cases.py decode --count 3000 --cycle-modes --seed 14 --threshold-share 0.25 \
	  --out $@

$(TB_CASES)/decode_bench.txt: dv/py/gal_cases.py dv/py/nr_polar.py
	@mkdir -p $(TB_CASES)
	python3 dv/py/gal_cases.py decode --count 1 --a 40 --e 432 --list-log2 3 --seed 16 --out $@

$(TB_CASES)/decode_long.txt: dv/py/gal_cases.py dv/py/nr_polar.py
	@mkdir -p $(TB_CASES)
	python3 dv/py/gal_cases.py decode --count 3 --e 8192 --list-log2 3 --seed 17 --out $@

$(TB_CASES)/encode_grid.txt: dv/py/gal_cases.py dv/py/nr_polar.py
	@mkdir -p $(TB_CASES)
	python3 dv/py/gal_cases.py encode --count 60 --seed 15 --out $@

$(TB_CASES)/encode_two_seg.txt: dv/py/gal_cases.py dv/py/nr_polar.py
	@mkdir -p $(TB_CASES)
	python3 dv/py/gal_cases.py encode --seed 18 --out $@ \
	  --pairs 1013 4000 1706 16384 1013 16384 1333 9000 1599 12288 1706 4100 1025 2200

$(TB_CASES)/encode_odd_e.txt: dv/py/gal_cases.py dv/py/nr_polar.py
	@mkdir -p $(TB_CASES)
	python3 dv/py/gal_cases.py encode --seed 19 --out $@ --pairs 1013 4001 1706 16385 400 1501

$(TB_CASES)/decode_edges.txt: dv/py/gal_cases.py dv/py/nr_polar.py
	@mkdir -p $(TB_CASES)
	python3 dv/py/gal_cases.py decode --seed 21 --out $@ \
	  --pairs 1 25 1 8192 140 164 140 8192 12 36 8 32 139 163 64 88

# the last two are CRC6 codes that end in repetition, one at E = N and one below 9/8 N
$(TB_CASES)/encode_edges.txt: dv/py/gal_cases.py dv/py/nr_polar.py
	@mkdir -p $(TB_CASES)
	python3 dv/py/gal_cases.py encode --seed 22 --out $@ \
	  --pairs 12 21 19 28 20 31 1706 1728 1706 16384 1013 1036 359 1088 360 1088 100 8192 12 34 \
	  16 64

$(TB_CASES)/encode_latency.txt: dv/py/gal_cases.py dv/py/nr_polar.py
	@mkdir -p $(TB_CASES)
	python3 dv/py/gal_cases.py encode --seed 20 --out $@ \
	  --pairs 300 1024 300 2000 300 4096 359 8192 100 8192 64 1100

# edges of the encoder's grid, each pair checked against the code it was chosen for
ENC_BOUNDS_DEPS := dv/py/enc_bounds.py dv/py/enc_ref.py dv/py/nr_polar.py dv/py/gal_cases.py

$(TB_CASES)/encode_bounds.txt: $(ENC_BOUNDS_DEPS)
	@mkdir -p $(TB_CASES)
	python3 dv/py/enc_bounds.py bounds --seed 41 --out $@

$(TB_CASES)/encode_lat_edges.txt: $(ENC_BOUNDS_DEPS)
	@mkdir -p $(TB_CASES)
	python3 dv/py/enc_bounds.py latency --seed 42 --out $@

$(TB_CASES)/encode_strobes.txt: $(ENC_BOUNDS_DEPS)
	@mkdir -p $(TB_CASES)
	python3 dv/py/enc_bounds.py strobes --seed 43 --out $@

$(TB_CASES)/decode_full.txt: dv/py/gal_cases.py dv/py/nr_polar.py
	@mkdir -p $(TB_CASES)
	python3 dv/py/gal_cases.py decode --count 40 --cycle-modes --seed 31 --out $@

# together these reach every class at node sizes 8, 16 and 32, and the last four are N=32 codes
# whose root is one node
$(TB_CASES)/decode_cover.txt: dv/py/gal_cases.py dv/py/nr_polar.py
	@mkdir -p $(TB_CASES)
	python3 dv/py/gal_cases.py decode --seed 32 --out $@ \
	  --pairs 131 275 115 388 77 129 139 512 65 256 34 128 57 512 138 386 101 289 41 149 \
	  57 289 135 279 80 184 117 322 66 92 5 32 6 32 7 32 8 32

$(TB_CASES)/decode_noise.txt: dv/py/gal_cases.py dv/py/nr_polar.py
	@mkdir -p $(TB_CASES)
	python3 dv/py/gal_cases.py decode --list-log2 3 --seed 33 --out $@ --pairs 40 432 40 864 40 1728

# repetition codes with seven to 32 copies of every bit
$(TB_CASES)/corner_rep.txt: dv/py/gal_cases.py dv/py/nr_polar.py
	@mkdir -p $(TB_CASES)
	python3 dv/py/gal_cases.py decode --seed 41 --out $@ \
	  --pairs 1 8192 7 8192 8 2048 20 4000 40 8192 64 6000 100 4096 140 8192

# codes of N = 128, one in each rate-matching mode, as the top-small build holds no larger N
$(TB_CASES)/gate_smoke_decode.txt: dv/py/gal_cases.py dv/py/nr_polar.py
	@mkdir -p $(TB_CASES)
	python3 dv/py/gal_cases.py decode --seed 51 --list-log2 1 --out $@ --pairs 16 144 16 108 40 120

$(TB_CASES)/gate_smoke_encode.txt: dv/py/gal_cases.py dv/py/nr_polar.py
	@mkdir -p $(TB_CASES)
	python3 dv/py/gal_cases.py encode --seed 52 --out $@ --pairs 19 144 20 100 60 120

# planted dci codewords, four fixed rntis, every level and a range of sizes
SEARCH_SIZES := 8 20 40 41 57 70 84
SEARCH_PAIRS := $(foreach a,$(SEARCH_SIZES),$(a) 108) \
	$(foreach e,216 432 864 1728,$(foreach a,$(SEARCH_SIZES) 100 140,$(a) $(e)))
$(TB_CASES)/search_dci.txt: dv/py/gal_cases.py dv/py/nr_polar.py
	@mkdir -p $(TB_CASES)
	python3 dv/py/gal_cases.py decode --seed 31 --out $@ --rnti 17921 65535 4660 40000 \
	  --pairs $(SEARCH_PAIRS) $(SEARCH_PAIRS)

$(TB_CASES)/search_bench.txt: dv/py/gal_cases.py dv/py/nr_polar.py
	@mkdir -p $(TB_CASES)
	python3 dv/py/gal_cases.py decode --seed 32 --out $@ --rnti 17921 65535 \
	  --pairs 40 1728 40 864 40 432 40 432

# four codewords per level under one rnti for the search noise-time test
$(TB_CASES)/search_noise.txt: dv/py/gal_cases.py dv/py/nr_polar.py
	@mkdir -p $(TB_CASES)
	python3 dv/py/gal_cases.py decode --seed 35 --out $@ --rnti 17921 \
	  --pairs $(foreach e,432 864 1728,40 $(e) 40 $(e) 40 $(e) 40 $(e))

# codewords that pass at both sizes of a pair, for an al16 candidate and the al8 one nested in it
$(TB_CASES)/search_twin.txt: dv/py/gal_cases.py dv/py/nr_polar.py
	@mkdir -p $(TB_CASES)
	python3 dv/py/gal_cases.py twin --seed 34 --out $@ --e 1728 --rnti 17921 4660 \
	  --pairs 40 57 57 40 41 100 100 41

# the longest runs start first, so that none of them is left to run alone at the end
TB_TESTS_LONG := engine2_stop_random search_noise_time noise_time decode_full_clean \
	decode_class_cover decode_full_ties search_random decode_awgn decode_clean search_bench

# every test prints its own TEST line; a run that ends without one is a failure.
# the tests run side by side and are reported in list order
define tb_run
	@mkdir -p $(TB_DIR)/run
	@printf '%s\n' $(foreach t,$(TB_TESTS_LONG),$(filter $(t),$(1))) \
	  $(filter-out $(TB_TESTS_LONG),$(1)) | xargs -P $(TB_RUN_JOBS) -I{} sh -c '$(TB_BIN) +TEST={} \
	  +SEED=$(TB_SEED) +verilator+seed+$(TB_SEED) $(TB_RUN) $(2) > $(TB_DIR)/run/{}.txt 2>&1' || true
	@for t in $(1); do \
	  grep -E "ERROR" $(TB_DIR)/run/$$t.txt | head -12; \
	  grep -E "^TEST " $(TB_DIR)/run/$$t.txt | sed -E 's/^TEST ([a-z])/TEST top.\1/'; \
	  grep -q "^TEST $$t \(PASS\|FAIL\)" $(TB_DIR)/run/$$t.txt || echo "TEST top.$$t FAIL (no result)"; \
	done
endef

$(TB_DIR)/gal_model.so: $(TB_C) dv/model/gal_model.h
	@mkdir -p $(TB_DIR)
	gcc -O1 -shared -fPIC -Idv/model $(addprefix -D,$(TB_MODEL_DEFINES)) -o $@ \
	  $(filter-out %_dpi.c,$(filter %.c,$^))

test-top: tb-ready
	@python3 dv/py/nr_polar.py > $(TB_DIR)/nr_polar.txt 2>&1 \
	  && echo "TEST top.nr_polar_self_test PASS" || echo "TEST top.nr_polar_self_test FAIL"
	@python3 dv/py/check_model_encode.py $(TB_DIR)/gal_model.so 400 > $(TB_DIR)/model_encode.txt 2>&1 \
	  && echo "TEST top.model_encode_agrees PASS" || echo "TEST top.model_encode_agrees FAIL"
	$(call tb_run,$(TB_TESTS),)

test-top-3000: tb-ready $(TB_CASES)/decode_3000.txt
	$(call tb_run,decode_3000,+MAX_CYCLES=100000000)

NOISE_FRAMES ?= 200

test-top-noise: tb-ready
	$(call tb_run,noise_time,+NOISE_FRAMES=$(NOISE_FRAMES))

SEARCH_NOISE_HYPS ?= 200

test-top-search-noise: tb-ready
	$(call tb_run,search_noise_time,+SEARCH_NOISE_HYPS=$(SEARCH_NOISE_HYPS))

# search_bench at threshold 0 in this build and in the one-engine build, each built in its own
# folder. Both runs reseed the stimulus of each benchmark run from BENCH_RESEED, because the
# random stream otherwise follows the RTL's timing and the second run of each would differ
ENGINE1_BUILD ?= $(BUILD)/builds/engine1
BENCH_RESEED ?= 101
BENCH_ARGS = +TEST=search_bench +SEED=$(TB_SEED) +verilator+seed+$(TB_SEED) \
  +verilator+rand+reset+2 +BENCH_RESEED=$(BENCH_RESEED)

test-top-search-engines: tb-ready
	@$(MAKE) --no-print-directory tb-ready LAYOUT_BUILD=engine1 BUILD=$(ENGINE1_BUILD)
	@mkdir -p $(TB_DIR)/run
	@$(TB_BIN) $(BENCH_ARGS) +CASES=$(TB_CASES) > $(TB_DIR)/run/search_bench_shipped.txt 2>&1 & \
	  $(ENGINE1_BUILD)/tb/obj/Vgal_tb $(BENCH_ARGS) +CASES=$(ENGINE1_BUILD)/tb/cases \
	  > $(TB_DIR)/run/search_bench_engine1.txt 2>&1 & wait
	@grep -h "bench figure\|ERROR" $(TB_DIR)/run/search_bench_shipped.txt \
	  $(TB_DIR)/run/search_bench_engine1.txt | head -20 || true
	python3 dv/py/search_engines.py $(TB_DIR)/run/search_bench_shipped.txt \
	  $(TB_DIR)/run/search_bench_engine1.txt

# UCI_DECODE cases of the build basestation. No top-level test reads them yet, so the test
# target checks the files against the encoder and the validity rule without decoding them
UCI_CASES := $(BUILD)/uci/cases
UCI_PY := dv/py/uci_cases.py dv/py/enc_ref.py dv/py/nr_polar.py
UCI_CASE_FILES := $(addprefix $(UCI_CASES)/,uci_grid.txt uci_directed.txt uci_awgn.txt)

.PHONY: test-uci-cases uci-cases-3000

TEST_TARGETS += test-uci-cases

$(UCI_CASES)/uci_grid.txt: $(UCI_PY)
	@mkdir -p $(UCI_CASES)
	python3 dv/py/uci_cases.py grid --count 120 --seed 61 --out $@

$(UCI_CASES)/uci_directed.txt: $(UCI_PY)
	@mkdir -p $(UCI_CASES)
	python3 dv/py/uci_cases.py directed --seed 62 --out $@

# the first 40 frames of the 3,000-frame run
$(UCI_CASES)/uci_awgn.txt: $(UCI_PY)
	@mkdir -p $(UCI_CASES)
	python3 dv/py/uci_cases.py awgn --count 40 --seed 63 --out $@

$(UCI_CASES)/uci_awgn_3000.txt: $(UCI_PY)
	@mkdir -p $(UCI_CASES)
	python3 dv/py/uci_cases.py awgn --count 3000 --seed 63 --out $@

test-uci-cases: $(UCI_CASE_FILES)
	@python3 dv/py/uci_cases.py check --require-grid $(UCI_CASE_FILES) \
	  > $(BUILD)/uci/check.txt 2>&1; rc=$$?; cat $(BUILD)/uci/check.txt; \
	  if [ $$rc -eq 0 ]; then echo "TEST uci_cases PASS"; else echo "TEST uci_cases FAIL"; exit 1; fi

uci-cases-3000: $(UCI_CASES)/uci_awgn_3000.txt
	@python3 dv/py/uci_cases.py check $< && echo "TEST uci_cases_3000 PASS" \
	  || { echo "TEST uci_cases_3000 FAIL"; exit 1; }
