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

# One unit test for each further unit netlist. The timing testbench holds the
# netlists of the interpolator, the elastic buffer and the timing loop. The
# front end and the estimator also take the netlists of reduced sizes (P).
LONG_TESTS += timing_gate foe_gate fe_gate
timing_gate_TOP := svl_timing_tb
timing_gate_MODULE := test_timing
timing_gate_PARAMS := P=32
timing_gate_FILELIST := $(BUILD)/gate/svl_timing_P32.f
foe_gate_TOP := svl_foe
foe_gate_MODULE := test_foe
foe_gate_FILELIST := $(BUILD)/gate/svl_foe_P$(P).f
fe_gate_TOP := svl_fe
fe_gate_MODULE := test_fe
fe_gate_FILELIST := $(BUILD)/gate/svl_fe_P$(P).f

sim-timing_gate: $(BUILD)/gate/svl_timing_P32.f
sim-timing_gate: export COCOTB_TESTCASE := test_loop_bittrue
sim-foe_gate: $(BUILD)/gate/svl_foe_P$(P).f
sim-foe_gate: export COCOTB_TESTCASE := test_bit_true
sim-fe_gate: $(BUILD)/gate/svl_fe_P$(P).f
sim-fe_gate: export COCOTB_TESTCASE := test_deskew
