svl_pilot
=========

The pilot unit finds the pilot grid of each polarization, fixes the absolute
quadrant of the constellation from the pilot sequence, and marks the pilot
symbols for the demapper. It also tells which PRBS tributary each output
carries and exchanges X and Y when the equalizer has converged with the two
tributaries swapped. The data are delayed by a fixed ``lat_pilot(P)`` cycles
whatever the pilot spacing is.

Slip correction through the delay line, X/Y realignment of up to +/-2 symbols
and differential decoding are later work. The delay line already has its
final length. ``cfg_i.diff_en`` is ignored and ``stat_o.slip_count`` is zero.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - width
     - meaning
   * - ``restart_i``
     - 1
     - one-cycle pulse, restarts the search
   * - ``cfg_i``
     - ``cfg_pilot_t``
     - active configuration
   * - ``x_i``, ``y_i``
     - ``sym_t [P]``
     - CPR output blocks, symbol 0 oldest
   * - ``side_i``
     - ``sym_side_t``
     - valid and epoch of the input block
   * - ``x_o``, ``y_o``
     - ``sym_t [P]``
     - corrected output blocks
   * - ``flag_x_o``, ``flag_y_o``
     - P
     - bit k high when output symbol k is a pilot
   * - ``side_o``
     - ``side_t``
     - valid and epoch of the output block
   * - ``stat_o``
     - ``stat_pilot_t``
     - lock, error count, slip count and offset per input polarization

Latency and block rule
----------------------

A block on the input ports in cycle t leaves in cycle t + ``lat_pilot(P)``
(12 cycles at P = 32, 7 at P = 96) with its valid and epoch. The other
fields of the input sideband are not used. Idle cycles pass through the delay
line like blocks, with both flag vectors low.

Every decision is made per valid block, and idle cycles never change a
result. For valid block b the unit first processes the pilots of block b
(stage one, then the lock state machine), and then outputs block b with the
flags, rotation and X/Y assignment that hold after block b. A lock obtained on
the last pilot of block b therefore already flags the earlier pilots of
block b. A transaction model can work block by block and needs no cycle
model.

Register k of the pipeline holds the block that entered in cycle t during
cycle t + k:

.. list-table::
   :header-rows: 1

   * - register
     - content
   * - R1
     - quadrants, grid position, working configuration, restart mark
   * - R2
     - pilot parities selected per offset and slot
   * - R3
     - stage-one state words (the longest run is taken from them in the
       following cycle, for the next block)
   * - R4
     - lock state machines
   * - R5
     - X/Y swap bit and the block record
   * - R6
     - decoded flags
   * - R7 .. R(L-1)
     - record delay, none at P = 96
   * - R(L)
     - output register: swap, rotation and flags applied

Here L is ``lat_pilot(P)``. The data themselves wait in a plain delay line of
L - 1 registers in front of the output register.

Symbols, quadrants and bits
---------------------------

For a symbol ``z = (re, im)`` let ``sr = (re < 0)`` and ``si = (im < 0)``.
The hard decision bits are ``b0 = sr`` and ``b1 = si``, the quadrant is
``q = 2*si + (sr xor si)`` (0 to 3 counter-clockwise from the first quadrant)
and its parity is ``c = sr xor si``. A quadrant u maps back to bits as
``b0 = u[1] xor u[0]`` and ``b1 = u[1]``.

A rotation r (0 to 3) means the received constellation is turned by r*90
degrees against the transmitted one, so ``u = (q - r) mod 4`` is the
transmitted quadrant. The output correction multiplies the symbol by
``(-j)^r``:

.. list-table::
   :header-rows: 1

   * - r
     - output re
     - output im
   * - 0
     - re
     - im
   * - 1
     - im
     - -re
   * - 2
     - -re
     - -im
   * - 3
     - -im
     - re

Negation saturates, so -(-2048) gives 2047.

Pilot positions
---------------

We keep a position counter ``pos0``, the grid position of symbol 0 of the
current block. Symbol k of valid block b sits at position
``(pos0_b + k) mod S``. After each valid block
``pos0_{b+1} = (pos0_b + P) mod S``. The counter starts at 0 after reset and
restart and for the first block of a new spacing. The counter origin is
arbitrary, so a found offset is a position on this grid, not a symbol index.

An offset o (0 <= o < S) names the symbols whose position equals o. In a block
they are the lanes ``d + j*S`` below P, with ``d = (o - pos0_b) mod S`` and
j = 0, 1, 2. At P = 32 a block holds at most one pilot per offset, at P = 96
up to three. Pilots of one offset are always processed in lane order.

