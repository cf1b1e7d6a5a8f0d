MODEL_DIR ?= dv/model
MODEL_BUILD ?= build/model
MODEL_CC ?= gcc
MODEL_CFLAGS ?= -std=c99 -O2 -Wall -Wextra -pedantic -Werror
MODEL_PYTHON ?= python3
MODEL_VERILATOR ?= verilator

MODEL_SRC := $(MODEL_DIR)/gal_model.c $(MODEL_DIR)/gal_float.c
MODEL_HDR := $(MODEL_DIR)/gal_model.h $(MODEL_DIR)/tools/gal_model_rng.h

# C sources for a testbench that imports gal_model_dpi.svh
MODEL_DPI_SRC := $(MODEL_DIR)/gal_model.c $(MODEL_DIR)/gal_model_dpi.c

# error-rate runs: SNR ranges bracket 1% BLER, 6 LSBs per noise sigma, the
# default abandonment threshold unless MODEL_ABANDON overrides it
MODEL_BLER_FRAMES ?= 20000
MODEL_BLER_SCALE ?= 6
MODEL_ABANDON ?=
MODEL_ABANDON_ARG := $(if $(MODEL_ABANDON),--abandon $(MODEL_ABANDON))
MODEL_BLER_512 := --a 40 --e 432 --snr -8.5:-6:0.25
MODEL_BLER_512_AL8 := --a 40 --e 864 --snr -11:-9.5:0.25
MODEL_BLER_512_AL16 := --a 40 --e 1728 --snr -14:-12.5:0.25
MODEL_BLER_128 := --a 16 --e 128 --snr -6.5:-3:0.25
MODEL_BLER_UCI_1024 := --uci --a 400 --e 1024 --snr -3.25:-2:0.25
MODEL_BLER_UCI_256 := --uci --a 16 --e 240 --snr -10.5:-8:0.25
MODEL_NOISE_E := 432 864 1728
MODEL_NOISE_FRAMES ?= 2000

$(MODEL_BUILD)/gal_model_%: $(MODEL_DIR)/tools/gal_model_%.c $(MODEL_SRC) $(MODEL_HDR)
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CC) $(MODEL_CFLAGS) -I$(MODEL_DIR) -o $@ $< $(MODEL_SRC) -lm

$(MODEL_BUILD)/libgal_model.so: $(MODEL_SRC) $(MODEL_DIR)/gal_model_dpi.c $(MODEL_HDR)
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CC) $(MODEL_CFLAGS) -fPIC -shared -I$(MODEL_DIR) \
	  -I$$($(MODEL_VERILATOR) --getenv VERILATOR_ROOT)/include/vltstd \
	  -o $@ $(MODEL_SRC) $(MODEL_DIR)/gal_model_dpi.c -lm

$(MODEL_BUILD)/dpi/Vgal_model_dpi_tb: $(MODEL_DIR)/tools/gal_model_dpi_tb.sv \
  $(MODEL_DIR)/gal_model_dpi.svh $(MODEL_DPI_SRC) $(MODEL_HDR)
	@mkdir -p $(MODEL_BUILD)/dpi
	$(MODEL_VERILATOR) --binary --timing --assert -Wall -j $(UNIT_JOBS) \
	  -I$(MODEL_DIR) -CFLAGS "-I$(abspath $(MODEL_DIR)) -O1" \
	  --top-module gal_model_dpi_tb --Mdir $(MODEL_BUILD)/dpi \
	  $(MODEL_DIR)/tools/gal_model_dpi_tb.sv $(MODEL_DPI_SRC)

.PHONY: model-test model-bler model-bler-512 model-bler-512-al8 model-bler-512-al16
.PHONY: model-bler-128 model-noise model-bler-uci model-bler-uci-1024 model-bler-uci-256

TEST_TARGETS += model-test

