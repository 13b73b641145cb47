TESTS += fdeq_filt fdeq_filt96
fdeq_filt_TOP := svl_fdeq_filt_tb
fdeq_filt_MODULE := test_fdeq_filt
fdeq_filt_PARAMS := P=32
fdeq_filt_FILELIST := dv/tb/sources.f
fdeq_filt_RANDOM_INIT := 1
fdeq_filt96_TOP := svl_fdeq_filt_tb
fdeq_filt96_MODULE := test_fdeq_filt
fdeq_filt96_PARAMS := P=96
fdeq_filt96_FILELIST := dv/tb/sources.f
fdeq_filt96_RANDOM_INIT := 1
