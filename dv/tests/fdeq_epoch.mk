TESTS += fdeq_epoch
fdeq_epoch_TOP := svl_fdeq
fdeq_epoch_MODULE := test_fdeq_epoch
fdeq_epoch_PARAMS := P=32
fdeq_epoch_RANDOM_INIT := 1

# The same epochs in the large build, kept out of the CI test set
LONG_TESTS += fdeq_epoch96
fdeq_epoch96_TOP := svl_fdeq
fdeq_epoch96_MODULE := test_fdeq_epoch
fdeq_epoch96_PARAMS := P=96
fdeq_epoch96_RANDOM_INIT := 1
