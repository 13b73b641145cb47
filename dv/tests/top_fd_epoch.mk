TESTS += top_fd_epoch
top_fd_epoch_TOP := svl_top
top_fd_epoch_MODULE := test_top_fd_epoch
top_fd_epoch_PARAMS := P=32 EQ_FD=1

# The same cases in the large build, kept out of the CI test set
LONG_TESTS += top_fd_epoch96
top_fd_epoch96_TOP := svl_top
top_fd_epoch96_MODULE := test_top_fd_epoch
top_fd_epoch96_PARAMS := P=96 EQ_FD=1
