TESTS += timing_targets
timing_targets_TOP := svl_timing_tb
timing_targets_MODULE := test_timing_targets
timing_targets_PARAMS := P=32
timing_targets_FILELIST := dv/tb/sources.f

# One seed of three large-build sweep points, short enough for CI
TESTS += timing_targets96
timing_targets96_TOP := svl_timing_tb
timing_targets96_MODULE := test_timing_targets
timing_targets96_PARAMS := P=96
timing_targets96_FILELIST := dv/tb/sources.f
