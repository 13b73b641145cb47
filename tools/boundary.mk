# Paths that cross a unit from input to output, one gatesyn run per row of
# syn/boundary.tsv, and the drivers of box pins, one boxed gatesyn run per row
# of syn/boundary_boxes.tsv. A run that fails or leaves no result fails the target.
BOUNDARY_TABLE = syn/boundary.tsv
BOUNDARY_BOX_TABLE = syn/boundary_boxes.tsv
BOUNDARY_RUNS ?= $(shell awk -F'\t' '!/^#/ && NF {print $$1}' $(BOUNDARY_TABLE))
BOUNDARY_BOX_RUNS ?= $(shell awk -F'\t' '!/^#/ && NF {print $$1}' $(BOUNDARY_BOX_TABLE))
boundary_field = $(shell awk -F'\t' '$$1 == "$(2)" {print $$$(3)}' $(1))

.PHONY: boundary-check
boundary-check:
	@status=0; for run in $(BOUNDARY_RUNS); do \
	  $(MAKE) --no-print-directory boundary-$$run || status=1; \
	done; for run in $(BOUNDARY_BOX_RUNS); do \
	  $(MAKE) --no-print-directory boundary-box-$$run || status=1; \
	done; exit $$status

boundary-%:
	@test -n "$(call boundary_field,$(BOUNDARY_TABLE),$*,2)" || \
	  (echo "boundary: no row $* in $(BOUNDARY_TABLE)"; exit 2)
	@mkdir -p $(BUILD)/boundary/$*
	@rm -f $(BUILD)/boundary/$*/boundary.txt
	@$(GATESYN) tools/boundary.tcl top $(call boundary_field,$(BOUNDARY_TABLE),$*,2) \
	  param "$(call boundary_field,$(BOUNDARY_TABLE),$*,3)" filelist $(FILELIST) sdc $(SYNTH_SDC) \
	  out $(BUILD)/boundary/$* threads $(SYNTH_THREADS) libs "$(SYNTH_LIBS)" dont_use "$(SYNTH_DONT_USE)" \
	  macros "$(SYNTH_MACROS)" blackbox "$(SYNTH_BLACKBOX)" \
	  allowed "$(call boundary_field,$(BOUNDARY_TABLE),$*,4)" due "$(call boundary_field,$(BOUNDARY_TABLE),$*,5)" \
	  > $(BUILD)/boundary/$*/synth.log 2>&1; status=$$?; \
	  if [ -f $(BUILD)/boundary/$*/boundary.txt ]; then cat $(BUILD)/boundary/$*/boundary.txt; \
	  else tail -20 $(BUILD)/boundary/$*/synth.log; echo "boundary $*: no result"; status=1; fi; \
	  exit $$status

boundary-box-%:
	@test -n "$(call boundary_field,$(BOUNDARY_BOX_TABLE),$*,2)" || \
	  (echo "boundary: no row $* in $(BOUNDARY_BOX_TABLE)"; exit 2)
	@mkdir -p $(BUILD)/boundary/$*
	@rm -f $(BUILD)/boundary/$*/netlist.v
	$(call synth_run,$(call boundary_field,$(BOUNDARY_BOX_TABLE),$*,2),$(call boundary_field,$(BOUNDARY_BOX_TABLE),$*,3),$(BUILD)/boundary/$*,$(SYNTH_MACROS) $(call boundary_field,$(BOUNDARY_BOX_TABLE),$*,4))
	@echo "unit              $(call boundary_field,$(BOUNDARY_BOX_TABLE),$*,2) $(call boundary_field,$(BOUNDARY_BOX_TABLE),$*,3)"
	@$(PYTHON) tools/boundary_net.py $(BUILD)/boundary/$*/netlist.v \
	  --boxes $(call boundary_field,$(BOUNDARY_BOX_TABLE),$*,4) --pins $(call boundary_field,$(BOUNDARY_BOX_TABLE),$*,5) \
	  --cells $(call boundary_field,$(BOUNDARY_BOX_TABLE),$*,6) \
	  $(if $(filter own,$(call boundary_field,$(BOUNDARY_BOX_TABLE),$*,7)),--own)
