TESTS += tacq tacq96
tacq_TOP := svl_timing_tb
tacq_MODULE := test_tacq
tacq_PARAMS := P=32
tacq_FILELIST := dv/tb/sources.f
tacq96_TOP := svl_timing_tb
tacq96_MODULE := test_tacq
tacq96_PARAMS := P=96
tacq96_FILELIST := dv/tb/sources.f
