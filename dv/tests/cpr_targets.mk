TESTS += cpr_targets cpr_targets96
cpr_targets_TOP := svl_cpr
cpr_targets_MODULE := test_cpr_targets
cpr_targets_PARAMS := P=32
cpr_targets96_TOP := svl_cpr
cpr_targets96_MODULE := test_cpr_targets96
cpr_targets96_PARAMS := P=96

# Capture, jitter and aid sweeps of the DPLL on the bit-true model, outside CI
.PHONY: cpr-capture cpr-jitter cpr-aid
cpr-capture:
	cd dv && $(PYTHON) -m model.cpr_targets capture

cpr-jitter:
	cd dv && $(PYTHON) -m model.cpr_targets jitter

cpr-aid:
	cd dv && $(PYTHON) -m model.cpr_targets aid
