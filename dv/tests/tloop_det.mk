# Determinant form of the timing detector: parity, reset, form change and centroid (tloop_det), S-curves
# against the model and the float twin (tloop_scurve), and the timing targets at half a symbol of DGD on 40,000
# symbols a point (timing_dgd). The large build runs the targets in CI and the rest by name, and so does the
# trace form on the same channel (timing_dgd_trace).
TESTS += tloop_det tloop_scurve timing_dgd timing_dgd96
LONG_TESTS += tloop_det96 tloop_scurve96 timing_dgd_trace timing_dgd_trace96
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
tloop_scurve_TOP := svl_timing_tb
tloop_scurve_MODULE := test_tloop_scurve
tloop_scurve_PARAMS := P=32
tloop_scurve_FILELIST := dv/tb/sources.f
timing_dgd_TOP := svl_timing_tb
timing_dgd_MODULE := test_timing_dgd
timing_dgd_PARAMS := P=32
timing_dgd_FILELIST := dv/tb/sources.f
timing_dgd96_TOP := svl_timing_tb
timing_dgd96_MODULE := test_timing_dgd
timing_dgd96_PARAMS := P=96
timing_dgd96_FILELIST := dv/tb/sources.f

tloop_scurve96_TOP := svl_timing_tb
tloop_scurve96_MODULE := test_tloop_scurve
tloop_scurve96_PARAMS := P=96
tloop_scurve96_FILELIST := dv/tb/sources.f
timing_dgd_trace_TOP := svl_timing_tb
timing_dgd_trace_MODULE := test_timing_dgd_trace
timing_dgd_trace_PARAMS := P=32
timing_dgd_trace_FILELIST := dv/tb/sources.f
timing_dgd_trace96_TOP := svl_timing_tb
timing_dgd_trace96_MODULE := test_timing_dgd_trace
timing_dgd_trace96_PARAMS := P=96
timing_dgd_trace96_FILELIST := dv/tb/sources.f
