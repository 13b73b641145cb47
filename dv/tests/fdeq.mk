TESTS += fdeq fdeq96
fdeq_TOP := svl_fdeq
fdeq_MODULE := test_fdeq
fdeq_PARAMS := P=32
fdeq96_TOP := svl_fdeq
fdeq96_MODULE := test_fdeq96
fdeq96_PARAMS := P=96
