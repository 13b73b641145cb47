TESTS += top_pn_burst top_pn_burst96
top_pn_burst_TOP := svl_top
top_pn_burst_MODULE := test_top_pn_burst
top_pn_burst_PARAMS := P=32
top_pn_burst96_TOP := svl_top
top_pn_burst96_MODULE := test_top_pn_burst96
top_pn_burst96_PARAMS := P=96

# Burst positions from stream index FIRST on, with the carrier turn of each and the CPR model's slips
.PHONY: pn-burst-pick
pn-burst-pick:
	PYTHONPATH=dv:dv/tests $(PYTHON) -m tb.burst_pick --case $(or $(CASE),qpsk) --first $(FIRST)
