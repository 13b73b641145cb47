TESTS += cpr_gate cpr_gate96
cpr_gate_TOP := svl_cpr
cpr_gate_MODULE := test_cpr_gate
cpr_gate_PARAMS := P=32
cpr_gate96_TOP := svl_cpr
cpr_gate96_MODULE := test_cpr_gate
cpr_gate96_PARAMS := P=96
