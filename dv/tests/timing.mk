TESTS += timing timing96
timing_TOP := svl_timing_tb
timing_MODULE := test_timing
timing_PARAMS := P=32
timing_FILELIST := dv/tb/sources.f
timing_RANDOM_INIT := 1
timing96_TOP := svl_timing_tb
timing96_MODULE := test_timing96
timing96_PARAMS := P=96
timing96_FILELIST := dv/tb/sources.f
timing96_RANDOM_INIT := 1

# Timing sweep over 200,000 symbols per point, kept out of the CI test set
LONG_TESTS += timing_sweep
timing_sweep_TOP := svl_timing_tb
timing_sweep_MODULE := test_timing_sweep
timing_sweep_PARAMS := P=32
timing_sweep_FILELIST := dv/tb/sources.f

# DGD (symbols) and FORM (trace or det) choose the channel and the detector form of both sweeps, for example
# make timing-sweep DGD=0.5 FORM=det, with no DGD and the trace form when not given. Under DGD the principal
# states of the seeds turn from 45 degrees to random states and to X and Y.
.PHONY: timing-sweep
timing-sweep:
	$(MAKE) sim-timing_sweep BUILD=$(BUILD) TIMING_DGD=$(DGD) TIMING_FORM=$(FORM)

# Large-build sweep, 200,000 symbols per point, also kept out of CI
LONG_TESTS += timing_sweep96
timing_sweep96_TOP := svl_timing_tb
timing_sweep96_MODULE := test_timing_sweep96
timing_sweep96_PARAMS := P=96
timing_sweep96_FILELIST := dv/tb/sources.f

.PHONY: timing-sweep96
timing-sweep96:
	$(MAKE) sim-timing_sweep96 BUILD=$(BUILD) TIMING_DGD=$(DGD) TIMING_FORM=$(FORM)
