svl_demap
=========

The demapper turns each valid block of P symbols per polarization into one
AXI4-Stream beat of max-log LLRs, two per symbol in QPSK and four in 16QAM.
The LLRs are scaled by 1/sigma^2, where sigma^2 is a leaky average of the
decision error power of each polarization over every lane. The reciprocal
comes from a normalize step and a 64-entry table. A second leaky average of
the symbol power gives the monitor its signal figure. Beats pass through an
8-beat FIFO, so the chain never waits for ``m_axis_tready_i``. A beat that
finds the FIFO full is dropped and counted.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - width
     - meaning
   * - ``restart_i``
     - 1
     - restarts the noise estimate (a one-cycle pulse, or high
       throughout loss of signal)
   * - ``cfg_i``
     - ``cfg_demap_t``
     - active configuration
   * - ``mod_i``
     - ``mod_e``
     - active modulation format
   * - ``x_i``, ``y_i``
     - ``sym_t [P]``
     - pilot unit output blocks
   * - ``flag_x_i``, ``flag_y_i``
     - P
     - pilot flags per symbol
   * - ``lock_i``
     - 2
     - pilot lock per output polarization, aligned with the block
   * - ``side_i``
     - ``side_t``
     - valid and epoch of the input block
   * - ``m_axis_*``
     - see the Interface specification
     - AXI4-Stream master
   * - ``out_epoch_o``
     - 1
     - epoch of the newest valid block that has entered
   * - ``drop_o``
     - 1
     - one-cycle pulse per dropped beat
   * - ``stat_o``
     - ``stat_demap_t``
     - drop count, noise and signal estimates

Pipeline and latency
--------------------

The block on the input ports in cycle t is called block t. Register k holds
block t in cycle t + k:

.. list-table::
   :header-rows: 1

   * - register
     - content
   * - R1
     - symbols, slot values u, flags, lock bits, valid, epoch, working
       configuration
   * - R2
     - products ``u * R'`` with the rounding term added
   * - R3
     - shifted and saturated LLRs
   * - R4
     - saturated LLRs packed into a beat, written to the FIFO in this cycle
   * - R5
     - beat in the FIFO RAM, read in this cycle at the earliest
   * - R6
     - output register, ``m_axis_tvalid_o`` high

With an empty FIFO and a free output register, a valid block on the input in
cycle t is on the AXI4-Stream port in cycle t + 6 (``LAT_DEMAP``). Any wait
for ``m_axis_tready_i`` adds to this. Only valid blocks make beats.

Noise estimate
--------------

For each symbol of every lane of a polarization, the decision d is the
nearest point of the block's working format, taken per component v:

- QPSK: ``d = sgn(v) * 512``,
- 16QAM: ``d = sgn(v) * 3D`` when ``|v| >= 2D`` and ``sgn(v) * D`` otherwise,
  with ``D = SYM_QAM_D = 229``,

where ``sgn(0) = +1``. The error power is ``|z - d|^2``, an integer below
2^23. Pilots are treated like data. In 16QAM they sit on outer points. Per
valid block b:

.. code-block:: text

   mean_b = (((sum of the P error powers) >> 5) * M) >> 11
   N_b    = N_{b-1} + (((mean_b << 8) - N_{b-1}) >>> noise_shift_b)

with ``M = round(65536 / P)``, which is 2048 at P = 32 (so the mean is the sum
shifted by 5) and 683 at P = 96. ``N`` has 8 fraction bits (31 bits unsigned),
``>>>`` is an arithmetic shift that rounds toward minus infinity, and
``noise_shift_b`` is the working value of block b. The start value is ``N0 = 2^23``
(sigma^2 = 32768, an SNR of 12 dB at the nominal amplitude).

The estimate runs in a pipeline that advances only on valid blocks, so the
LLRs of block b use ``N_{b-5}``. ``N_j = N0`` for every j before the first
block after reset or restart.

Signal estimate
---------------

The signal average G follows the same rules with ``|z|^2`` (below 2^24) in
place of the error power:

.. code-block:: text

   pow_b = (((sum of the P values |z|^2) >> 5) * M) >> 11
   G_b   = G_{b-1} + (((pow_b << 4) - G_{b-1}) >>> noise_shift_b)

G is 28 bits unsigned with 4 fraction bits and starts at ``G0 = 2^23``, the
nominal QPSK power ``2 * 512^2``, after reset and restart. It is only
reported and does not scale the LLRs.

Reciprocal
----------

From ``n = max(N_{b-5}, 1)`` the exponent ``e`` is the index of the leading
one of n (0 to 30), and the 6 mantissa bits below it are
``m = (n >> (e - 6)) & 63`` when e >= 6 and ``m = (n << (6 - e)) & 63``
otherwise. The table gives ``R[m] = round(131072 / (129 + 2m))`` with round
half up, a 10-bit value from 514 to 1016:

.. code-block:: text

   m  0.. 7: 1016 1001  986  971  957  943  930  917
   m  8..15:  904  892  880  868  857  846  835  824
   m 16..23:  814  804  794  785  776  767  758  749
   m 24..31:  741  732  724  716  708  701  694  686
   m 32..39:  679  672  665  659  652  646  639  633
   m 40..47:  627  621  615  610  604  599  593  588
   m 48..55:  583  577  572  567  563  558  553  548
   m 56..63:  544  539  535  531  526  522  518  514

