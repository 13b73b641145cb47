TESTS += top_slip_idle
top_slip_idle_TOP := svl_top
top_slip_idle_MODULE := test_top_slip_idle
top_slip_idle_PARAMS := P=32
