svl_fe
======

The front end takes the four 8-bit ADC lanes and hands two 10-bit complex
streams to the CD unit. Per lane it removes an integer skew of 0 to 31 samples
and a DC offset. Per polarization an AGC scales the stream so that its mean
power sits at a programmable target. Lanes XI and XQ form the real and
imaginary parts of X, lanes YI and YQ those of Y.

Fractional deskew, Gram-Schmidt IQ correction and loss of signal are not built
yet. Their pipeline stages are already in place as plain registers, so adding
them will not change the latency. ``stat_o.los`` is driven low.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - width
     - meaning
   * - ``restart_i``
     - 1
     - one-cycle pulse, returns DC and AGC loops to their reset state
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
     - ``agc_gain[0]`` (X) and ``agc_gain[1]`` (Y), ``los`` low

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
   * - R3, R4
     - reserved for the 4-tap fractional deskew FIR (registers only)
   * - R5
     - DC removal
   * - R6, R7
     - reserved for Gram-Schmidt IQ correction (registers only)
   * - R8
     - AGC product
   * - R9
     - AGC rounding and saturation
   * - R10
     - output register (loss-of-signal detection will sit beside it)

Configuration
-------------

The unit keeps one working copy of ``cfg_fe_t``. It is loaded from ``cfg_i``
in the cycle in which block t sits in R1 when block t is the first block after
reset or its epoch differs from the working epoch. Block t and every later
block use the new values. The fields then travel with the block, so each stage
and each loop update uses the configuration of the epoch of the block it
processes.

.. list-table::
   :header-rows: 1

   * - field
     - use
   * - ``deskew[l]``
     - delay of lane l (0 XI, 1 XQ, 2 YI, 3 YQ) in samples, 0 to 31
   * - ``dc_en``
     - DC removal on. When low, nothing is subtracted and the estimate is
       cleared.
   * - ``dc_shift``
     - DC loop step, 2^-dc_shift of the block mean
   * - ``agc_en``
     - AGC on. When low, the gain is unity and the gain register is set to
       unity.
   * - ``agc_target``
     - wanted mean of re^2 + im^2 per sample at the output, in output LSB^2
   * - ``agc_shift``
     - AGC loop step

With 10-bit outputs a target of 32768 (RMS 128 per component) leaves about
12 dB of headroom, and it is the register reset value.

Datapath
--------

All samples are signed. ``rnd(v, s)`` is ``(v + 2^(s-1)) >> s`` with an
arithmetic shift (``v`` itself for s = 0), and ``satW`` clamps to the signed
W-bit range.

Integer deskew
^^^^^^^^^^^^^^

Lane l of block t is delayed by ``d = deskew[l]`` samples:

``a[i] = cur[i - d]`` for ``i >= d``, else ``prev[2P + i - d]``

where ``cur`` is the lane of block t and ``prev`` the lane of block t-1. The
history ``prev`` is zero after reset, so the first block takes zeros for its
first d samples. A change of ``deskew`` takes effect on the first block of the
new epoch with the previous block as history, so the stream repeats or drops
samples once, as expected for a skew step.

DC removal
^^^^^^^^^^

Each lane has an estimate ``dc`` (16 bits signed, 8 fraction bits, in ADC
LSB). The output of the stage has 2 fraction bits and 11 bits in all:

``e[i] = 4*a[i] - rnd(dc, 6)`` when ``dc_en``, else ``4*a[i]``

No saturation is needed because ``e`` stays within [-1024, 1020].

The block statistic of a lane is ``S = sum(e[i])`` over the first M samples
of the block, with M = 64 for P = 32 and M = 128 for P = 96 (the largest power
of two not above 2P). The update formed from block t is

``dc = sat16(dc + rnd(S, dc_shift + log2(M) - 6))`` when ``dc_en``, else
``dc = 0``

so the loop gain is ``2^-dc_shift``. The subtraction of block t runs in cycle
t + 4 and its update is written at the end of cycle t + 8, so block t uses an
estimate that holds the updates of blocks up to t - 5 and no later. Because of
this five-block delay, ``dc_shift`` below 2 can oscillate, and we use 2 or more
(the register reset value is 4).

AGC
^^^

Each polarization has a gain ``g`` (16 bits unsigned, 10 fraction bits, so
1024 is unity). ``stat_o.agc_gain`` shows the register itself, so a write at
the end of cycle c is seen from cycle c + 1. Both components of every sample
are scaled:

``y = sat10(rnd(e * g_eff, 10))`` with ``g_eff = g`` when ``agc_en``, else 1024

With unity gain an ADC code c leaves as ``4c`` (DC removal off). The power
statistic of a polarization is ``Q = sum(y_re^2 + y_im^2)`` over the first M
samples of the block, on the saturated output values. The update formed from
block t is

``err = agc_target - rnd(Q, log2(M))`` (signed, 21 bits)

``g = min(max(g + rnd(err, agc_shift + 8), 0), 65535)`` when ``agc_en``, else
``g = 1024``

The product of block t is formed in cycle t + 7 and its update is written at
the end of cycle t + 14, so block t uses a gain that holds the updates of blocks
up to t - 8 and no later. Near unity gain and the default target the loop gain
is about ``2^-(agc_shift+2)``, so ``agc_shift`` of 2 or more is stable with the
eight-block delay (the register reset value is 4). The loop gain is inversely
proportional to ``g``, so a hot input that settles at a gain of 0.5 needs one
more step of ``agc_shift``.

Reset and restart
-----------------

.. list-table::
   :header-rows: 1

   * - state
     - reset and restart value
   * - ``dc`` of every lane
     - 0
   * - ``g`` of both polarizations
     - 1024
   * - deskew history
     - 0 (reset only)

A restart in cycle c sets ``dc`` and ``g`` to these values at the end of
cycle c. Any update that would be written in cycle c or later from a block
whose subtraction (for ``dc``) or product (for ``g``) happened in cycle c or
earlier is dropped. Therefore blocks t >= c - 3 are the first to see the reset
``dc`` and also the first whose DC statistics count, and blocks t >= c - 6 are
the first to see the reset gain and the first whose power statistics count.
The datapath, the deskew history and the configuration are untouched, and the
latency does not change.

Assertions
----------

- ``side_o.valid`` never falls once it has risen.
- Outputs are known while ``side_o.valid`` is high.
- ``cfg_i`` is known whenever the working copy loads, and ``restart_i`` and
  ``epoch_i`` are always known.
- A restart empties the statistics pipelines of both loops.
- ``P`` is 32 or 96 at elaboration.
