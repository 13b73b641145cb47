TESTS += regs_header
regs_header_TOP := svl_top
regs_header_MODULE := test_regs_header
regs_header_PARAMS := P=32
