# SLOW CORNER, RVT
GATESYN ?= gatesyn
# The machine sets FLOW_HOME; a shell started without its environment gets the
# same install folder.
FLOW_HOME ?= /opt/orfs/flow
ASAP7_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_LIBS = $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_, \
  SIMPLE_RVT_SS_nldm_211120.lib.gz AO_RVT_SS_nldm_211120.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
  INVBUF_RVT_SS_nldm_220122.lib.gz SEQ_RVT_SS_nldm_220123.lib)
# The register file macros come last, because the first library sets the time unit.
SYNTH_MACROS = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
SYNTH_LIBS += $(SYNTH_MACROS:%=$(ASAP7_LIB_DIR)/%.lib)
SYNTH_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_SDC = syn/svl.sdc
SYNTH_PART_SDC = syn/svl_part.sdc
SYNTH_THREADS ?= 4
# Period that gatesyn builds for, if shorter than the SDC clock (empty: the clock).
SYNTH_PERIOD ?=

# The macros' own simulation models are in the file list, so they are named as
# black boxes and bind to their Liberty cells.
SYNTH_BLACKBOX = $(SYNTH_MACROS)

UNIT ?= svl_top
P ?= 32

# $(1): top, $(2): parameters, $(3): output folder, $(4): black boxes if not the macros alone,
# $(5): constraints if not those of a unit, $(6): build period when SYNTH_PERIOD is empty
define synth_run
	@mkdir -p $(3)
	$(GATESYN) tools/synth.tcl top $(1) param "$(2)" filelist $(FILELIST) sdc $(or $(5),$(SYNTH_SDC)) \
	  out $(3) threads $(SYNTH_THREADS) libs "$(SYNTH_LIBS)" dont_use "$(SYNTH_DONT_USE)" \
	  macros "$(SYNTH_MACROS)" blackbox "$(or $(4),$(SYNTH_BLACKBOX))" \
	  period "$(or $(SYNTH_PERIOD),$(6))" \
	  > $(3)/synth.log 2>&1 || (tail -40 $(3)/synth.log; exit 1)
	@cat $(3)/summary.txt
endef

.PHONY: synth synth-unit synth-part
# Further parameters of a synth-unit run (SYNTH_PARAMS="EQ_FD=1"), which also name its folder.
SYNTH_PARAMS ?=
synth_suffix = $(subst $() ,,$(foreach param,$(SYNTH_PARAMS),_$(subst =,,$(param))))
synth-unit:
	$(call synth_run,$(UNIT),$(strip P=$(P) $(SYNTH_PARAMS)),$(BUILD)/synth/$(UNIT)_P$(P)$(synth_suffix))

# One row of syn/hierarchy.tsv: RUN names the row, for the build P. A sub-module
# (a run named unit.part) takes the constraints of a block between registers.
# A row's own build period (seventh field) applies unless SYNTH_PERIOD is given.
SYNTH_PLAN = syn/hierarchy.tsv
plan_field = $(shell awk -F'\t' '$$1 == "$(P)" && $$2 == "$(RUN)" {print $$$(1)}' $(SYNTH_PLAN))
synth-part:
	@test -n "$(call plan_field,3)" || (echo "synth-part: no row $(RUN) for P=$(P) in $(SYNTH_PLAN)"; exit 2)
	$(call synth_run,$(call plan_field,3),$(call plan_field,4),$(BUILD)/synth/P$(P)/$(RUN),$(SYNTH_MACROS) $(filter-out -,$(call plan_field,6)),$(if $(findstring .,$(RUN)),$(SYNTH_PART_SDC)),$(filter-out -,$(call plan_field,7)))
	@awk -F'\t' '$$1 == "$(P)" && $$2 == "$(RUN)"' $(SYNTH_PLAN) > $(BUILD)/synth/P$(P)/$(RUN)/row.tsv

# The whole design, bottom-up: every row of the plan that changed since its run, or
# whose summary is missing or older than its sources, runs, one at a time, then the
# table of units and total. The sources of a row are the folder of its module, the
# shared sources and the constraints; the glue depends on every source. The units named in
# SYNTH_ELSEWHERE are synthesized in another build and left out of this one.
SYNTH_ELSEWHERE ?=
synth:
	@for run in $$(awk -F'\t' '$$1 == "$(P)" {print $$2}' $(SYNTH_PLAN)); do \
	  case " $(SYNTH_ELSEWHERE) " in *" $${run%%.*} "*) continue;; esac; \
	  module=$$(awk -F'\t' -v run=$$run '$$1 == "$(P)" && $$2 == run {print $$3}' $(SYNTH_PLAN)); \
	  if [ "$$module" = "$(TOP)" ]; then sources=rtl; \
	  else sources="rtl/svl_pkg.sv rtl/common $$(dirname $$(grep -rlE "^module $$module\b" rtl))"; fi; \
	  summary=$(BUILD)/synth/P$(P)/$$run/summary.txt; \
	  row=$$(awk -F'\t' -v run=$$run '$$1 == "$(P)" && $$2 == run' $(SYNTH_PLAN)); \
	  if [ ! -f $$summary ] || [ "$$row" != "$$(cat $(BUILD)/synth/P$(P)/$$run/row.tsv 2>/dev/null)" ] || \
	     [ -n "$$(find $$sources $(SYNTH_SDC) $(SYNTH_PART_SDC) -newer $$summary -type f -print -quit)" ]; then \
	    $(MAKE) --no-print-directory synth-part P=$(P) RUN=$$run || exit 1; \
	  fi; \
	done
	$(PYTHON) syn/synth_table.py --plan $(SYNTH_PLAN) --runs $(BUILD)/synth/P$(P) --build $(P) \
	  $(if $(SYNTH_ELSEWHERE),--elsewhere $(SYNTH_ELSEWHERE))
