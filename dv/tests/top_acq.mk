TESTS += top_acq_noisy
top_acq_noisy_TOP := svl_top
top_acq_noisy_MODULE := test_top_acq_noisy
top_acq_noisy_PARAMS := P=32

LONG_TESTS += top_acq_seeds
top_acq_seeds_TOP := svl_top
top_acq_seeds_MODULE := test_top_acq_seeds
top_acq_seeds_PARAMS := P=32

# Acquisition from reset at the SNR of BER 1e-3, five seeds per format, on the bit-true chain model (long run)
.PHONY: acq-sweep acq-sweep-16qam
acq-sweep:
	PYTHONPATH=dv $(PYTHON) -m tb.ber --acquire 11.4 --mod qpsk --snr 10.9 11.4 --seeds 5 --blocks 5000

acq-sweep-16qam:
	PYTHONPATH=dv $(PYTHON) -m tb.ber --acquire 19.4 --mod 16qam --snr 19.4 21 --seeds 5 --blocks 6000
