svl_fe
======

The front end takes the four 8-bit ADC lanes and hands two 10-bit complex
streams to the CD unit. Per lane it removes an integer skew of 0 to 31 samples,
applies a 4-tap fractional deskew filter and removes the DC offset. Per
polarization a Gram-Schmidt stage corrects IQ imbalance and an AGC scales the
stream so that its mean power sits at a programmable target. Lanes XI and XQ
form the real and imaginary parts of X, lanes YI and YQ those of Y.

The unit also measures the block power of each polarization ahead of the IQ
stage and raises loss of signal (LOS) when the input has gone away. During LOS
the front end freezes its own loops and keeps its latency.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - width
     - meaning
   * - ``restart_i``
     - 1
     - one-cycle pulse, returns the DC, IQ and AGC loops to their reset state
   * - ``cfg_i``
     - ``cfg_fe_t``
     - active configuration from the registers
   * - ``epoch_i``
     - 1
     - configuration epoch, sampled with the ADC block of the same cycle
   * - ``adc_xi_i`` .. ``adc_yq_i``
     - 2P x 8
     - ADC lanes, sample i in bits ``[8i +: 8]``, sample 0 oldest
   * - ``x_o``, ``y_o``
     - ``smp_t [2P]``
     - output blocks, real part from lane XI (YI), imaginary from XQ (YQ)
   * - ``side_o``
     - ``side_t``
     - valid and epoch of the output block
   * - ``stat_o``
     - ``stat_fe_t``
     - AGC gains, LOS, block power and IQ correlation, index 0 is X

Timing
------

The block on the ADC ports in cycle t is called block t. It leaves on
``x_o``/``y_o`` in cycle t + 10 (``LAT_FE``). The first block accepted is the
one on the ports in the first cycle after reset ends, and ``side_o.valid``
rises 10 cycles later and then stays high. ADC data seen during reset are
discarded. ``side_o.epoch`` is ``epoch_i`` of cycle t.

Register k of the pipeline holds block t in cycle t + k:

.. list-table::
   :header-rows: 1

   * - register
     - content
   * - R1
     - ADC lanes, ``epoch_i``, working configuration
   * - R2
     - integer deskew
   * - R3
     - fractional deskew products, summed in pairs
   * - R4
     - fractional deskew sum, rounding and saturation
   * - R5
     - DC removal
   * - R6
     - IQ correction products
   * - R7
     - IQ correction sums, rounding and saturation
   * - R8
     - AGC product
   * - R9
     - AGC rounding and saturation
   * - R10
     - output register, with ``stat_o.power`` and ``stat_o.los`` of block t

Configuration
-------------

The unit keeps one working copy of ``cfg_fe_t``. It is loaded from ``cfg_i``
in the cycle in which block t sits in R1 when block t is the first block after
reset or its epoch differs from the working epoch. Block t and every later
block use the new values. The fields then travel with the block, so each stage
and each loop update uses the configuration of the epoch of the block it
processes, the LOS thresholds included.

.. list-table::
   :header-rows: 1

   * - field
     - use
     - reset value
   * - ``deskew[l]``
     - delay of lane l (0 XI, 1 XQ, 2 YI, 3 YQ) in samples, 0 to 31
     - 0
   * - ``frac_en``
     - fractional deskew on. When low, every lane passes as ``4*a``.
     - 0
   * - ``frac_coef[l][k]``
     - tap k of lane l, signed, 64 is 1.0
     - 64 for k = 1, else 0
   * - ``dc_en``
     - DC removal on. When low, nothing is subtracted and the estimate is
       cleared.
     - 1
   * - ``dc_shift``
     - DC loop step, 2^-dc_shift of the block mean
     - 4
   * - ``iq_en``
     - IQ correction on. When low, I and Q pass unchanged and the estimates
       are cleared.
     - 0
   * - ``iq_shift``
     - IQ loop step
     - 6
   * - ``agc_en``
     - AGC on. When low, the gain is unity and the gain register is set to
       unity.
     - 1
   * - ``agc_target``
     - wanted mean of re^2 + im^2 per sample at the output, in output LSB^2
     - 32768
   * - ``agc_shift``
     - AGC loop step
     - 4
   * - ``los_low``
     - block power below which a block counts as lost, ADC LSB^2
     - 64
   * - ``los_high``
     - block power above which LOS ends, ADC LSB^2
     - 128
   * - ``los_hold``
     - lost blocks in a row that raise LOS
     - 16