Then ``256 / N`` is close to ``R * 2^(-2-e)``. 16QAM uses the scaled value
``R16 = (R * 229 + 256) >> 9`` (230 to 454), because its LLRs grow with D
instead of 512.

LLRs
----

The LLR is in nats with an LSB of 1. With ``sigma^2 = N / 256`` the max-log
values are ``4 * 512 * v / sigma^2`` in QPSK and ``4 * D * u / sigma^2`` in
16QAM, where u is the slot value below. Each slot s of a symbol has a value
u and a scale R':

.. list-table::
   :header-rows: 1

   * - format
     - slot
     - u
     - R'
   * - QPSK
     - 0, 1
     - v
     - R
   * - 16QAM
     - 0, 1 (sign bits)
     - v when ``|v| <= 2D``, else ``2 * (v - sgn(v) * D)``
     - R16
   * - 16QAM
     - 2, 3 (inner/outer bits)
     - ``|v| - 2D``
     - R16

Here v is re for slots 0 and 2 and im for slots 1 and 3. Then:

.. code-block:: text

   prod = u * R'                           # signed, 23 bits
   s    = e - 9
   t    = (prod + 2^(s-1)) >>> s  if s > 0
          prod << -s              otherwise
   llr  = min(max(t, -31), 31)
   if llr == 0: llr = +1 if u >= 0 else -1

A positive LLR means bit 0 is the more likely value. The hard decision of a
slot is bit 1 exactly when ``u < 0``, which for the sign bits is ``v < 0``
and for the 16QAM inner/outer bits is ``|v| < 2D``, so the inner points carry
bit 1 (Gray levels +3, +1, -1, -3 for the bit pairs 00, 01, 11, 10). The sign
of every LLR equals this hard decision, and the RTL asserts it. The range is
symmetric, so -32 never appears.

Beat layout
-----------

The LLR of slot s of polarization p (0 = X, 1 = Y) of symbol k is at
``tdata[((2k + p) * 4 + s) * 6 +: 6]``. In QPSK slots 2 and 3 are zero.
``tuser[2k + p]`` is the pilot flag of symbol k of polarization p,
``tuser[2P +: 2]`` is the working ``mod`` of the block and
``tuser[2P + 2 + p]`` is ``lock_i[p]`` of the block.

Output FIFO
-----------

The FIFO is an 8-entry ``svl_ram_1r1w`` with a count ``cnt`` of beats written
and not yet read, followed by the output register that drives ``tdata``,
``tuser`` and ``tvalid``. In each cycle:

- A beat in R4 is written when ``cnt < 8``. When ``cnt = 8`` it is dropped,
  ``drop_o`` pulses and ``stat_o.drop_count`` increments (saturating). A read
  in the same cycle does not make room for it.
- When ``cnt > 0`` and the output register is empty or handing over
  (``tvalid`` and ``tready``), the oldest beat is read into the output
  register.
- The output register empties when it hands over and nothing is read.

So at most 9 beats wait, 8 in the RAM and one on the port. Accepted beats
leave in order and are never duplicated. ``tdata`` and ``tuser`` hold while
``tvalid`` is high and ``tready`` is low. ``m_axis_tvalid_o`` is low in
reset. Restart does not flush the FIFO.

Configuration and epoch
-----------------------

.. list-table::
   :header-rows: 1

   * - field
     - use
   * - ``noise_shift``
     - leak of the noise average, 0 to 15
   * - ``mod_i``
     - format bits in ``tuser``

The working copy (``noise_shift``, ``mod``, epoch) is loaded from the ports by
the first valid block after reset and by the first valid block whose epoch
differs from the working epoch. ``out_epoch_o`` is the working epoch, so it
changes in the cycle after such a block enters. It is 0 in reset.

Restart
-------

``restart_i`` in cycle t applies to the first valid block entering in cycle t
or later. The noise estimate restarts at ``N0`` for that block, as described
above. The FIFO, the drop count and the latency are not affected.

Status
------

.. list-table::
   :header-rows: 1

   * - field
     - meaning
   * - ``drop_count``
     - dropped beats since reset, saturating at 2^32 - 1
   * - ``noise[p]``
     - ``min(N_{b-3} >> 12, 65535)``, sigma^2 / 16 of polarization p
   * - ``signal[p]``
     - ``min(G_{b-3} >> 8, 65535)``, mean ``|z|^2`` / 16 of polarization p

Here b is the newest valid block. Both figures count in units of 16 squared
codes, so their ratio is ``mean |z|^2 / sigma^2``. The nominal QPSK
amplitude gives a signal of 32768. The status changes in cycle t + 2 for a
block that entered in cycle t. It lags by three blocks because the estimate
pipeline advances only with valid blocks.

Testbenches
-----------

Besides the bit-true unit test against the transaction model, the targets
``make sim-demap_scale`` and ``make sim-demap_scale96`` compare the LLRs
with the floating-point value ``4 * 512 * v / sigma^2`` for the true noise
variance of the stimulus, at about 12.6 dB and 8.2 dB SNR with
``noise_shift`` = 5. After 200 blocks of settling every LLR must lie within
8 % plus one LSB of that value (clipped to +/-31), and ``stat_o.noise`` within
8 % of sigma^2 / 16. The tolerance covers the spread of the leaky average at
that shift and the bias of decision errors, which is under 2 % at 8.2 dB.
