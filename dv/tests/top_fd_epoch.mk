TESTS += top_fd_epoch
top_fd_epoch_TOP := svl_top
top_fd_epoch_MODULE := test_top_fd_epoch
top_fd_epoch_PARAMS := P=32 EQ_FD=1
