TESTS += top_slip_reach top_slip_reach96
top_slip_reach_TOP := svl_top
top_slip_reach_MODULE := test_top_slip_reach
top_slip_reach_PARAMS := P=32
top_slip_reach96_TOP := svl_top
top_slip_reach96_MODULE := test_top_slip_reach96
top_slip_reach96_PARAMS := P=96
