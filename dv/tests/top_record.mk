# Recorded runs of the +0.1/T capture scenarios and of the reopen step, replayed on the chain model (long, 2 to
# 15 minutes each)
LONG_TESTS += top_offset_record96 top_noise_record top_step_record
top_offset_record96_TOP := svl_top
top_offset_record96_MODULE := test_top_offset_record
top_offset_record96_PARAMS := P=96
top_noise_record_TOP := svl_top
top_noise_record_MODULE := test_top_noise_record
top_noise_record_PARAMS := P=32
top_step_record_TOP := svl_top
top_step_record_MODULE := test_top_step_record
top_step_record_PARAMS := P=32

# Wrong symbols of the recorded runs on the chain model from their case files, with the loop state around
# each one and the floating-point receiver on the same channel. The step case also runs the chain on the
# channel that has the stepped frequency from the start, with the same ADC codes from the step on.
# (about 2 minutes, no simulator)
.PHONY: cpr-event
cpr-event:
	PYTHONPATH=dv:dv/tests $(PYTHON) -m tb.cpr_event --case dv/tests/cases/cpr_event_offset96.json --twin
	PYTHONPATH=dv:dv/tests $(PYTHON) -m tb.cpr_event --case dv/tests/cases/cpr_event_noise_start.json --twin
	PYTHONPATH=dv:dv/tests $(PYTHON) -m tb.cpr_event --case dv/tests/cases/cpr_event_step_reopen.json --twin \
	  --steady
