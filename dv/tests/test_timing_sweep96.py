from timing_targets import grid_tests, sweep_channel

PPM_POINTS = (100, 300, 500)
SEEDS = 3
SYMBOLS = 200000
DGD, FORM = sweep_channel()


globals().update(grid_tests(PPM_POINTS, SEEDS, SYMBOLS, FORM, DGD))
