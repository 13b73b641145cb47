Microarchitecture
=================

Serval-DSP is one synchronous pipeline on ``clk_i``. Four ADC lanes enter at
2P samples per lane per clock and soft bits leave at P symbols per beat. The
front half (front end, CD compensation, interpolator) carries a full block on
every cycle. The interpolator produces slightly fewer samples than arrive, so
the elastic buffer (EB) regroups them into 2P-sample blocks and emits an idle
cycle when it holds fewer than 2P. Every unit after the EB honours a valid bit.

.. code-block:: text

   adc -> svl_fe -> svl_cd -> svl_interp -> svl_ebuf -> svl_eq -> svl_foe -> svl_cpr -> svl_pilot -> svl_demap -> axis
                       |          ^             |          ^                    |
                       |          +- svl_tloop <+          +---- error return --+
                       +-------------^ (spectral line)
   svl_regs (APB4, shadow and commit, CD bank control, irq)    svl_mon (statistics, interrupt sources)

.. list-table:: Builds
   :header-rows: 1

   * - build
     - P
     - samples per lane per clock
     - FFT size N
     - kept / overlap
     - symbol rate
   * - small
     - 32
     - 64
     - 128
     - 64 / 64
     - 10.24 GBd
   * - large
     - 96
     - 192
     - 256
     - 192 / 64
     - 30.72 GBd

One source serves both builds. ``svl_top`` takes the parameter ``P`` and every
size is derived from it in ``svl_pkg``.

Conventions
-----------

- Sample 0 of a bus is the oldest. Element ``i`` of a packed array occupies
  bits ``[i*W +: W]``. In a complex struct the real part is the upper half.
- Samples are signed two's complement. Phases are unsigned binary angles of
  ``PHASE_W = 16`` bits, so 2*pi is 2^16 and wrap-around is free.
- Rounding is round half up followed by saturation, unless a unit
  specification states otherwise. Round half up of ``v`` by ``s`` bits is
  ``(v + 2^(s-1)) >>> s`` with an arithmetic shift. Saturation clamps to the
  destination range ``[-2^(W-1), 2^(W-1) - 1]``.
- The nominal QPSK symbol at the equalizer output has components of
  +/-``SYM_ONE`` = 512. 16QAM levels are +/-``SYM_QAM_D`` and
  +/-3 ``SYM_QAM_D`` (229 and 687), which keeps the QPSK mean power.

Block sideband
--------------

Every data bus travels with a sideband struct. ``side_t`` carries ``valid`` and
``epoch``. After the equalizer ``sym_side_t`` adds ``mode``, the equalizer error
wanted for that block (``ERR_NONE``, ``ERR_CMA``, ``ERR_RDE`` or ``ERR_DD``), and
``usable``, set once the equalizer has left its X-only phase. The frequency
offset estimator waits for ``usable`` before it acquires.

- Before the EB ``valid`` is high on every cycle once the front end has filled
  after reset. After the EB it drops for single idle cycles. The EB never emits
  two idles in a row, and idles are at least 2P cycles apart.
- On an idle cycle ``epoch`` repeats the previous block's value and the data
  are don't-care.
- Loop state (accumulators, NCOs, loop filters, block-start phases, counters,
  gradient sums) and history registers change only on valid blocks. A stage
  that needs the next block waits one fixed extra cycle and takes the next
  valid block from whichever of the following two cycles is valid.
- Each unit delays a block by exactly its budget ``LAT_<unit>`` in
  ``svl_pkg``: a block on the input port in cycle t is on the output port in
  cycle t + ``LAT_<unit>``, with its sideband. Every mode and bypass keeps this
  delay. The EB adds ``LAT_EB`` plus its residency.

Configuration epochs
--------------------

``svl_regs`` holds the active configuration ``cfg_t`` and toggles ``epoch`` on
each commit. The front end samples ``epoch`` with the ADC block of that cycle,
and it travels with the data. Every unit keeps a working copy of the fields it
uses and reloads it from ``cfg_i`` on the first block whose ``epoch`` differs
from the working copy's epoch, so that block and every later one use the new
values. Because a new commit is held off until the previous epoch has reached
the demapper, ``cfg_i`` is stable while a unit switches. An EB output block
takes the epoch of its oldest sample.

Restart
-------

``restart_i`` is a one-cycle pulse from the relock command. It returns every
adaptive loop (AGC, DC removal, timing loop, equalizer, estimator, DPLL, pilot
search, noise estimate) to its reset state and leaves configuration, pipelines
and latency untouched. Units after the EB apply it at a block boundary, from the
next valid block on, so a block is never processed with half its loop state
restarted. Each unit specification states the exact block. Feedforward pipelines keep
running, so the latency is the same before and after.

Two other events restart part of the chain in the same way:

- While loss of signal lasts, the timing loop and every unit behind it are
  held in restart, and they acquire again when it clears. The front end
  keeps running so that it sees the signal return, and it takes only the
  relock pulse.
