# Elaboration check with gatesyn: no latch, combinational loop, undriven or
# multiply driven net.

GATESYN ?= gatesyn

elab-%:
	@mkdir -p $(BUILD)/elab
	$(GATESYN) lint --top $(TOP) --rules chip --no-latches -G P=$* -f $(FILELIST) \
	  > $(BUILD)/elab/P$*.log 2>&1 || (tail -40 $(BUILD)/elab/P$*.log; exit 1)
	@echo "elab P=$*: clean"
