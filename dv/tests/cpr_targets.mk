TESTS += cpr_targets cpr_targets96
cpr_targets_TOP := svl_cpr
cpr_targets_MODULE := test_cpr_targets
cpr_targets_PARAMS := P=32
cpr_targets96_TOP := svl_cpr
cpr_targets96_MODULE := test_cpr_targets96
cpr_targets96_PARAMS := P=96

# Capture, jitter and aid sweeps of the DPLL on the bit-true model, outside CI. AID_EN=0 runs the
# capture with the frequency aid off.
.PHONY: cpr-capture cpr-jitter cpr-aid cpr-reach cpr-gate cpr-step
cpr-capture:
	cd dv && $(PYTHON) -m model.cpr_targets capture $(if $(AID_EN),--aid-en $(AID_EN))

cpr-jitter:
	cd dv && $(PYTHON) -m model.cpr_targets jitter

cpr-aid:
	cd dv && $(PYTHON) -m model.cpr_targets aid

# Reach of the loop without the aid, and the aid gate over 10^6 symbols and after a step, both builds
cpr-reach:
	cd dv && $(PYTHON) -m model.cpr_targets reach

cpr-gate:
	cd dv && $(PYTHON) -m model.cpr_targets gate

cpr-step:
	cd dv && $(PYTHON) -m model.cpr_targets step

# Gate and step runs of 16QAM at the small build's bring-up values (AID_SHIFT 4, REOPEN_THRESH 512)
.PHONY: cpr-gate-qam cpr-step-qam
cpr-gate-qam:
	cd dv && $(PYTHON) -m model.cpr_targets gate --p 32 --mod 16qam --aid-shift 4 --reopen-thresh 512

cpr-step-qam:
	cd dv && $(PYTHON) -m model.cpr_targets step --p 32 --mod 16qam --aid-shift 4 --reopen-thresh 512

# Bit-true and floating-point loops on the recorded CPR input of 16QAM start-up runs at 19.4 dB (about 10 minutes)
.PHONY: cpr-replay
cpr-replay:
	PYTHONPATH=dv $(PYTHON) -m tb.cpr_replay --seeds 1 2 3 4 5 --copies 20 --aid-shift 3
