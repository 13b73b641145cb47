# Unit tests on unit netlists, in the simulator only. The file list names the
# cell models and the routed netlist, or with GATE_NETLIST=synth the
# synthesized one.
LONG_TESTS += demap_gate pilot_gate
demap_gate_TOP := svl_demap
demap_gate_MODULE := test_demap
demap_gate_FILELIST := $(BUILD)/gate/svl_demap_P32.f
pilot_gate_TOP := svl_pilot
pilot_gate_MODULE := test_pilot
pilot_gate_FILELIST := $(BUILD)/gate/svl_pilot_P32.f

sim-demap_gate: $(BUILD)/gate/svl_demap_P32.f
sim-pilot_gate: $(BUILD)/gate/svl_pilot_P32.f
