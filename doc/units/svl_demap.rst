svl_demap
=========

The demapper turns each valid block of P symbols per polarization into one
AXI4-Stream beat of max-log LLRs. The LLRs are scaled by 1/sigma^2, where
sigma^2 is a leaky average of the decision error power of each polarization.
The reciprocal comes from a normalize step and a 64-entry table. Beats pass
through an 8-beat FIFO, so the chain never waits for ``m_axis_tready_i``. A
beat that finds the FIFO full is dropped and counted.

16QAM LLRs are later work. In 16QAM mode the unit computes the QPSK LLRs in
slots 0 and 1, sets slots 2 and 3 to zero and marks the beat as 16QAM in
``tuser``. The noise estimate uses QPSK decisions in both modes.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - width
     - meaning
   * - ``restart_i``
     - 1
     - one-cycle pulse, restarts the noise estimate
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
   * - ``side_i``
     - ``side_t``
     - valid and epoch of the input block
   * - ``m_axis_*``
     - see ``doc/interface.rst``
     - AXI4-Stream master
   * - ``out_epoch_o``
     - 1
     - epoch of the newest valid block that has entered
   * - ``drop_o``
     - 1
     - one-cycle pulse per dropped beat
   * - ``stat_o``
     - ``stat_demap_t``
     - drop count and noise estimate

Pipeline and latency
--------------------

The block on the input ports in cycle t is called block t. Register k holds
block t in cycle t + k:

.. list-table::
   :header-rows: 1

   * - register
     - content
   * - R1
     - symbols, flags, valid, epoch, working configuration
   * - R2
     - products ``v * R``
   * - R3
     - rounded and shifted LLRs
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

For each symbol of lanes 0 to 31 of a polarization (also at P = 96), the
decision is ``d = (sgn(re), sgn(im)) * 512`` with ``sgn(0) = +1``, and the
error power is ``|z - d|^2``, an integer below 2^23. Per valid block b:

.. code-block:: text

   mean_b = (sum of the 32 error powers) >> 5
   N_b    = N_{b-1} + (((mean_b << 8) - N_{b-1}) >>> noise_shift_b)

``N`` has 8 fraction bits (31 bits unsigned), ``>>>`` is an arithmetic shift
that rounds toward minus infinity, and ``noise_shift_b`` is the working value
of block b. The start value is ``N0 = 2^23`` (sigma^2 = 32768, an SNR of
12 dB at the nominal amplitude).

The estimate runs in a pipeline that advances only on valid blocks, so the
LLRs of block b use ``N_{b-5}``. ``N_j = N0`` for every j before the first
block after reset or restart.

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

Then ``256 / N`` is close to ``R * 2^(-2-e)``.

LLRs
----

The LLR is in nats with an LSB of 1, ``LLR = 4 * 512 * v / sigma^2`` for a
component v, with ``sigma^2 = N / 256``. For each symbol and each component
``v`` (re for slot 0, im for slot 1):

.. code-block:: text

   prod = v * R                            # signed, 22 bits
   s    = e - 9
   t    = (prod + 2^(s-1)) >>> s  if s > 0
          prod << -s              otherwise
   llr  = min(max(t, -31), 31)
   if llr == 0: llr = +1 if v >= 0 else -1

A positive LLR means bit 0 is the more likely value, so the sign of every LLR
equals the hard decision ``v < 0``. The range is symmetric, so -32 never
appears.

Beat layout
-----------

The LLR of slot s of polarization p (0 = X, 1 = Y) of symbol k is at
``tdata[((2k + p) * 4 + s) * 6 +: 6]``. Slots 2 and 3 are zero.
``tuser[2k + p]`` is the pilot flag of symbol k of polarization p, and
``tuser[2P +: 2]`` is the working ``mod`` of the block.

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

Here b is the newest valid block. The status changes in cycle t + 2 for a
block that entered in cycle t. It lags by three blocks because the estimate
pipeline advances only with valid blocks.

Testbenches
-----------

Besides the bit-true unit test against the transaction model, the targets
``sim-demap_scale`` and ``sim-demap_scale96`` compare the LLRs
with the floating-point value ``4 * 512 * v / sigma^2`` for the true noise
variance of the stimulus, at about 12.6 dB and 8.2 dB SNR with
``noise_shift`` = 5. After 200 blocks of settling every LLR must lie within
8 % plus one LSB of that value (clipped to +/-31), and ``stat_o.noise`` within
8 % of sigma^2 / 16. The tolerance covers the spread of the leaky average at
that shift and the bias of decision errors, which is under 2 % at 8.2 dB.
