# NETLIST AGAINST NETLIST
# Where the routed netlist of a block is too large to be proved against the RTL
# at once, it is proved against its own synthesized netlist with Yosys and
# ABC's dsec, and the synthesized netlist against the RTL (pnr-equiv-synth).
NETLIST_GOLD ?= $(PNR_DIR)/synth/netlist.v
NETLIST_GATE ?= $(PNR_RESULTS)/6_final.v
DSEC_WALL ?= 3600
DSEC_LIBS = $(filter-out $(SYNTH_MACROS:%=$(ASAP7_LIB_DIR)/%.lib),$(SYNTH_LIBS))
DSEC_DIR = $(PNR_DIR)/dsec
dsec_run = $(PYTHON) syn/equiv/netlist_equiv.py --top $(UNIT) --gold $(NETLIST_GOLD) --gate $(1) \
  $(DSEC_LIBS:%=--lib %) --timeout $(DSEC_WALL) --work $(2)

.PHONY: pnr-dsec pnr-dsec-fault pnr-equiv-steps

pnr-dsec: pnr-runs
	$(call dsec_run,$(NETLIST_GATE),$(DSEC_DIR)/routed)

# Planted fault
# The first AND2 cell of a copy of the routed netlist becomes an OR2, and the
# target passes only when the copy is found different.
pnr-dsec-fault: pnr-runs
	@mkdir -p $(DSEC_DIR)/fault
	awk '!done && /^ *AND2x2_ASAP7_75t_R /{sub(/AND2x2_ASAP7_75t_R/, "OR2x2_ASAP7_75t_R"); done = 1; print > "/dev/stderr"} \
	  {print} END {exit !done}' $(NETLIST_GATE) > $(DSEC_DIR)/fault/netlist.v
	$(call dsec_run,$(DSEC_DIR)/fault/netlist.v,$(DSEC_DIR)/fault); \
	  status=$$?; echo "planted fault $(PNR_NAME): exit $$status"; test $$status -eq 1

# Both steps, the routed netlist against the synthesized one first
pnr-equiv-steps: pnr-dsec
	$(MAKE) --no-print-directory pnr-equiv-synth
