Known issues
============

Each line is a failing test, a missed target or a feature not yet built, with
its reason.

Targets and conflicts
---------------------

- Small-build DPLL at the stated gains. At P = 32 and Kp = 2^-4 the block-start
  phase moves by P*Kp = 2 times the block's mean error, so the proportional
  block recursion is e(b+1) = -e(b), a pole at -1 that the weak integral path
  barely damps. At BER 1e-3 the block-start phase error reaches about 0.47 rad
  RMS and quadrant slips follow. No change inside the required structure
  (block-start phase plus Kp times one prefix sum, closed in one clock) moves
  that pole, so the small-build capture and jitter targets at the stated
  settings are expected to fail. They will be reported as measured, and also at
  Kp = 2^-5 (P*Kp = 1). The reset value of KP_SHIFT is 5 in the small build for
  this reason.
