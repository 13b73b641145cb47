# Layout with laypnr under the OpenROAD flow scripts, equivalence with eqcheck,
# gate-level runs with Poppy.

LAYPNR ?= /usr/local/bin/laypnr
EQCHECK ?= eqcheck
PNR_CONFIG = $(abspath syn/pnr/config.mk)
PNR_CORES ?= 4

# A block is picked by UNIT and P, as for synth-unit, or by RUN, a row of the
# run table that names the module and its parameters.
PNR_TABLE = syn/pnr/runs.tsv
pnr_field = $(shell awk -F'\t' '$$1 == "$(RUN)" {print $$$(1)}' $(PNR_TABLE))
ifneq ($(RUN),)
UNIT := $(call pnr_field,2)
PNR_PARAMS := $(filter-out -,$(call pnr_field,3))
PNR_NAME := $(RUN)
PNR_PERIOD := $(filter-out -,$(call pnr_field,4))
else
PNR_PARAMS = P=$(P)
PNR_NAME = $(UNIT)_P$(P)
endif
PNR_UNITS ?= $(shell awk -F'\t' '!/^#/ && NF {print $$1}' $(PNR_TABLE))
PNR_DIR = $(BUILD)/pnr/$(PNR_NAME)
PNR_RESULTS = $(PNR_DIR)/flow/results/asap7/$(UNIT)/base
PNR_REPORTS = $(PNR_DIR)/flow/reports/asap7/$(UNIT)/base

PNR_FLOW = $(MAKE) -C $(PNR_DIR)/flow -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_CONFIG) \
  PNR_TOP=$(UNIT) PNR_NETLIST=$(abspath $(PNR_DIR)/synth/netlist.v) \
  PNR_SOURCE_DIR=$(abspath syn/pnr) WORK_HOME=$(abspath $(PNR_DIR)/flow) \
  OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(PNR_CORES)

.PHONY: pnr pnr-runs pnr-unit pnr-synth pnr-layout pnr-check pnr-equiv pnr-ref

pnr:
	@for run in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-unit RUN=$$run || status=1; \
	done; exit $${status:-0}

pnr-runs:
	@test -n "$(UNIT)" || (echo "pnr: no row $(RUN) in $(PNR_TABLE)"; exit 2)

# The steps of one unit run in order, also under make -j.
.NOTPARALLEL: pnr-unit
pnr-unit: pnr-synth pnr-layout pnr-check pnr-equiv

# SYNTHESIS FOR LAYOUT
# Same script and libraries as synth-unit, plus the registers kept in their
# written polarity and the inner stages that guide the equivalence check.
pnr-synth: pnr-runs
	@mkdir -p $(PNR_DIR)/synth
	$(GATESYN) tools/synth.tcl top $(UNIT) param "$(PNR_PARAMS)" filelist $(FILELIST) sdc $(SYNTH_SDC) \
	  out $(PNR_DIR)/synth threads $(SYNTH_THREADS) libs "$(SYNTH_LIBS)" dont_use "$(SYNTH_DONT_USE)" \
	  blackbox "$(SYNTH_BLACKBOX)" stages $(PNR_DIR)/synth/stages same_polarity 1 \
	  period "$(or $(SYNTH_PERIOD),$(PNR_PERIOD))" \
	  > $(PNR_DIR)/synth/synth.log 2>&1 || (tail -40 $(PNR_DIR)/synth/synth.log; exit 1)
	@cat $(PNR_DIR)/synth/summary.txt

# LAYOUT
# Every call starts from an empty flow folder, unless PNR_RESUME=1 keeps the
# stages that finished. With the netlist given, the flow's own synthesis step
# only copies it.
PNR_RESUME ?=
pnr-layout: pnr-runs
	@mkdir -p $(PNR_DIR)/flow
	$(if $(PNR_RESUME),,rm -rf $(PNR_DIR)/flow/logs $(PNR_DIR)/flow/results $(PNR_DIR)/flow/reports \
	  $(PNR_DIR)/flow/objects)
	$(PNR_FLOW) > $(PNR_DIR)/flow.log 2>&1 || (tail -40 $(PNR_DIR)/flow.log; exit 1)

pnr-check: pnr-runs
	$(PYTHON) syn/pnr/check_reports.py --name $(PNR_NAME) $(PNR_REPORTS)

include tools/netlist.mk
