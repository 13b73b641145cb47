# Serval-DSP entry points: lint, test and elab run in CI.

BUILD ?= build
PYTHON ?= python3
SEED ?= 1
FILELIST := rtl/svl.f
TOP := svl_top
BUILDS := 32 96

TESTS :=
-include $(sort $(wildcard dv/tests/*.mk))
include tools/sim.mk
include tools/elab.mk

.PHONY: all ci lint test elab clean
all: lint test elab

# The CI set: every check must pass, then one closing count of all test results.
ci:
	$(MAKE) lint elab
	$(MAKE) -k test; status=$$?; \
	  $(PYTHON) dv/check_results.py --summary $(BUILD)/*/*/results.xml; \
	  exit $$status

# LINT
lint: $(BUILDS:%=lint-verilator-%) $(BUILDS:%=lint-slang-%)

lint-verilator-%:
	verilator --lint-only -Wall -Wno-fatal --top-module $(TOP) -GP=$* -f $(FILELIST) \
	  lint/waivers.vlt > $(BUILD)/lint-verilator-$*.log 2>&1 || true
	@! grep -E '^%(Warning|Error)' $(BUILD)/lint-verilator-$*.log || \
	  (echo "verilator lint P=$*: findings above"; exit 1)
	@echo "verilator lint P=$*: clean"

lint-slang-%:
	slang --top $(TOP) -GP=$* -f $(FILELIST) > $(BUILD)/lint-slang-$*.log 2>&1 || \
	  (cat $(BUILD)/lint-slang-$*.log; exit 1)
	@echo "slang P=$*: clean"

# TEST
sim-verilator-%:
	@mkdir -p $(BUILD)/verilator/$*
	$(PYTHON) dv/run_verilator.py --top $($*_TOP) --module $($*_MODULE) \
	  --filelist $(or $($*_FILELIST),$(FILELIST)) --build $(BUILD)/verilator/$* \
	  $(addprefix --param ,$($*_PARAMS)) > $(BUILD)/verilator/$*/sim.log 2>&1 || \
	  (tail -40 $(BUILD)/verilator/$*/sim.log; exit 1)
	@$(PYTHON) dv/check_results.py $(BUILD)/verilator/$*/results.xml

test-%: sim-poppy-% sim-verilator-%
	@true

test: $(TESTS:%=test-%)

# ELAB
elab: $(BUILDS:%=elab-%)

$(shell mkdir -p $(BUILD))

clean:
	rm -rf $(BUILD)
