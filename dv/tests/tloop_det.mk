# Determinant form of the timing detector: S-curves, parity, reset and form change (tloop_det), and the
# timing targets at half a symbol of DGD on 40,000 symbols a point (timing_dgd).
TESTS += tloop_det tloop_det96 timing_dgd timing_dgd96
tloop_det_TOP := svl_timing_tb
tloop_det_MODULE := test_tloop_det
tloop_det_PARAMS := P=32
tloop_det_FILELIST := dv/tb/sources.f
tloop_det_RANDOM_INIT := 1
tloop_det96_TOP := svl_timing_tb
tloop_det96_MODULE := test_tloop_det
tloop_det96_PARAMS := P=96
tloop_det96_FILELIST := dv/tb/sources.f
tloop_det96_RANDOM_INIT := 1
timing_dgd_TOP := svl_timing_tb
timing_dgd_MODULE := test_timing_dgd
timing_dgd_PARAMS := P=32
timing_dgd_FILELIST := dv/tb/sources.f
timing_dgd96_TOP := svl_timing_tb
timing_dgd96_MODULE := test_timing_dgd
timing_dgd96_PARAMS := P=96
timing_dgd96_FILELIST := dv/tb/sources.f
