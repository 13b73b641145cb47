# Elaboration check with gatesyn: no latch, combinational loop, undriven or
# multiply driven net. A build name is P with an fd suffix for EQ_FD = 1.

GATESYN ?= gatesyn

elab-%:
	@mkdir -p $(BUILD)/elab
	$(GATESYN) lint --top $(TOP) --rules chip --no-latches -G P=$(subst fd,,$*) \
	  -G EQ_FD=$(if $(findstring fd,$*),1,0) -f $(FILELIST) \
	  > $(BUILD)/elab/$*.log 2>&1 || (tail -40 $(BUILD)/elab/$*.log; exit 1)
	@echo "elab $*: clean"