The reset values are the register reset values. At unity gain the AGC target
of 32768 (RMS 128 per component) corresponds to an input power of 2048 ADC
LSB^2 (RMS 32 per lane), and ``los_low`` and ``los_high`` sit 15 dB and 12 dB
below that level. ``iq_en`` is low after reset because IQ correction needs the
AGC settled before it adapts.

Datapath
--------

All samples are signed. ``rnd(v, s)`` is ``(v + 2^(s-1)) >> s`` with an
arithmetic shift (``v`` itself for s = 0), and ``satW`` clamps to the signed
W-bit range. M is 64 for P = 32 and 128 for P = 96 (the largest power of two
not above 2P). Block statistics use the first M samples of the block.

Integer deskew
^^^^^^^^^^^^^^

Lane l of block t is delayed by ``d = deskew[l]`` samples:

``a[i] = cur[i - d]`` for ``i >= d``, else ``prev[2P + i - d]``

where ``cur`` is the lane of block t and ``prev`` the lane of block t-1. The
history ``prev`` is zero after reset, so the first block takes zeros for its
first d samples. A change of ``deskew`` takes effect on the first block of the
new epoch with the previous block as history, so the stream repeats or drops
samples once, as expected for a skew step.

Fractional deskew
^^^^^^^^^^^^^^^^^

Each lane has a 4-tap FIR on the integer-deskewed samples. Its output ``f``
has two fraction bits (ADC LSB / 4) and 10 bits in all:

.. code-block:: text

   f[i] = sat10(rnd(c0*a[i+1] + c1*a[i] + c2*a[i-1] + c3*a[i-2], 4))   frac_en
   f[i] = 4*a[i]                                                      otherwise

with ``ck = frac_coef[l][k]`` of block t. Tap 1 is the current sample, so the
reset coefficients (0, 64, 0, 0) give ``f = 4*a`` exactly and the filter adds
no delay. ``a[2P]`` is sample 0 of the integer-deskewed lane of block t+1, and
``a[-1]`` and ``a[-2]`` are samples 2P-1 and 2P-2 of block t-1 (zero after
reset). A delay of a fraction x of a sample is set with taps that interpolate
between ``a[i]`` and ``a[i-1]``, and an advance with taps between ``a[i+1]``
and ``a[i]``. The sum of the four taps sets the lane gain.

DC removal
^^^^^^^^^^

Each lane has an estimate ``dc`` (16 bits signed, 8 fraction bits, in ADC
LSB). The output of the stage has 2 fraction bits and 11 bits in all:

``e[i] = f[i] - rnd(dc, 6)`` when ``dc_en``, else ``f[i]``

No saturation is needed because ``e`` stays within [-1024, 1023].

The block statistic of a lane is ``S = sum(e[i])`` over the first M samples.
The update formed from block t is

``dc = sat16(dc + rnd(S, dc_shift + log2(M) - 6))`` when ``dc_en``, else
``dc = 0``

The subtraction of block t runs in cycle t + 4 and its update is written at
the end of cycle t + 8, so block t uses an estimate that holds the updates of
blocks up to t - 5 and no later. ``dc_shift`` must be 2 or more, or the loop
can oscillate.

IQ correction
^^^^^^^^^^^^^

Each polarization has two estimates, the IQ correlation ``rho`` and the
amplitude imbalance ``amp``. Both are 16 bits signed with 14 fraction bits
(16384 is 1.0). They give three coefficients:

.. code-block:: text

   gI = 16384 - amp
   gQ = 16384 + amp
   c  = -rnd(gQ * rho, 14)

For every sample, with ``I`` and ``Q`` the DC-removed real and imaginary parts
(``e`` of lanes XI and XQ for X):

.. code-block:: text

   I' = sat11(rnd(gI*I, 14))              iq_en
   Q' = sat11(rnd(gQ*Q + c*I, 14))        iq_en
   I' = I,  Q' = Q                        otherwise

The products are formed in cycle t + 5 with the coefficients of cycle t + 5, which
are computed from ``rho`` and ``amp`` as they stood in cycle t + 3.

The estimates are driven by the AGC output ``y`` of the same polarization, so
the loop sees the power that the AGC holds at its target. For the first M
samples of block t:

.. code-block:: text

   Sxy = sum(y.re * y.im)
   Sd  = sum(y.re^2 - y.im^2)
   rho = clamp(rho + rnd(Sxy, log2(M) + iq_shift), -16384, 16384)
   amp = clamp(amp + rnd(Sd, log2(M) + iq_shift + 2), -4096, 4096)

