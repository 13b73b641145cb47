from timing_targets import grid_tests

PPM_POINTS = (100, 300, 500)
SEEDS = 3
SYMBOLS = 200000


globals().update(grid_tests(PPM_POINTS, SEEDS, SYMBOLS))