model-test: $(MODEL_BUILD)/gal_model_selftest $(MODEL_BUILD)/gal_model_nodecheck \
  $(MODEL_BUILD)/gal_model_cycles $(MODEL_BUILD)/gal_model_ucitest $(MODEL_BUILD)/libgal_model.so \
  $(MODEL_BUILD)/dpi/Vgal_model_dpi_tb
	@rm -f $(MODEL_BUILD)/dpi_case.txt $(MODEL_BUILD)/dpi_uci_case.txt; \
	status=0; \
	run() { \
	  name=$$1; shift; \
	  if "$$@"; then echo "TEST $$name PASS"; else echo "TEST $$name FAIL"; status=1; fi; \
	}; \
	run model-selftest $(MODEL_BUILD)/gal_model_selftest 3000 1; \
	run model-nodecheck $(MODEL_BUILD)/gal_model_nodecheck 300 7; \
	run model-cycles $(MODEL_BUILD)/gal_model_cycles; \
	run model-survey $(MODEL_BUILD)/gal_model_cycles --survey; \
	run model-py3gpp $(MODEL_PYTHON) dv/py/model_check.py \
	  --lib $(MODEL_BUILD)/libgal_model.so --count 600 --seed 1 \
	  --case-file $(MODEL_BUILD)/dpi_case.txt; \
	run model-uci-leaf $(MODEL_BUILD)/gal_model_ucitest 1; \
	run model-uci $(MODEL_PYTHON) dv/py/uci_check.py \
	  --lib $(MODEL_BUILD)/libgal_model.so --count 300 --seed 1 \
	  --case-file $(MODEL_BUILD)/dpi_uci_case.txt; \
	run model-dpi $(MODEL_BUILD)/dpi/Vgal_model_dpi_tb +case=$(MODEL_BUILD)/dpi_case.txt \
	  +uci_case=$(MODEL_BUILD)/dpi_uci_case.txt; \
	exit $$status

model-bler: model-bler-512 model-bler-512-al8 model-bler-512-al16 model-bler-128

model-bler-512: $(MODEL_BUILD)/gal_model_bler
	$(MODEL_BUILD)/gal_model_bler $(MODEL_BLER_512) --frames $(MODEL_BLER_FRAMES) \
	  --scale $(MODEL_BLER_SCALE) --seed 1 $(MODEL_ABANDON_ARG)

model-bler-512-al8: $(MODEL_BUILD)/gal_model_bler
	$(MODEL_BUILD)/gal_model_bler $(MODEL_BLER_512_AL8) --frames $(MODEL_BLER_FRAMES) \
	  --scale $(MODEL_BLER_SCALE) --seed 4 $(MODEL_ABANDON_ARG)

model-bler-512-al16: $(MODEL_BUILD)/gal_model_bler
	$(MODEL_BUILD)/gal_model_bler $(MODEL_BLER_512_AL16) --frames $(MODEL_BLER_FRAMES) \
	  --scale $(MODEL_BLER_SCALE) --seed 5 $(MODEL_ABANDON_ARG)

model-bler-128: $(MODEL_BUILD)/gal_model_bler
	$(MODEL_BUILD)/gal_model_bler $(MODEL_BLER_128) --frames $(MODEL_BLER_FRAMES) \
	  --scale $(MODEL_BLER_SCALE) --seed 2 $(MODEL_ABANDON_ARG)

# uplink jobs at L = 8 against float CA-SCL L = 8 with the same parity-check rule
model-bler-uci: model-bler-uci-1024 model-bler-uci-256

model-bler-uci-1024: $(MODEL_BUILD)/gal_model_bler
	$(MODEL_BUILD)/gal_model_bler $(MODEL_BLER_UCI_1024) --frames $(MODEL_BLER_FRAMES) \
	  --scale $(MODEL_BLER_SCALE) --seed 6

model-bler-uci-256: $(MODEL_BUILD)/gal_model_bler
	$(MODEL_BUILD)/gal_model_bler $(MODEL_BLER_UCI_256) --frames $(MODEL_BLER_FRAMES) \
	  --scale $(MODEL_BLER_SCALE) --seed 7

model-noise: $(MODEL_BUILD)/gal_model_bler
	@status=0; \
	for e in $(MODEL_NOISE_E); do \
	  $(MODEL_BUILD)/gal_model_bler --noise --a 40 --e $$e --frames $(MODEL_NOISE_FRAMES) \
	    --scale $(MODEL_BLER_SCALE) --seed 3 $(MODEL_ABANDON_ARG) || status=1; \
	done; \
	exit $$status