The spacing used is ``S = min(max(cfg.spacing, 32), 256)``. The lock count is
``L = max(cfg.lock_count, 1)``.

Stage one
---------

Stage one watches all S offsets of a polarization at once. Each offset has a
state word of a 10-bit history ``h`` and a 5-bit counter ``run``. ``h[i]``
holds the parity c of the pilot i+1 places back at that offset. For each
pilot at offset o, in order:

.. code-block:: text

   chk = c ^ h[0] ^ h[3] ^ h[4] ^ h[8] ^ h[9]
   if run < 10:      run = run + 1              # history still filling
   elif chk == 0:    run = min(run + 1, 31)
   else:             run = 10
   h = (h << 1 | c) & 0x3FF

The check is the PRBS recurrence on the parity of quadrant differences,
``e[m] = e[m-4] xor e[m-9]`` with ``e[m] = c[m] xor c[m-1]``, and it does not
depend on the rotation. Offset o is a candidate after block b when
``run >= 10 + L``. ``C_b`` is the candidate with the longest ``run`` after
block b, the lowest offset among equal runs, or none if no offset is a
candidate. The block on which a restart takes effect sees no candidate.

A wrong offset passes each check with probability one half, so at a small L
the lowest candidate would usually be a wrong one, while the true offset soon
reaches the saturated run of 31. Stage one runs in every state of the lock
state machine and is cleared (every ``run`` to 0) only by a restart. ``h``
needs no clearing, because ``run`` below 10 hides it.

Stage two and lock
------------------

Each polarization has a state machine with the states SEARCH, VERIFY and
LOCK, and these variables: offset ``off``, quadrant history ``qh[0..4]``
(``qh[0]`` newest), fill count ``fill`` (0 to 5), alive mask ``alive`` (4
bits), check count ``checks`` (0 to 15), rotation ``rot``, PRBS window ``w``
(9 bits), window counters ``win_cnt`` (0 to 63) and ``win_err``, and the
error count.

At the start of valid block b, if the state is SEARCH and ``C_{b-1}`` is not
none, the state becomes VERIFY with ``off = C_{b-1}``, ``fill = 0``,
``alive = 4'b1111`` and ``checks = 0``. Then every pilot of block b at
``off`` is processed in lane order, in the state current at that pilot. A
pilot that arrives in SEARCH is ignored.

VERIFY, for a pilot with quadrant q:

- While ``fill < 5`` the pilot only fills the history (``fill += 1``).
- Otherwise each alive rotation r is checked on the derotated bits. With
  ``u_i = (qh[i-1] - r) mod 4`` for the pilot i places back and
  ``u_0 = (q - r) mod 4``, rotation r passes when
  ``b0(u_0) = b0(u_2) xor b1(u_5)`` and ``b1(u_0) = b1(u_2) xor b0(u_4)``.
  A failing rotation leaves ``alive``, and ``checks`` counts up, saturating
  at 15.
- The pilot is then shifted into ``qh``.
- After a check: if ``alive`` is empty the state becomes SEARCH. Else, if
  ``checks >= max(L, 6)`` and exactly one rotation is alive, the state
  becomes LOCK with that ``rot``. Else, if ``checks`` is 15, the state becomes
  SEARCH.

The two equations are the recurrence ``b[k] = b[k-4] xor b[k-9]`` on the
interleaved bit stream ``b0(m), b1(m)``. The correct rotation never fails in
the absence of errors. A wrong rotation can pass at most 5 pilots in a row,
which is why at least 6 checks are needed.

On entering LOCK, ``w`` is loaded with the last 9 derotated bits of the
stream, bit 0 oldest, taken with the new ``rot`` from the pilot 4 places back
up to the current pilot: ``w = {b1(u_0), b0(u_0), b1(u_1), b0(u_1), ...,
b1(u_4)}``, so ``w[0] = b1(u_4)`` and ``w[8] = b1(u_0)``. ``win_cnt`` and
``win_err`` are cleared. Later pilots of the same block are processed in LOCK.
An all-zero ``w`` is a fixed point of the PRBS that a constant input would
produce, so in that case the state becomes SEARCH instead of LOCK.

LOCK, for a pilot with quadrant q:

- The expected bits are ``e0 = w[5] ^ w[0]`` and ``e1 = w[6] ^ w[1]``, and
  then ``w = {e1, e0, w[8:2]}``. The window runs on its own and never takes
  received bits.
