GATE_BUILD := $(BUILD)/gate

# the final netlist of the unit's layout, else the netlist of its layout's or its own synthesis
GATE_NETLIST ?= $(firstword $(wildcard \
  $(PNR_WORK)/results/asap7/$(UNIT)/base/6_final.v \
  $(PNR_WORK)/results/asap7/$(UNIT)/base/1_2_yosys.v \
  $(abspath $(BUILD)/synth/$(UNIT))/results/asap7/$(UNIT)/base/1_2_yosys.v))

.PHONY: gate-reset

gate-reset:
	@test -n "$(GATE_NETLIST)" || { echo "TEST gate_reset_$(UNIT) FAIL" \
	  "(no netlist of $(UNIT) in build/pnr or build/synth)"; exit 1; }
	python3 dv/gate/gate_reset.py --unit $(UNIT) --netlist $(abspath $(GATE_NETLIST)) \
	  --cells $(FLOW_HOME)/platforms/asap7/verilog/stdcell --out $(abspath $(GATE_BUILD)/$(UNIT))
