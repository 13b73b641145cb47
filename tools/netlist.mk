# INPUTS
# A check runs in its own folder of this build. The netlist, its synthesis
# stages and the parameters of the reference can come from elsewhere, for
# example from another build folder's layout of a sub-module.
NETLIST_DIR ?= $(PNR_DIR)
NETLIST_ROUTED ?= $(PNR_RESULTS)/6_final.v
NETLIST_STAGES ?= $(PNR_DIR)/synth/stages
NETLIST_PARAMS ?= $(filter-out -,$(if $(filter undefined,$(origin PNR_PARAMS)),P=$(P),$(PNR_PARAMS)))
NETLIST_NAME = $(notdir $(NETLIST_DIR))

.PHONY: pnr-ref pnr-equiv netlist-inputs

# EQUIVALENCE
PNR_LIBS = $(SYNTH_LIBS)

pnr-ref:
	@mkdir -p $(NETLIST_DIR)/ref
	$(GATESYN) ref --top $(UNIT) $(addprefix -G ,$(NETLIST_PARAMS)) $(addprefix --lib ,$(PNR_LIBS)) \
	  $(addprefix --blackbox ,$(SYNTH_BLACKBOX)) --ignore-assertions \
	  --findings $(NETLIST_DIR)/ref/findings.txt -o $(NETLIST_DIR)/ref/ref.v -f $(FILELIST) \
	  > $(NETLIST_DIR)/ref/ref.log 2>&1 || (tail -40 $(NETLIST_DIR)/ref/ref.log; exit 1)

# One-way check from every power-up state of the netlist, registers matched
# freely, the synthesis stages as hints and the macros compared at their pins.
define pnr_equiv_job
input_paths:
  - ['ref/ref.v', 'ref/ref.v.boxes']
  - ['$(NETLIST_CANDIDATE)', 'ref/ref.v.boxes']
verilog_design1_top: '$(UNIT)'
verilog_design2_top: '$(UNIT)'
liberty_files: [$(subst $(space),$(comma) ,$(foreach lib,$(PNR_LIBS),'$(lib)'))]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk_i']
hints: ['hints']
budget_wall_s: $(PNR_EQUIV_WALL)
budget_rss_gb: $(PNR_EQUIV_RSS)
threads: $(PNR_EQUIV_THREADS)
report_json: '$(NETLIST_REPORT)'
endef
export pnr_equiv_job
space := $(subst ,, )
comma := ,
PNR_EQUIV_WALL ?= 1800
# The check stops by itself at this size, so it ends with no answer rather than
# being killed while the machine is shared.
PNR_EQUIV_RSS ?= 10
PNR_EQUIV_THREADS ?= 2

# eqcheck refuses inputs in its working folder and paths through links, so the
# netlist and the stages are copied one folder below it.
netlist-inputs:
	@mkdir -p $(NETLIST_DIR)/routed
	cp $(NETLIST_ROUTED) $(NETLIST_DIR)/routed/netlist.v
	rm -rf $(NETLIST_DIR)/hints
	cp -r $(NETLIST_STAGES) $(NETLIST_DIR)/hints

pnr-equiv: NETLIST_CANDIDATE = routed/netlist.v
pnr-equiv: NETLIST_REPORT = equiv.json
pnr-equiv: pnr-ref netlist-inputs
	printf '%s\n' "$$pnr_equiv_job" > $(NETLIST_DIR)/equiv.yaml
	cd $(NETLIST_DIR) && $(EQCHECK) --config equiv.yaml > equiv.log 2>&1; \
	  status=$$?; tail -5 equiv.log; echo "equivalence $(NETLIST_NAME): exit $$status"; exit $$status

