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
PNR_BLOCK_RUNS := $(filter-out -,$(call pnr_field,5))
else
PNR_PARAMS = P=$(P)
PNR_NAME = $(UNIT)_P$(P)
endif
PNR_UNITS ?= $(shell awk -F'\t' '!/^#/ && NF {print $$1}' $(PNR_TABLE))
PNR_DIR = $(BUILD)/pnr/$(PNR_NAME)
PNR_RESULTS = $(PNR_DIR)/flow/results/asap7/$(UNIT)/base
PNR_REPORTS = $(PNR_DIR)/flow/reports/asap7/$(UNIT)/base

# HARD BLOCKS
# A row may name other rows in its fifth field. Those are laid out first, and
# the unit is synthesized with their modules boxed and laid out with their
# abstracts as macros.
block_field = $(shell awk -F'\t' '$$1 == "$(1)" {print $$$(2)}' $(PNR_TABLE))
PNR_BLOCK_MODULES := $(sort $(foreach run,$(PNR_BLOCK_RUNS),$(call block_field,$(run),2)))
PNR_BLOCK_DIRS = $(foreach run,$(PNR_BLOCK_RUNS),$(abspath $(BUILD)/pnr/$(run)/abstract))
PNR_BLOCK_PARAMS = $(foreach run,$(PNR_BLOCK_RUNS),--box \
  $(call block_field,$(run),2):$(subst $(space),$(comma),$(filter-out -,$(call block_field,$(run),3))))
PNR_FLOW = $(MAKE) -C $(PNR_DIR)/flow -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_CONFIG) \
  PNR_TOP=$(UNIT) PNR_NETLIST=$(abspath $(PNR_DIR)/synth/netlist.v) \
  PNR_SOURCE_DIR=$(abspath syn/pnr) WORK_HOME=$(abspath $(PNR_DIR)/flow) \
  PNR_BLOCKS="$(PNR_BLOCK_DIRS)" OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(PNR_CORES)

.PHONY: pnr pnr-runs pnr-unit pnr-synth pnr-layout pnr-check pnr-equiv pnr-ref pnr-blocks pnr-abstract

pnr:
	@for run in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-unit RUN=$$run || status=1; \
	done; exit $${status:-0}

pnr-runs:
	@test -n "$(UNIT)" || (echo "pnr: no row $(RUN) in $(PNR_TABLE)"; exit 2)

# The steps of one unit run in order, also under make -j.
.NOTPARALLEL: pnr-unit
pnr-unit: pnr-blocks pnr-synth pnr-layout pnr-check pnr-equiv

# SYNTHESIS FOR LAYOUT
# Same script and libraries as synth-unit, plus the registers kept in their
# written polarity and the inner stages that guide the equivalence check.
pnr-synth: pnr-runs
	@mkdir -p $(PNR_DIR)/synth
	$(GATESYN) tools/synth.tcl top $(UNIT) param "$(PNR_PARAMS)" filelist $(FILELIST) sdc $(SYNTH_SDC) \
	  out $(PNR_DIR)/synth threads $(SYNTH_THREADS) libs "$(SYNTH_LIBS)" dont_use "$(SYNTH_DONT_USE)" \
	  blackbox "$(SYNTH_BLACKBOX) $(PNR_BLOCK_MODULES)" stages $(PNR_DIR)/synth/stages same_polarity 1 \
	  period "$(or $(SYNTH_PERIOD),$(PNR_PERIOD))" \
	  > $(PNR_DIR)/synth/synth.log 2>&1 || (tail -40 $(PNR_DIR)/synth/synth.log; exit 1)
	@cat $(PNR_DIR)/synth/summary.txt
ifneq ($(PNR_BLOCK_RUNS),)
	mv $(PNR_DIR)/synth/netlist.v $(PNR_DIR)/synth/netlist_params.v
	$(PYTHON) syn/pnr/box_params.py $(PNR_BLOCK_PARAMS) $(PNR_DIR)/synth/netlist_params.v $(PNR_DIR)/synth/netlist.v
endif

# HARD BLOCKS
# Each block runs to its report check, and its abstract is kept in its own
# folder. A block whose abstract folder exists is taken as it is.
pnr-blocks: pnr-runs
	@for run in $(PNR_BLOCK_RUNS); do \
	  test -f $(BUILD)/pnr/$$run/abstract/done && continue; \
	  test -f $(BUILD)/pnr/$$run/flow/results/asap7/$$(awk -F'\t' -v run=$$run '$$1 == run {print $$2}' \
	    $(PNR_TABLE))/base/6_final.odb || \
	    $(MAKE) --no-print-directory pnr-synth pnr-layout RUN=$$run || exit 1; \
	  $(MAKE) --no-print-directory pnr-check pnr-abstract RUN=$$run || exit 1; \
	done

# The flow's own abstract stage writes the LEF and one timing model per corner
# from the routed block, with its parasitics.
pnr-abstract: pnr-runs
	$(PNR_FLOW) do-generate_abstract > $(PNR_DIR)/abstract.log 2>&1 || (tail -40 $(PNR_DIR)/abstract.log; exit 1)
	@mkdir -p $(PNR_DIR)/abstract
	cp $(PNR_RESULTS)/$(UNIT).lef $(PNR_DIR)/abstract/
# Both models name their library after the block. The corner goes into the
# name, because the timer takes a second library of a name it has read as the same.
	for corner in WC BC; do \
	  sed -e "0,/^library (/s/^library (\([^)]*\))/library (\1_$$corner)/" $(PNR_RESULTS)/$(UNIT)_$$corner.lib \
	    > $(PNR_DIR)/abstract/$(UNIT)_$$corner.lib || exit 1; \
	  grep -q "^library ($(UNIT)_$$corner)" $(PNR_DIR)/abstract/$(UNIT)_$$corner.lib || exit 1; \
	done
	cp $(PNR_RESULTS)/6_final.gds $(PNR_DIR)/abstract/$(UNIT).gds
	touch $(PNR_DIR)/abstract/done

# LAYOUT
# Every call starts from an empty flow folder, unless PNR_RESUME=1 keeps the
# stages that finished. With the netlist given, the flow's own synthesis step
# only copies it.
PNR_RESUME ?=
pnr-layout: pnr-runs
	@mkdir -p $(PNR_DIR)/flow
	$(if $(PNR_RESUME),,rm -rf $(PNR_DIR)/flow/logs $(PNR_DIR)/flow/results $(PNR_DIR)/flow/reports \
	  $(PNR_DIR)/flow/objects $(PNR_DIR)/abstract)
	$(PNR_FLOW) > $(PNR_DIR)/flow.log 2>&1 || (tail -40 $(PNR_DIR)/flow.log; exit 1)

pnr-check: pnr-runs
	$(PYTHON) syn/pnr/check_reports.py --name $(PNR_NAME) $(PNR_REPORTS)

include tools/netlist.mk
