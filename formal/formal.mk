# FORMAL
# Every proof has a prove task and a cover task. The cover task shows that the
# checked situations are reachable under the harness assumptions.
FORMAL_UNITS := ebuf regs pilot
FORMAL_TASKS := prove cover
FORMAL_DIR := $(abspath $(BUILD))/formal
SBY ?= sby

.PHONY: formal $(FORMAL_UNITS:%=formal-%)
formal: $(FORMAL_UNITS:%=formal-%)

$(FORMAL_UNITS:%=formal-%): formal-%:
	@mkdir -p $(FORMAL_DIR)
	@for task in $(FORMAL_TASKS); do \
	  (cd formal && $(SBY) -f svl_$*.sby $$task -d $(FORMAL_DIR)/$*_$$task > $(FORMAL_DIR)/$*_$$task.log 2>&1); \
	  status=$$?; \
	  if [ $$status -ne 0 ] || ! grep -q '^PASS' $(FORMAL_DIR)/$*_$$task/status 2>/dev/null; then \
	    tail -20 $(FORMAL_DIR)/$*_$$task.log; echo "formal $* $$task: FAIL (sby status $$status)"; exit 1; \
	  fi; \
	  echo "formal $* $$task: PASS"; \
	done

# CONCURRENT FORMS IN SIMULATION
# The checkers are bound into existing unit and top-level tests, so the same
# properties run as concurrent assertions on directed and random traffic.
SVA_TESTS := sva_timing sva_regs sva_pilot
sva_timing_BASE := timing
sva_regs_BASE := regs
sva_pilot_BASE := pilot_sync

$(foreach t,$(SVA_TESTS),\
  $(eval $(t)_TOP := $($($(t)_BASE)_TOP))\
  $(eval $(t)_MODULE := $($($(t)_BASE)_MODULE))\
  $(eval $(t)_PARAMS := $($($(t)_BASE)_PARAMS))\
  $(eval $(t)_RANDOM_INIT := $($($(t)_BASE)_RANDOM_INIT))\
  $(eval $(t)_FILELIST := $(if $($($(t)_BASE)_FILELIST),formal/sva_timing.f,formal/sva.f))\
  $(eval $(call sim_test,$(t))))

.PHONY: formal-sva
formal-sva: $(SVA_TESTS:%=sim-%)
formal: formal-sva