# GATE-LEVEL RUNS
# Netlists run on the PDK's cell models with their timing off, and the
# project's own models stand in for the register file macros. GATE_NETLIST is
# routed, synth, or the path of a netlist file.
GATE_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS = $(wildcard $(GATE_CELL_DIR)/*RVT*.v) $(GATE_CELL_DIR)/empty.v
GATE_MACROS = rtl/common/macros/svl_regfile_model.sv $(SYNTH_MACROS:%=rtl/common/macros/%.sv)
GATE_NETLIST ?= routed
GATE_PACKAGES = rtl/svl_pkg.sv rtl/cpr/svl_cpr_pkg.sv rtl/eq/svl_eq_pkg.sv
GATE_HEADER = -nospecify $(addprefix -v ,$(GATE_CELLS)) +incdir+rtl/common $(GATE_PACKAGES) $(GATE_MACROS)
gate_file = $(if $(filter %.v,$(GATE_NETLIST)),$(GATE_NETLIST),$(PNR_DIR)/$(GATE_NETLIST)/netlist.v)

.PHONY: pnr-gate-list pnr-gate-reset netlist-reset pnr-force
pnr-gate-list:
	@mkdir -p $(BUILD)/gate
	printf '%s\n' $(GATE_HEADER) $(gate_file) > $(BUILD)/gate/$(UNIT)_P$(P).f

# Every state element starts unknown and the testbench fails on any unknown
# control output after reset. Only the reduced sizes set the testbench's P.
pnr-gate-reset: pnr-gate-list
	$(POPPY) sim -f $(BUILD)/gate/$(UNIT)_P$(P).f dv/tb/svl_reset_check.sv dv/tb/$(UNIT)_reset_tb.sv \
	  --top $(UNIT)_reset_tb \
	  $(if $(filter-out 32,$(P)),-GP=$(P)) --timescale 1ns/1ps --seed $(SEED) \
	  > $(BUILD)/gate/$(UNIT)_P$(P)_reset.log 2>&1 || \
	  (tail -20 $(BUILD)/gate/$(UNIT)_P$(P)_reset.log; exit 1)
	@tail -1 $(BUILD)/gate/$(UNIT)_P$(P)_reset.log

# The units that drive a control output or a status of the top, one after the other.
RESET_UNITS ?= svl_regs svl_mon svl_demap svl_fe svl_interp svl_ebuf svl_tloop svl_foe svl_pilot
netlist-reset:
	@for unit in $(RESET_UNITS); do \
	  $(MAKE) --no-print-directory pnr-gate-reset UNIT=$$unit P=$(P) GATE_NETLIST=$(GATE_NETLIST) || status=1; \
	done; exit $${status:-0}

# Written on every run, so that GATE_NETLIST picks the netlist.
$(BUILD)/gate/%_P$(P).f: pnr-force
	$(MAKE) --no-print-directory pnr-gate-list UNIT=$* P=$(P) GATE_NETLIST=$(GATE_NETLIST)

# The timing testbench sets P on its units, which a netlist no longer has, so
# each netlist copy takes an unused parameter P.
TIMING_UNITS = svl_interp svl_ebuf svl_tloop
$(BUILD)/gate/svl_timing_P32.f: pnr-force
	@mkdir -p $(BUILD)/gate/timing
	for unit in $(TIMING_UNITS); do \
	  sed -e "s/^module $$unit(/module $$unit #(parameter P = 32) (/" \
	    $(BUILD)/pnr/$${unit}_P32/$(GATE_NETLIST)/netlist.v > $(BUILD)/gate/timing/$$unit.v || exit 1; \
	  grep -q "^module $$unit #(parameter P = 32) (" $(BUILD)/gate/timing/$$unit.v || exit 1; \
	done
	printf '%s\n' $(GATE_HEADER) $(TIMING_UNITS:%=$(BUILD)/gate/timing/%.v) dv/tb/svl_timing_tb.sv > $@

pnr-force:

# IN TWO STEPS
# A block whose routed netlist is too large for the check above is proved in
# two steps: the routed netlist against the netlist that the layout started
# from, then that netlist against the RTL. Both steps make the same one-way
# claim, so together they claim what the direct check does.
NETLIST_SYNTH ?= $(PNR_DIR)/synth/netlist.v
ROUTED_EQUIV_DIR = $(PNR_DIR)/routed-equiv
SYNTH_EQUIV_DIR = $(PNR_DIR)/synth-equiv

# The golden is a netlist of library cells, so it takes no reference, boxes
# or hints.
define routed_equiv_job
input_paths: ['in/synth.v', 'in/$(ROUTED_CANDIDATE)']
verilog_design1_top: '$(UNIT)'
verilog_design2_top: '$(UNIT)'
liberty_files: [$(subst $(space),$(comma) ,$(foreach lib,$(PNR_LIBS),'$(lib)'))]
mode: replace
clock: ['clk_i']
budget_wall_s: $(PNR_EQUIV_WALL)
budget_rss_gb: $(PNR_EQUIV_RSS)
threads: $(PNR_EQUIV_THREADS)
report_json: '$(ROUTED_REPORT)'
endef
export routed_equiv_job

.PHONY: pnr-equiv-routed pnr-equiv-synth pnr-equiv-steps routed-inputs

routed-inputs:
	@mkdir -p $(ROUTED_EQUIV_DIR)/in
	cp $(NETLIST_SYNTH) $(ROUTED_EQUIV_DIR)/in/synth.v
	cp $(NETLIST_ROUTED) $(ROUTED_EQUIV_DIR)/in/routed.v

pnr-equiv-routed: ROUTED_CANDIDATE = routed.v
pnr-equiv-routed: ROUTED_REPORT = equiv.json
pnr-equiv-routed: routed-inputs
	printf '%s\n' "$$routed_equiv_job" > $(ROUTED_EQUIV_DIR)/equiv.yaml
	cd $(ROUTED_EQUIV_DIR) && $(EQCHECK) --config equiv.yaml > equiv.log 2>&1; \
	  status=$$?; tail -5 equiv.log; echo "routed against synthesized $(PNR_NAME): exit $$status"; exit $$status

synth_equiv = $(MAKE) --no-print-directory $(1) NETLIST_DIR=$(SYNTH_EQUIV_DIR) NETLIST_ROUTED=$(NETLIST_SYNTH)

pnr-equiv-synth:
	$(call synth_equiv,pnr-equiv)

# Both steps run, and the block passes only when both pass.
pnr-equiv-steps:
	$(MAKE) --no-print-directory pnr-equiv-routed; first=$$?; \
	  $(MAKE) --no-print-directory pnr-equiv-synth; second=$$?; \
	  echo "equivalence in two steps $(PNR_NAME): $$first, $$second"; test $$first -eq 0 -a $$second -eq 0
