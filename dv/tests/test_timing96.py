from test_timing import test_forced_skips, test_invalid_input, test_lock_500ppm, test_loop_bittrue  # noqa: F401
