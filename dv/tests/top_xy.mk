TESTS += top_xy_reach
top_xy_reach_TOP := svl_top
top_xy_reach_MODULE := test_top_xy_reach
top_xy_reach_PARAMS := P=32

LONG_TESTS += top_xy_seed top_xy_seed96
top_xy_seed_TOP := svl_top
top_xy_seed_MODULE := test_top_xy_seed
top_xy_seed_PARAMS := P=32
top_xy_seed96_TOP := svl_top
top_xy_seed96_MODULE := test_top_xy_seed
top_xy_seed96_PARAMS := P=96

# Seeds of the field case, each in a build folder of its own, then one line per seed
XY_SEEDS ?= 1 2 3 4 5 6 7 8
XY_SKEW ?= 9,5,8,6
XY_P ?= 32
XY_PPM ?=
XY_ACQ_LOG2 ?=
XY_MU_CMA ?=
xy_run := top_xy_seed$(if $(filter 96,$(XY_P)),96)
xy_folder = $(BUILD)/xy_sweep/P$(XY_P)_$(subst $(comma),_,$(XY_SKEW))$(if $(XY_PPM),_$(XY_PPM)ppm)$(if $(XY_ACQ_LOG2),_acq$(XY_ACQ_LOG2))$(if $(XY_MU_CMA),_mu$(XY_MU_CMA))_$(1)
comma := ,

.PHONY: xy-sweep
xy-sweep: $(XY_SEEDS:%=xy-seed-%)
	@for seed in $(XY_SEEDS); do \
	  printf 'seed %s: ' $$seed; \
	  grep -ho 'X enters the pilot unit.*' $(call xy_folder,$$seed)/sim/$(xy_run)/sim.log | head -1 | tr '\n' ' '; \
	  $(PYTHON) dv/check_results.py $(call xy_folder,$$seed)/sim/$(xy_run)/results.xml | tail -1; \
	done

xy-seed-%:
	-@XY_SEED=$* XY_SKEW=$(XY_SKEW) XY_PPM=$(XY_PPM) XY_ACQ_LOG2=$(XY_ACQ_LOG2) XY_MU_CMA=$(XY_MU_CMA) $(MAKE) --no-print-directory sim-$(xy_run) BUILD=$(call xy_folder,$*) \
	  > /dev/null 2>&1
