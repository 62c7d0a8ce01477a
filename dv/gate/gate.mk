# GATE LEVEL
# Netlists of synthesis run in the simulator with the kit's cell models and start unknown. These runs
# are kept out of the test list, because a full-size netlist runs far slower than its RTL.
GATE_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS := $(sort $(wildcard $(GATE_CELL_DIR)/*_RVT_*.v)) $(GATE_CELL_DIR)/empty.v
GATE_TOP_NETLIST ?= $(BUILD)/synth/bnq_top.v
GATE_TC_NETLIST ?= $(BUILD)/synth/bnq_tc_top.v
GATE_UNIT_NETLIST ?= $(BUILD)/pnr/bnq_tc_axi/synth/bnq_tc_axi.v
GATE_TESTS := gate_tcaxi gate_reset_top gate_reset_tc gate_tb_review_streams

.PHONY: $(GATE_TESTS)
$(GATE_TESTS): SIM_FLAGS = $(GATE_SIM_FLAGS)

# $(call gate_netlist,netlist,make command)
define gate_netlist
	@test -s $(1) || { echo "no netlist $(1), run $(2)"; exit 1; }
endef

# The AXI slave's unit test on its own netlist, to measure the rate of a small netlist.
gate_tcaxi:
	$(call gate_netlist,$(GATE_UNIT_NETLIST),make pnr-synth PNR_UNIT=bnq_tc_axi)
	$(call sim_test,$@,dv/gate/tcaxi.f,$(GATE_CELLS) $(GATE_UNIT_NETLIST),bnq_tc_axi_tb,1,,)

# RESET FROM AN UNKNOWN START
gate_reset_top:
	$(call gate_netlist,$(GATE_TOP_NETLIST),make synth)
	$(call sim_test,$@,dv/gate/reset.f,$(GATE_CELLS) $(GATE_TOP_NETLIST),bnq_gate_reset_tb,1,,)

gate_reset_tc:
	$(call gate_netlist,$(GATE_TC_NETLIST),make synth TOP=bnq_tc_top STREAM_F=rtl/bnq_tc.f)
	$(call sim_test,$@,dv/gate/tc_reset.f,$(GATE_CELLS) $(GATE_TC_NETLIST),bnq_gate_tc_reset_tb,1,,)

# TOP-LEVEL TEST
# The shortest top-level test, with the seed and test of tb_review_streams. The testbench names one
# net inside bnq_top, so the netlist's top module is renamed and placed in a shell of the RTL's name.
GATE_SHELL_NETLIST = $(BUILD)/gate/bnq_top_gates.v

gate_tb_review_streams:
	$(call gate_netlist,$(GATE_TOP_NETLIST),make synth)
	@mkdir -p $(dir $(GATE_SHELL_NETLIST))
	sed 's/^module bnq_top(/module bnq_top_gates(/' $(GATE_TOP_NETLIST) > $(GATE_SHELL_NETLIST)
	@test $$(grep -c '^module bnq_top_gates(' $(GATE_SHELL_NETLIST)) -eq 1
	$(call sim_test,$@,dv/gate/tb.f,$(TB_C) $(GATE_CELLS) $(GATE_SHELL_NETLIST),bnq_tb,84,+TEST=review_streams,)
