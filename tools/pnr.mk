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
else
PNR_PARAMS = P=$(P)
PNR_NAME = $(UNIT)_P$(P)
endif
PNR_UNITS ?= $(shell awk -F'\t' '!/^#/ && NF {print $$1}' $(PNR_TABLE))
PNR_DIR = $(BUILD)/pnr/$(PNR_NAME)
PNR_RESULTS = $(PNR_DIR)/flow/results/asap7/$(UNIT)/base
PNR_REPORTS = $(PNR_DIR)/flow/reports/asap7/$(UNIT)/base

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
	  > $(PNR_DIR)/synth/synth.log 2>&1 || (tail -40 $(PNR_DIR)/synth/synth.log; exit 1)
	@cat $(PNR_DIR)/synth/summary.txt

# LAYOUT
# Every call starts from an empty flow folder. With the netlist given, the
# flow's own synthesis step only copies it.
pnr-layout: pnr-runs
	@mkdir -p $(PNR_DIR)/flow
	rm -rf $(PNR_DIR)/flow/logs $(PNR_DIR)/flow/results $(PNR_DIR)/flow/reports $(PNR_DIR)/flow/objects
	$(MAKE) -C $(PNR_DIR)/flow -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_CONFIG) \
	  PNR_TOP=$(UNIT) PNR_NETLIST=$(abspath $(PNR_DIR)/synth/netlist.v) \
	  PNR_SOURCE_DIR=$(abspath syn/pnr) WORK_HOME=$(abspath $(PNR_DIR)/flow) \
	  OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(PNR_CORES) \
	  > $(PNR_DIR)/flow.log 2>&1 || (tail -40 $(PNR_DIR)/flow.log; exit 1)

pnr-check: pnr-runs
	$(PYTHON) syn/pnr/check_reports.py --name $(PNR_NAME) $(PNR_REPORTS)

# EQUIVALENCE
# eqcheck runs in the block's own folder with every input one folder below it,
# and reads the routed netlist without the cells that only fill or tap rows.
PNR_LIBS = $(SYNTH_LIBS)

pnr-ref:
	@mkdir -p $(PNR_DIR)/ref
	$(GATESYN) ref --top $(UNIT) -G P=$(P) $(addprefix --lib ,$(PNR_LIBS)) \
	  $(addprefix --blackbox ,$(SYNTH_BLACKBOX)) --ignore-assertions \
	  --findings $(PNR_DIR)/ref/findings.txt -o $(PNR_DIR)/ref/ref.v -f $(FILELIST) \
	  > $(PNR_DIR)/ref/ref.log 2>&1 || (tail -40 $(PNR_DIR)/ref/ref.log; exit 1)

# The netlist is compared register by register from reset, with the
# synthesis stages as hints and the macros compared at their pins.
define pnr_equiv_job
input_paths:
  - ['ref/ref.v', 'ref/ref.v.boxes']
  - ['routed/netlist.v', 'ref/ref.v.boxes']
verilog_design1_top: '$(UNIT)'
verilog_design2_top: '$(UNIT)'
liberty_files: [$(subst $(space),$(comma) ,$(foreach lib,$(PNR_LIBS),'$(lib)'))]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk_i']
hints: ['synth/stages']
budget_wall_s: $(PNR_EQUIV_WALL)
budget_rss_gb: $(PNR_EQUIV_RSS)
report_json: 'equiv.json'
endef
export pnr_equiv_job
space := $(subst ,, )
comma := ,
PNR_EQUIV_WALL ?= 1800
# The check stops by itself at this size, so it ends with no answer rather than
# being killed while the machine is shared.
PNR_EQUIV_RSS ?= 10

pnr-equiv: pnr-ref
	@mkdir -p $(PNR_DIR)/routed
	cp $(PNR_RESULTS)/6_final.v $(PNR_DIR)/routed/netlist.v
	printf '%s\n' "$$pnr_equiv_job" > $(PNR_DIR)/equiv.yaml
	cd $(PNR_DIR) && $(EQCHECK) --config equiv.yaml > equiv.log 2>&1; \
	  status=$$?; tail -5 equiv.log; echo "equivalence $(UNIT) P=$(P): exit $$status"; exit $$status

# GATE-LEVEL RUNS
# The routed netlist runs on the PDK's cell models with their timing off, and
# the project's own models stand in for the register file macros.
GATE_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS = $(wildcard $(GATE_CELL_DIR)/*RVT*.v) $(GATE_CELL_DIR)/empty.v
GATE_MACROS = rtl/common/macros/svl_regfile_model.sv $(SYNTH_MACROS:%=rtl/common/macros/%.sv)
GATE_NETLIST ?= routed

.PHONY: pnr-gate-list pnr-gate-reset
pnr-gate-list:
	@mkdir -p $(BUILD)/gate
	printf '%s\n' -nospecify $(addprefix -v ,$(GATE_CELLS)) +incdir+rtl/common rtl/svl_pkg.sv \
	  $(GATE_MACROS) $(PNR_DIR)/$(GATE_NETLIST)/netlist.v > $(BUILD)/gate/$(UNIT)_P$(P).f

# Every state element starts unknown; the testbench fails on any unknown
# control output after reset.
pnr-gate-reset: pnr-gate-list
	$(POPPY) sim -f $(BUILD)/gate/$(UNIT)_P$(P).f dv/tb/$(UNIT)_reset_tb.sv --top $(UNIT)_reset_tb \
	  --timescale 1ns/1ps --seed $(SEED) > $(BUILD)/gate/$(UNIT)_P$(P)_reset.log 2>&1 || \
	  (tail -20 $(BUILD)/gate/$(UNIT)_P$(P)_reset.log; exit 1)
	@tail -1 $(BUILD)/gate/$(UNIT)_P$(P)_reset.log

# Written on every run, so that GATE_NETLIST picks the netlist.
$(BUILD)/gate/%_P32.f: pnr-force
	$(MAKE) --no-print-directory pnr-gate-list UNIT=$* P=32 GATE_NETLIST=$(GATE_NETLIST)

.PHONY: pnr-force
pnr-force:
