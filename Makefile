# Serval-DSP entry points: lint, test and elab run in CI.

BUILD ?= build
PYTHON ?= python3
SEED ?= 1
FILELIST := rtl/svl.f
TOP := svl_top
# The builds, P and for the frequency-domain equalizer an fd suffix
BUILDS := 32 96 32fd 96fd
build_params = -GP=$(subst fd,,$(1)) -GEQ_FD=$(if $(findstring fd,$(1)),1,0)

# Tests in TESTS run in CI; LONG_TESTS (target sweeps) get the same rules but
# run only by name.
TESTS :=
LONG_TESTS :=
-include $(sort $(wildcard dv/tests/*.mk))
ALL_TESTS := $(TESTS) $(LONG_TESTS)
RTL_SOURCES := $(wildcard rtl/*.sv rtl/*/*.sv rtl/*/*.svh rtl/*.f rtl/*/*.f dv/tb/*.sv dv/tb/*.f)
include tools/sim.mk
include tools/elab.mk
include tools/synth.mk
include tools/equiv.mk
include tools/pnr.mk
include tools/boundary.mk
-include formal/formal.mk
-include dv/coverage/coverage.mk

.PHONY: all ci lint test elab clean mutants mutants-equiv
all: lint test elab

# Every test runs on the simulator of record. Line and branch coverage comes
# from the Verilator runs of COV_TESTS alone, small-build tests picked so that
# together they reach every line and branch arm of the 15-tap build that the
# Verilator runs of all tests reach at P = 32, and the FD equalizer, the FD
# registers and the FD pilot realignment. The cover points are read from the
# runs on both simulators. test-verilator runs every test on Verilator,
# outside CI.
COV_TESTS := regs_strobe regs top_diff top_rinit top_reset top_noise_start \
  cd cordic_rotate cpr cpr_aid cpr_qam cpr_float demap eq fe pilot pilot_sync timing tlock \
  fdeq regs_fd pilot_fd

# The CI set: lint, elaboration, tests, formal proofs, coverage and mutants must
# all pass, then one closing count of all test results.
ci:
	$(MAKE) -k lint elab test formal mutants mutants-equiv; \
	  status=$$?; \
	  $(MAKE) coverage-report || status=1; \
	  $(PYTHON) dv/check_results.py --summary $(TESTS:%=$(BUILD)/sim/%/results.xml) \
	    $(COV_TESTS:%=$(BUILD)/verilator/%/results.xml); \
	  exit $$status

# LINT
lint: $(BUILDS:%=lint-verilator-%) $(BUILDS:%=lint-slang-%)

# Warnings do not fail Verilator under -Wno-fatal, so they are read from the log. Any other
# non-zero exit (a crash, a kill, a missing binary) fails the step.
lint-verilator-%:
	@mkdir -p $(BUILD)
	verilator --lint-only -Wall -Wno-fatal --top-module $(TOP) $(call build_params,$*) -f $(FILELIST) \
	  lint/waivers.vlt > $(BUILD)/lint-verilator-$*.log 2>&1 || \
	  (status=$$?; tail -40 $(BUILD)/lint-verilator-$*.log; echo "verilator lint $*: exit status $$status"; exit 1)
	@! grep -E '^%(Warning|Error)' $(BUILD)/lint-verilator-$*.log || \
	  (echo "verilator lint $*: findings above"; exit 1)
	@echo "verilator lint $*: clean"

lint-slang-%:
	@mkdir -p $(BUILD)
	slang --top $(TOP) $(call build_params,$*) -f $(FILELIST) > $(BUILD)/lint-slang-$*.log 2>&1 || \
	  (cat $(BUILD)/lint-slang-$*.log; exit 1)
	@echo "slang $*: clean"

# TEST
# Tests with the same top and parameters share one Verilator build. The top's
# model is compiled without C++ optimization: that takes a sixth of the CPU time
# of -Os, and its few coverage runs take five times longer, which is far less.
# A small-build unit's model is compiled in two groups of files, because every
# further C++ file compiles Verilator's headers again. The top and the large
# build keep Verilator's own grouping, since fewer and larger files of them
# would need several GB each. Every build takes Verilator's runtime library
# from one compiler cache, and the smallest model is built first so that the
# library is compiled once.
empty :=
space := $(empty) $(empty)
vkey = $($(1)_TOP)$(subst $(space),,$(subst =,,$(addprefix _,$($(1)_PARAMS))))$(if $($(1)_FILELIST),_$(basename $(notdir $($(1)_FILELIST))))
VERILATOR_FIRST := $(BUILD)/verilator/$(call vkey,cordic_rotate)/.built

define verilator_build
$(BUILD)/verilator/$(call vkey,$(1))/.built: $(RTL_SOURCES) | $(filter-out $(BUILD)/verilator/$(call vkey,$(1))/.built,$(VERILATOR_FIRST))
	@mkdir -p $$(@D)
	$(PYTHON) dv/run_verilator.py build --coverage --top $($(1)_TOP) --build $$(@D) \
	  --ccache $(BUILD)/verilator/ccache \
	  --filelist $(or $($(1)_FILELIST),$(FILELIST)) $(addprefix --param ,$($(1)_PARAMS)) \
	  $(if $(filter svl_top,$($(1)_TOP)),--cxx-opt 0,$(if $(filter P=96,$($(1)_PARAMS)),,--groups 2)) > $$(@D)/build.log 2>&1 || (tail -40 $$(@D)/build.log; exit 1)
	@touch $$@
endef

define verilator_test
sim-verilator-$(1): $(BUILD)/verilator/$(call vkey,$(1))/.built
	@rm -f $(BUILD)/verilator/$(1)/results.xml
	$(PYTHON) dv/run_verilator.py test --top $($(1)_TOP) --module $($(1)_MODULE) \
	  --build $(BUILD)/verilator/$(call vkey,$(1)) --testdir $(BUILD)/verilator/$(1) \
	  --seed $(SEED) > $(BUILD)/verilator/$(1).log 2>&1 || \
	  (tail -40 $(BUILD)/verilator/$(1).log; exit 1)
	@$(PYTHON) dv/check_results.py $(BUILD)/verilator/$(1)/results.xml
endef

$(foreach t,$(ALL_TESTS),$(if $(vbuilt_$(call vkey,$(t))),,\
  $(eval vbuilt_$(call vkey,$(t)) := 1)$(eval $(call verilator_build,$(t)))))
$(foreach t,$(ALL_TESTS),$(eval $(call verilator_test,$(t))))

test: $(TESTS:%=sim-%) $(COV_TESTS:%=sim-verilator-%)

.PHONY: test-verilator
test-verilator: $(TESTS:%=sim-verilator-%)

# MUTANTS
# Each row of dv/mutants/table.tsv is applied to a copy of the RTL and must be
# caught by its test.
MUTANT_JOBS ?= 4
mutants:
	$(PYTHON) dv/mutants/run.py --work $(abspath $(BUILD))/mutants --jobs $(MUTANT_JOBS)

mutants-equiv:
	cd dv/mutants && $(PYTHON) equiv.py $(abspath $(BUILD))/mutants-equiv

# ELAB
elab: $(BUILDS:%=elab-%)

$(shell mkdir -p $(BUILD))

clean:
	rm -rf $(BUILD)
