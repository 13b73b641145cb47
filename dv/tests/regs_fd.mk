TESTS += regs_fd regs_fd96 regs_other
regs_fd_TOP := svl_regs
regs_fd_MODULE := test_regs_fd
regs_fd_PARAMS := P=32 EQ_FD=1
regs_fd96_TOP := svl_regs
regs_fd96_MODULE := test_regs_fd
regs_fd96_PARAMS := P=96 EQ_FD=1
regs_other_TOP := svl_regs
regs_other_MODULE := test_regs_other
regs_other_PARAMS := P=32 EQ_FD=0
regs_fd_RANDOM_INIT := 1
regs_fd96_RANDOM_INIT := 1
regs_other_RANDOM_INIT := 1