- The pilot is in error when ``(b0, b1)`` of ``(q - rot) mod 4`` differs from
  ``(e0, e1)``. An error increments ``win_err`` and ``stat_o.err_count``
  (saturating at 65535).
- If ``win_err > cfg.err_limit`` the state becomes SEARCH at once and the
  rest of the block's pilots are ignored.
- Otherwise ``win_cnt`` counts up, and at the 64th pilot of the window both
  ``win_cnt`` and ``win_err`` return to 0.

Because stage one keeps running, a lock lost through a quadrant slip does not
start the grid search from scratch. The slip costs the true offset one
stage-one mismatch, so it is a candidate again after L more pilots, and stage
two then takes ``5 + max(L, 6)`` pilots to find the new rotation.

X/Y assignment
--------------

The Y sequence is the X sequence advanced by 256 bits, so the windows of the
two tributaries at the same pilot time satisfy ``w_Y = A(w_X)``, where A
advances the PRBS window by 256 bits. Bit i of ``A(w)`` is the parity of
``w`` masked by:

.. list-table::
   :header-rows: 1

   * - bit
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
   * - mask
     - 0x028
     - 0x050
     - 0x0A0
     - 0x140
     - 0x0A1
     - 0x142
     - 0x0A5
     - 0x14A
     - 0x0B5

After the state machines of block b, when both polarizations are in LOCK with
the same ``off``, the swap bit is set to 0 if ``w`` of Y equals ``A(w)`` of X
and to 1 if ``w`` of X equals ``A(w)`` of Y. In every other case it keeps its
value. It is 0 after reset and restart. The swap bit after block b applies to
the output of block b.

Output
------

Input polarization ``src`` feeds output X and the other feeds output Y, with
``src = swap ? Y : X``. For each output polarization, with ``lk``, ``rot``
and ``d`` taken from its source after block b (``d = (off - pos0_b) mod S``):

- every symbol is multiplied by ``(-j)^rot`` when ``lk`` is set and passes
  unchanged otherwise,
- flag bit k is high when ``lk`` is set and k is one of ``d``, ``d + S`` or
  ``d + 2S``.

Configuration and epoch
-----------------------

.. list-table::
   :header-rows: 1

   * - field
     - use
   * - ``spacing``
     - S, clamped to 32 .. 256
   * - ``lock_count``
     - L, 0 acts as 1
   * - ``err_limit``
     - pilot errors allowed in a 64-pilot window
   * - ``diff_en``
     - not used yet

The working copy is loaded from ``cfg_i`` by the first valid block after
reset and by the first valid block whose epoch differs from the working
epoch. That block and later ones use the new values. When a load changes S,
the block is processed as after a restart.

Restart
-------

``restart_i`` in cycle t applies to the first valid block entering in cycle t
or later. That block is processed from the reset state: ``pos0 = 0``, every
``run`` at 0, both state machines in SEARCH with no candidate,
``swap = 0``, ``off = 0``, error counts 0. Blocks entered before cycle t are finished with
the old state. The delay line and the latency are not affected.

Status
------

``stat_o`` is indexed by input polarization (0 = X input, 1 = Y input). It
shows the state after a valid block from cycle t + 4 on, for a block that
entered in cycle t.

.. list-table::
   :header-rows: 1

   * - field
     - meaning
   * - ``lock``
     - state machine in LOCK
   * - ``err_count``
     - pilot errors in LOCK since restart, saturating
   * - ``slip_count``
     - 0, slip correction not built
   * - ``offset``
     - ``off``, the last offset taken from stage one, 0 after restart

Testbenches
-----------

Besides the bit-true unit test against the transaction model, the targets
``sim-pilot_sync`` and ``sim-pilot_sync96`` check the unit
against the transmitted stream itself. A transmitter built from the pilot
scheme of ``doc/interface.rst`` feeds both inputs through a quadrant rotation,
an optional tributary swap, noise and idle cycles. Once both outputs are
locked, every flag must sit on a transmitted pilot, every pilot must be
flagged and every hard decision must equal the bit sent on that output's own
tributary. Lock must come within ``2 * ((10 + L) + (5 + max(L, 6)))`` pilots,
twice the undisturbed search time. One case slips the quadrant in mid-stream
and requires the same checks again after a second such interval. Two more
cases feed random data without pilots and a single repeated symbol, and no
flag and no lock may appear. The last case restarts the unit on an idle cycle
with the spacing register below its minimum. No flag may follow in the next
block, and the grid must be found again from the new origin.
