TESTS += pilot_fd pilot_fd96
pilot_fd_TOP := svl_pilot
pilot_fd_MODULE := test_pilot_fd
pilot_fd_PARAMS := P=32 EQ_FD=1
pilot_fd96_TOP := svl_pilot
pilot_fd96_MODULE := test_pilot_fd
pilot_fd96_PARAMS := P=96 EQ_FD=1
pilot_fd_RANDOM_INIT := 1
pilot_fd96_RANDOM_INIT := 1
