TESTS += top_ber
top_ber_TOP := svl_top
top_ber_MODULE := test_top_ber
top_ber_PARAMS := P=32

# Whole-chain SNR penalty against the float twin at BER 1e-3, on the bit-true chain model (long run).
# Each point acquires from reset at its own SNR, with the blind phases at their reset lengths, and its errors
# count once both pilot searches hold lock to the end. With ACQ_SNR set the loops acquire at that SNR first.
# DGD and FORM set the channel's DGD in symbols (a quarter symbol if not given) and the timing detector form of both
# chains, as for make timing-sweep. BER_SEEDS runs fewer seeds a point.
BER_CHANNEL = $(if $(DGD),--dgd $(DGD)) $(if $(FORM),--form $(FORM)) $(if $(ACQ_SNR),--acq-snr $(ACQ_SNR))

.PHONY: ber-sweep ber-sweep-16qam
ber-sweep:
	PYTHONPATH=dv $(PYTHON) -m tb.ber --mod qpsk --snr 10 10.5 11 --twin-snr 10 10.5 11 --seeds $(or $(BER_SEEDS),3) --blocks 6000 --limit 0.5 $(BER_CHANNEL)

ber-sweep-16qam:
	PYTHONPATH=dv $(PYTHON) -m tb.ber --mod 16qam --snr 17.5 18 18.5 --twin-snr 17 17.5 18 --seeds $(or $(BER_SEEDS),2) --blocks 7000 --limit 1.0 $(BER_CHANNEL)

# Decision SNR of the float twin and the bit-true chain on the same channel streams (a measurement, no limit)
.PHONY: float-chain
float-chain:
	PYTHONPATH=dv $(PYTHON) -m tb.ber --decision --mod qpsk --snr 12 16 --seeds 2
	PYTHONPATH=dv $(PYTHON) -m tb.ber --decision --mod 16qam --snr 24 30 --seeds 2 --blocks 6000
