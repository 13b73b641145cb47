TESTS += top_fd top_fd96
top_fd_TOP := svl_top
top_fd_MODULE := test_top_fd
top_fd_PARAMS := P=32 EQ_FD=1
top_fd96_TOP := svl_top
top_fd96_MODULE := test_top_fd96
top_fd96_PARAMS := P=96 EQ_FD=1

# Long DGD, 16QAM, latency across reset, relock and mode change, a CD swap on an EB idle and loss of
# signal, both FD builds (5 to 30 minutes each)
LONG_TESTS += top_fd_long top_fd_long96
top_fd_long_TOP := svl_top
top_fd_long_MODULE := test_top_fd_long
top_fd_long_PARAMS := P=32 EQ_FD=1
top_fd_long96_TOP := svl_top
top_fd_long96_MODULE := test_top_fd_long
top_fd_long96_PARAMS := P=96 EQ_FD=1

# X-only dispersion, X restarts, DD-LMS and pilot lock of the FD chain model on the channel of top_fd at
# each step shift (about 2 minutes per step shift, no simulator)
FD_STEPS ?= 9 10 11 12
.PHONY: fd-steps
fd-steps:
	PYTHONPATH=dv:dv/tests $(PYTHON) -m tb.fd_steps --steps $(FD_STEPS)
