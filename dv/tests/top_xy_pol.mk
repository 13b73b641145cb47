TESTS += top_xy_pol
top_xy_pol_TOP := svl_top
top_xy_pol_MODULE := test_top_xy_pol
top_xy_pol_PARAMS := P=32

LONG_TESTS += top_xy_pol96
top_xy_pol96_TOP := svl_top
top_xy_pol96_MODULE := test_top_xy_pol
top_xy_pol96_PARAMS := P=96

# Seeds of the field case, each in a build folder of its own, then one line per seed
XY_POL_SEEDS ?= 1 2 3 4 5 6 7 8
XY_POL_P ?= 32
XY_POL_CYCLES ?= 12000
xy_pol_run := top_xy_pol$(if $(filter 96,$(XY_POL_P)),96)
xy_pol_folder = $(BUILD)/xy_pol_sweep/P$(XY_POL_P)_$(XY_POL_CYCLES)_$(1)

.PHONY: xy-pol-sweep
xy-pol-sweep: $(XY_POL_SEEDS:%=xy-pol-seed-%)
	@for seed in $(XY_POL_SEEDS); do \
	  printf 'seed %s: ' $$seed; \
	  grep -ho 'seed [0-9]*: end .*' $(call xy_pol_folder,$$seed)/sim/$(xy_pol_run)/sim.log | head -1 | \
	    sed 's/^seed [0-9]*: //' | tr '\n' ' '; \
	  $(PYTHON) dv/check_results.py $(call xy_pol_folder,$$seed)/sim/$(xy_pol_run)/results.xml | tail -1; \
	done

xy-pol-seed-%:
	-@XY_POL_SEED=$* XY_POL_CYCLES=$(XY_POL_CYCLES) $(MAKE) --no-print-directory sim-$(xy_pol_run) \
	  BUILD=$(call xy_pol_folder,$*) > /dev/null 2>&1
