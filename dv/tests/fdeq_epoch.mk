TESTS += fdeq_epoch
fdeq_epoch_TOP := svl_fdeq
fdeq_epoch_MODULE := test_fdeq_epoch
fdeq_epoch_PARAMS := P=32
fdeq_epoch_RANDOM_INIT := 1
