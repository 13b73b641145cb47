# 16QAM start-up with the bring-up writes of the interface specification, five seeds on the RTL (long run)
LONG_TESTS += top_qam_seeds
top_qam_seeds_TOP := svl_top
top_qam_seeds_MODULE := test_top_qam_seeds
top_qam_seeds_PARAMS := P=32

# Start-up from reset on the bit-true chain model, the BER scenario's channel at one SNR throughout (long runs)
STARTUP = PYTHONPATH=dv $(PYTHON) -m tb.startup
.PHONY: startup-16qam startup-16qam96 startup-16qam-short startup-ber startup-ber-qpsk startup-ber-16qam
startup-16qam:
	$(STARTUP) --mod 16qam --p 32 --snr 30 --seeds 1 20 --blocks 5000 --min-snr 20 --max-ber 1e-4

startup-16qam96:
	$(STARTUP) --mod 16qam --p 96 --snr 30 --seeds 1 5 --blocks 5000 --min-snr 20 --max-ber 1e-4

# The seed that failed at the shorter blind phases runs in CI with the tests
test: startup-16qam-short

startup-16qam-short:
	$(STARTUP) --mod 16qam --p 32 --snr 30 --seeds 5 5 --blocks 5000 --min-snr 20 --max-ber 1e-4

# At the SNR of BER 1e-3 from reset, with no higher-SNR phase
startup-ber: startup-ber-qpsk startup-ber-16qam

startup-ber-qpsk:
	$(STARTUP) --mod qpsk --p 32 --snr 11.4 --seeds 1 5 --blocks 4000 --min-snr 9.5 --max-ber 3e-3

startup-ber-16qam:
	$(STARTUP) --mod 16qam --p 32 --snr 19.4 --seeds 1 5 --blocks 5000 --min-snr 16 --max-ber 3e-3

# Monitor readings (SNAP_SNR, SNAP_FOE, SNAP_TL_FREQ) against the channel and the stated bounds (long run)
.PHONY: monitor-accuracy
monitor-accuracy:
	PYTHONPATH=dv $(PYTHON) -m tb.monitor
