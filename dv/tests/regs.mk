TESTS += regs
regs_TOP := svl_top
regs_MODULE := test_regs
regs_PARAMS := P=32
