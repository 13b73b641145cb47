TESTS += top_slip_qam
top_slip_qam_TOP := svl_top
top_slip_qam_MODULE := test_top_slip_qam
top_slip_qam_PARAMS := P=32
