TESTS += cpr_fd cpr_fd96
cpr_fd_TOP := svl_cpr
cpr_fd_MODULE := test_cpr_fd
cpr_fd_PARAMS := P=32 EQ_FD=1
cpr_fd96_TOP := svl_cpr
cpr_fd96_MODULE := test_cpr_fd
cpr_fd96_PARAMS := P=96 EQ_FD=1
cpr_fd_RANDOM_INIT := 1
cpr_fd96_RANDOM_INIT := 1