- A timing acquisition time-out (``TL_ACQ``) restarts the equalizer, the
  estimator, the carrier recovery, the pilot search and the demapper as a
  relock does, while the timing loop starts its own acquisition again (svl_tloop
  specification, Acquisition time-out).

Unit boundaries
---------------

.. list-table::
   :header-rows: 1

   * - unit
     - input
     - output
     - budget (cycles)
   * - ``svl_fe``
     - four ADC lanes, 2P x 8 bits, ``epoch_i``
     - ``smp_t x_o[2P], y_o[2P]``, ``side_t``
     - 10
   * - ``svl_cd``
     - FE output; coefficient write port
     - ``smp_t[2P]`` per polarization, ``side_t``; ``bank_use_o``
     - 40
   * - ``svl_interp``
     - CD output; ``nco_delta_i``, ``nco_load_i``, ``nco_phase_i``
     - ``smp_t[2P]`` per polarization, ``skip_o``, ``side_t``
     - 10
   * - ``svl_ebuf``
     - interpolator output
     - ``smp_t[2P]`` per polarization, ``side_t``, ``parity_o``
     - 2 plus residency
   * - ``svl_tloop``
     - CD output, EB output, ``eb_parity_i``
     - NCO step and preload
     - loop
   * - ``svl_eq``
     - EB output; error return
     - ``sym_t[P]`` per polarization, ``sym_side_t``
     - 10
   * - ``svl_foe``
     - EQ output
     - ``sym_t[P]`` per polarization, ``sym_side_t``, ``ph0_o``, ``dw_o``
     - 8
   * - ``svl_cpr``
     - FOE output, ``foe_ph0_i``, ``foe_dw_i``
     - ``sym_t[P]`` per polarization, ``sym_side_t``; error return
     - 37 (error 38)
   * - ``svl_pilot``
     - CPR output
     - ``sym_t[P]`` per polarization, pilot flags, ``side_t``
     - ceil(256/P) + 6
   * - ``svl_demap``
     - pilot output
     - AXI4-Stream master, ``out_epoch_o``, ``drop_o``
     - 6 plus the FIFO

Interpolator and NCO
--------------------

The NCO position ``tau0`` is the position of output 0 of the next block,
counted in input samples from sample 0 of the interpolator's current input
block, with ``NCO_FRAC_W`` = 24 fraction bits. Output k sits at
``tau0 + k*Delta``, ``Delta = 1 + nco_delta_i * 2^-24``, and the interpolator
clamps ``nco_delta_i`` to at most 2^16 (``Delta`` <= 1 + 2^-8). A block
that would place output 2P-1 beyond the block produces 2P-1 outputs and raises
``skip_o``. Output sample 2P-1 of a skip block is then don't-care.
``nco_load_i`` replaces ``tau0`` with ``nco_phase_i`` (one integer bit, 24
fraction bits) for the next block. The unit specification gives the exact
recursion and the Farrow arithmetic.

``parity_o`` of the EB is bit 0 of its write counter: the position parity,
within an output block, at which the next interpolator output will land. The
timing loop uses it to place symbol centres on even positions.

Equalizer error return
----------------------

Output symbol j of the equalizer is ``y_j = sum_t h_t * x[2j+1-t]`` over the
taps t = 0..14, where ``x`` is the EB stream of the block with ``x[0]`` its
sample 0 and negative indices reach into earlier valid blocks. Odd taps multiply
even samples (symbol centres) and even taps multiply midpoints, and the centre
tap 7 multiplies ``x[2j-6]``.
``svl_cpr`` returns, for every valid block, errors for the P/4 symbols at
positions ``k = 4i + c`` (``err_x_o[i]``), with ``c`` on ``err_phase_o``. The
error belongs to the equalizer output block emitted exactly ``D_RET`` cycles
earlier (``D_RET = LAT_FOE + LAT_CPR_ERR``), and ``err_side_o`` carries that
block's valid and epoch. The error is expressed in the equalizer output frame
(rotated back by the CPR and FOE phases), and the equalizer update is
``h += mu * sum(e * conj(x))``, so ``e`` has the sign of "wanted minus actual".
A tap update formed from errors that pair with input block k takes effect at
input block k + 64 counted in valid blocks, so idles never change which blocks
see the new taps.

Frequency offset estimator output
---------------------------------

``svl_foe`` multiplies lane k of a block by ``exp(-j*2*pi*(ph0 + k*dw)/2^16)``,
and ``ph0_o``/``dw_o`` carry exactly those two values with the output block, so
``svl_cpr`` can rebuild each lane's FOE phase as ``ph0 + k*dw`` modulo 2^16.

Latency
-------

The ADC-to-LLR latency, EB residency excluded, is ``lat_total(P)`` in
``svl_pkg``: 137 cycles in the small build and 132 in the large build.
