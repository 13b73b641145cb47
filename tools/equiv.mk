# Sequential equivalence of one mutated copy against the RTL, from reset, with
# eqcheck. The caller fills $(EQUIV_DIR)/in with gold.f, gate.f and the sources
# they name, because eqcheck refuses inputs in its own working folder.

EQCHECK ?= eqcheck
EQUIV_BUDGET ?= 1200
EQUIV_THREADS ?= 2
EQUIV_PARAM ?=
# A module without a reset input is compared once its pipeline has settled.
EQUIV_RESET ?= rst_ni
EQUIV_MODE = $(if $(EQUIV_RESET),mode: reset\nreset: {$(EQUIV_RESET): 0}\nreset_cycles: 1,mode: settled)
EQUIV_LIBS = $(filter-out $(SYNTH_MACROS:%=$(ASAP7_LIB_DIR)/%.lib),$(SYNTH_LIBS))
comma := ,
empty :=
space := $(empty) $(empty)

.PHONY: equiv-run
equiv-run:
	@test -n "$(EQUIV_DIR)" -a -n "$(EQUIV_TOP)" || (echo "equiv-run: EQUIV_DIR and EQUIV_TOP are needed"; exit 2)
	@rm -rf $(EQUIV_DIR)/in/stages $(EQUIV_DIR)/exit.txt
	cd $(EQUIV_DIR) && $(GATESYN) --top $(EQUIV_TOP) $(EQUIV_LIBS:%=--lib %) \
	  $(EQUIV_PARAM:%=-G %) --sdc $(abspath $(SYNTH_SDC)) --dont-use '$(SYNTH_DONT_USE)' \
	  --same-polarity --ignore-assertions --stages in/stages --threads $(EQUIV_THREADS) \
	  -o in/net.v -f in/gate.f > synth.log 2>&1 || (tail -20 $(EQUIV_DIR)/synth.log; exit 1)
	cd $(EQUIV_DIR) && $(GATESYN) ref --top $(EQUIV_TOP) $(EQUIV_LIBS:%=--lib %) \
	  $(EQUIV_PARAM:%=-G %) --ignore-assertions --findings in/findings.txt \
	  -o in/ref.v -f in/gold.f > ref.log 2>&1 || (tail -20 $(EQUIV_DIR)/ref.log; exit 1)
	sed -e 's|@TOP@|$(EQUIV_TOP)|g' -e 's|@MODE@|$(EQUIV_MODE)|' -e 's|@LIBS@|$(subst $(space),$(comma) ,$(strip $(EQUIV_LIBS)))|' \
	  -e 's|@BUDGET@|$(EQUIV_BUDGET)|' -e 's|@THREADS@|$(EQUIV_THREADS)|' \
	  tools/equiv.yaml > $(EQUIV_DIR)/job.yaml
	cd $(EQUIV_DIR) && { $(EQCHECK) --config job.yaml > eqcheck.log 2>&1; code=$$?; \
	  echo $$code > exit.txt; tail -1 eqcheck.log; exit $$code; }
