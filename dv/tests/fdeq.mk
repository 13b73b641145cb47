TESTS += fdeq fdeq96
fdeq_TOP := svl_fdeq
fdeq_MODULE := test_fdeq
fdeq_PARAMS := P=32
fdeq_RANDOM_INIT := 1
fdeq96_TOP := svl_fdeq
fdeq96_MODULE := test_fdeq96
fdeq96_PARAMS := P=96
fdeq96_RANDOM_INIT := 1

# Closed-loop convergence from the spike at two DGDs, kept out of the CI test set
LONG_TESTS += fdeq_converge
fdeq_converge_TOP := svl_fdeq
fdeq_converge_MODULE := test_fdeq_converge
fdeq_converge_PARAMS := P=32
