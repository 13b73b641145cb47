# Simulation with Poppy: cocotb tests and the assertion-checked runs.

POPPY ?= poppy
# Looked up once and passed down, because every make in a mutant copy would
# otherwise start Python three times to find the same paths.
ifndef COCOTB_VPI
COCOTB_VPI := $(shell cocotb-config --lib-name-path vpi icarus)
COCOTB_GPI_USERS := $(shell cocotb-config --libpython);$(shell cocotb-config --pygpi-entry-point)
endif
export COCOTB_VPI COCOTB_GPI_USERS

# A failed assertion or $$error makes the simulator exit 1; a failed cocotb test
# does not, so the results file is read as well.
# $(1): test name, with $(1)_TOP, $(1)_MODULE and $(1)_PARAMS set by dv/tests/*.mk;
# $(1)_FILELIST replaces the design list; $(1)_RANDOM_INIT starts every state element of the top from a random value.
define sim_test
sim-$(1):
	@mkdir -p $(BUILD)/sim/$(1)
	@rm -f $(BUILD)/sim/$(1)/results.xml
	COCOTB_TEST_MODULES=$($(1)_MODULE) COCOTB_TOPLEVEL=$($(1)_TOP) \
	COCOTB_RESULTS_FILE=$(abspath $(BUILD)/sim/$(1)/results.xml) \
	COCOTB_RANDOM_SEED=$(SEED) PYGPI_PYTHON_BIN=$$$$(which $(PYTHON)) \
	GPI_USERS="$(COCOTB_GPI_USERS)" PYTHONPATH=$(abspath dv):$(abspath dv/tests) \
	$(POPPY) sim -f $(or $($(1)_FILELIST),$(FILELIST)) --top $($(1)_TOP) $(addprefix -G,$($(1)_PARAMS)) \
	  --timescale 1ns/1ps -vpi $(COCOTB_VPI) --seed $(SEED) \
	  $(if $($(1)_RANDOM_INIT),--two-state=random:$(SEED) --two-state-module $($(1)_TOP)) \
	  > $(BUILD)/sim/$(1)/sim.log 2>&1 || (tail -40 $(BUILD)/sim/$(1)/sim.log; exit 1)
	@$(PYTHON) dv/check_results.py $(BUILD)/sim/$(1)/results.xml
endef

$(foreach t,$(ALL_TESTS),$(eval $(call sim_test,$(t))))