When the block has ``iq_en`` low, the update sets both to 0 instead. The
update of block t is written at the end of cycle t + 14, so block t is
corrected with estimates that hold the updates of blocks up to t - 12 and no
later. At the default AGC target the loop gain of both estimates is
``2^-iq_shift``, and it scales with ``agc_target``. ``iq_shift`` must be 4 or
more.

``stat_o.iq_rho`` shows ``rho`` of each polarization as registered.

AGC
^^^

Each polarization has a gain ``g`` (16 bits unsigned, 10 fraction bits, so
1024 is unity). ``stat_o.agc_gain`` shows the register itself, so a write at
the end of cycle c is seen from cycle c + 1. Both components of every sample
are scaled:

``y = sat10(rnd(e' * g_eff, 10))`` with ``g_eff = g`` when ``agc_en``, else 1024

where ``e'`` is the IQ-corrected sample. With unity gain and every correction
off, an ADC code c leaves as ``4c``. The power statistic of a polarization is
``Q = sum(y_re^2 + y_im^2)`` over the first M samples of the block, on the
saturated output values. The update formed from block t is

``err = agc_target - rnd(Q, log2(M))`` (signed, 21 bits)

``g = min(max(g + rnd(err, agc_shift + 8), 0), 65535)`` when ``agc_en``, else
``g = 1024``

The product of block t is formed in cycle t + 7 and its update is written at
the end of cycle t + 14, so block t uses a gain that holds the updates of blocks
up to t - 8 and no later. ``agc_shift`` must be 2 or more near unity gain,
and one more for an input that settles at a gain of 0.5, because the loop gain
is inversely proportional to ``g``.

Block power and loss of signal
------------------------------

The block power of a polarization is taken on the DC-removed samples ``e``
(before IQ correction and AGC, so that the AGC cannot hide a fading input):

``power = min(rnd(sum(e.re^2 + e.im^2), log2(M) + 4), 65535)``

over the first M samples, in ADC LSB^2 per complex sample. It is shown on
``stat_o.power`` in cycle t + 10, together with the LOS flag that block t
leaves behind.

A block is lost when the power of both polarizations is below ``los_low``.
The unit counts lost blocks in a row (an 8-bit count that saturates and
returns to 0 on any block that is not lost). LOS is raised by the lost block
that brings the count to ``los_hold`` (a hold of 0 acts as 1). While LOS is
high, the first block with the power of either polarization above
``los_high`` clears it. ``los_high`` must not be below ``los_low``.

While ``stat_o.los`` is high, the DC, IQ and AGC loops hold. Any update whose
write cycle (t + 8 for DC, t + 14 for IQ and AGC) sees ``stat_o.los`` high is
dropped, and the estimates keep their values. Nothing else changes. The
datapath keeps running, the latency is unchanged, and the updates resume with
the first write cycle after LOS has cleared.

LOS, its count and the power pipeline are cleared by reset only. Restart does
not touch them, so the top level can hold the units behind the front end in
restart for as long as LOS is high.

Reset and restart
-----------------

.. list-table::
   :header-rows: 1

   * - state
     - reset value
     - restart value
   * - ``dc`` of every lane
     - 0
     - 0
   * - ``rho`` and ``amp`` of both polarizations
     - 0
     - 0
   * - ``g`` of both polarizations
     - 1024
     - 1024
   * - deskew and FIR history
     - 0
     - kept
   * - LOS, lost-block count, ``stat_o.power``
     - 0
     - kept

A restart in cycle c sets ``dc``, ``rho``, ``amp`` and ``g`` to these values at
the end of cycle c. Any update that would be written in cycle c or later from a
block whose subtraction (for ``dc``), IQ product (for ``rho`` and ``amp``) or
AGC product (for ``g``) happened in cycle c or earlier is dropped. Therefore
blocks t >= c - 3 are the first to see the reset ``dc`` and the first whose DC
statistics count, blocks t >= c - 4 are the first whose IQ statistics count,
and blocks t >= c - 6 are the first to see the reset gain and the first whose
power statistics count. The IQ coefficients follow ``rho`` and ``amp`` two
cycles later, so blocks t >= c - 2 are the first corrected with the reset
values. The datapath and the configuration are untouched, and the latency does
not change.

Assertions
----------

- ``side_o.valid`` never falls once it has risen.
- Outputs are known while ``side_o.valid`` is high.
- ``cfg_i`` is known whenever the working copy loads, and ``restart_i`` and
  ``epoch_i`` are always known.
- A restart empties the statistics pipelines of the DC, IQ and AGC loops.
- ``rho`` and ``amp`` stay within their clamps.
- ``P`` is 32 or 96 at elaboration.
