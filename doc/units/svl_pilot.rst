svl_pilot
=========

The pilot unit finds the pilot grid of each polarization, fixes the absolute
quadrant of the constellation from the pilot sequence, and marks the pilot
symbols for the demapper. It also tells which PRBS tributary each output
carries and exchanges X and Y when the equalizer has converged with the two
tributaries swapped. After lock it follows quadrant slips from pilot to
pilot, realigns X and Y by up to seven symbols when their pilot grids differ, and
can undo a differential encoding. The data are delayed by a fixed
``lat_pilot(P)`` cycles whatever the pilot spacing is, and none of these
functions changes that delay.

The unit works the same way in QPSK and 16QAM. A pilot in a 16QAM payload is
its QPSK pilot placed on the outer corner (+/-3 ``SYM_QAM_D`` per component),
so it has the same quadrant and the search and lock never look at the format.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - width
     - meaning
   * - ``restart_i``
     - 1
     - restarts the search (a one-cycle pulse, or high
       throughout loss of signal)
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
   * - ``lock_o``
     - 2
     - bit o high when output o (0 = X, 1 = Y) comes from a locked input, in
       the same cycle as its block on ``x_o`` and ``y_o``
   * - ``side_o``
     - ``side_t``
     - valid and epoch of the output block
   * - ``stat_o``
     - ``stat_pilot_t``
     - lock, error count, slip count and offset per input polarization

Latency and block rule
----------------------

A block on the input ports in cycle t leaves in cycle t + ``lat_pilot(P)``
(14 cycles at P = 32, 9 at P = 96) with its valid and epoch. The
frequency-domain builds add one cycle (see X/Y realignment). The other
fields of the input sideband are not used. Idle cycles pass through the delay
line like blocks, with both flag vectors and ``lock_o`` low. The symbols on
``x_o`` and ``y_o`` in an idle cycle carry no defined value.

Every decision is made per valid block, and idle cycles never change a
result. For valid block b the unit first processes the pilots of block b
(stage one, then the lock state machine), and then outputs block b with the
flags, rotation and X/Y assignment that hold after block b. A lock obtained on
the last pilot of block b therefore already flags the earlier pilots of
block b. The one exception is slip correction, which rewrites the rotation of
up to D earlier blocks that are still in the delay line:

.. list-table::
   :header-rows: 1

   * - P
     - ``lat_pilot(P)``
     - D
   * - 32
     - 14
     - 8
   * - 96
     - 9
     - 3

In general ``D = lat_pilot(P) - 6 = ceil(256/P)``. A transaction model
can still work block by block and needs no cycle model. It holds the records
of the last D blocks, lets block b rewrite them, and releases the record of
block b - D to the output stage after block b. Records still held at the end
of a run are released in order.

Register k of the pipeline holds the block that entered in cycle t during
cycle t + k:

.. list-table::
   :header-rows: 1

   * - register
     - content
   * - R1
     - quadrants, grid position, working configuration, restart mark
   * - R2
     - pilot quadrants selected per offset and slot
   * - R3
     - stage-one state words and the first level of the longest-run tree (the
       rest of the tree runs in the following cycle, for the next block), and
       the selected pilots again for the lock state machines
   * - R4
     - lock state machines, slip of the block
   * - R5
     - block record: flags, lock, rotation per lane, swap bit, shifts
   * - R6 .. R(L-1)
     - record delay, rewritten by slips
   * - R(L)
     - output register: realignment, swap, rotation, differential decoding

Here L is ``lat_pilot(P)``. The data themselves wait in a plain delay line of
L - 1 registers in front of the output register. A slip of block b is taken
from R4 in the cycle after the lock state machines and rewrites the records
in R5 to R(L-1) and the record that is loaded into R(L) in that cycle. The EB
never sends two idle cycles within L cycles, so block b - D is always among
them.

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

The check does not depend on the rotation. Offset o is a candidate after block b when
``run >= 10 + L``. ``C_b`` is the candidate with the longest ``run`` after
block b, the lowest offset among equal runs, or none if no offset is a
candidate. The block on which a restart takes effect sees no candidate.

Stage one runs in every state of the lock state machine and is cleared
(every ``run`` to 0) only by a restart. ``h`` is not cleared.

Stage two and lock
------------------

Each polarization has a state machine with the states SEARCH, VERIFY and
LOCK, and these variables: offset ``off``, quadrant history ``qh[0..4]``
(``qh[0]`` newest), fill count ``fill`` (0 to 5), alive mask ``alive`` (4
bits), check count ``checks`` (0 to 15), rotation ``rot``, PRBS window ``w``
(9 bits), window counters ``win_cnt`` (0 to 63) and ``win_err``, a pending
slip ``pend`` (none, or a rotation with the position of the pilot that gave
it), and the error and slip counts.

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
interleaved bit stream ``b0(m), b1(m)``. A wrong rotation can pass at most 5
pilots in a row.

On entering LOCK, ``w`` is loaded with the last 9 derotated bits of the
stream, bit 0 oldest, taken with the new ``rot`` from the pilot 4 places back
up to the current pilot: ``w = {b1(u_0), b0(u_0), b1(u_1), b0(u_1), ...,
b1(u_4)}``, so ``w[0] = b1(u_4)`` and ``w[8] = b1(u_0)``. ``win_cnt`` and
``win_err`` are cleared and ``pend`` is none. Later pilots of the same block
are processed in LOCK. When ``w`` is all zero, the state becomes SEARCH
instead of LOCK, because a constant input produces that fixed point of the
PRBS.

LOCK, for a pilot with quadrant q:

- The expected bits are ``e0 = w[5] ^ w[0]`` and ``e1 = w[6] ^ w[1]``, and
  then ``w = {e1, e0, w[8:2]}``. The window runs on its own and never takes
  received bits.
- The pilot's own rotation is ``rho = (q - ue) mod 4``, where
  ``ue = 2*e1 + (e0 xor e1)`` is the quadrant of ``(e0, e1)``.
- If ``rho = rot`` the pilot agrees and ``pend`` becomes none.
- Else, if ``pend`` holds the rotation ``rho``, a slip is confirmed:
  ``rot = rho``, ``stat_o.slip_count`` increments (saturating at 65535) and
  ``pend`` becomes none. The pilot kept in ``pend`` is the change point of the
  slip (see below).
- Otherwise the pilot is in error. ``win_err`` and ``stat_o.err_count``
  (saturating at 65535) increment, and ``pend`` takes ``rho`` with the
  position of this pilot.
- If ``win_err > cfg.err_limit`` the state becomes SEARCH at once and the
  rest of the block's pilots are ignored.
- Otherwise ``win_cnt`` counts up, and at the 64th pilot of the window both
  ``win_cnt`` and ``win_err`` return to 0.

A slip costs one pilot error, and at ``err_limit = 0`` it drops lock instead.
A lone wrong pilot is counted as an error and changes nothing else. The change
point is always the previous pilot at ``off``, S symbols before the confirming
pilot.

After a loss of lock the true offset is a candidate again after at most L
more pilots, because stage one keeps running, and stage two then takes
``5 + max(L, 6)`` pilots to fix the rotation.

Slip correction
---------------

Each valid block leaves the state machines with a record per input
polarization:

- ``lock``, the state machine in LOCK after the block,
- the flags of the block (see Output),
- a rotation per lane. Every lane gets ``rot`` after the block, except when a
  slip of this block has its change point in this block at lane l. Lanes
  below l then keep the rotation that held before that slip. A block holds at
  most one such change point per polarization. When ``lock`` is 0 every lane
  has rotation 0.

A slip confirmed in block b whose change point lies in an earlier block
b - j, at lane l, rewrites the records of the same input polarization that
are still held. Every lane from l on of block b - j and every lane of blocks
b - j + 1 to b - 1 get the new rotation, in the records whose ``lock`` is set.
Only the first confirmed slip of a block can reach back into earlier blocks,
so a block rewrites earlier records at most once per polarization.

For a confirming pilot at lane k, ``j = ceil((S - k)/P)``, which never
exceeds D. The FEC decoder therefore sees in the wrong quadrant only the
symbols between the slip itself and the first disagreeing pilot, fewer than
S.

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

``N(w) = {w[6] ^ w[1], w[5] ^ w[0], w[8:2]}`` advances a window by one
pilot. After the state machines of block b, when both polarizations are in
LOCK, let ``d = (off_Y - off_X) mod S``.

- With ``d = 0`` the swap bit is set to 0 if ``w_Y = A(w_X)`` and to 1 if
  ``w_X = A(w_Y)``.
- With d in 1 to R or S - R to S - 1 (R is the reach of the X/Y
  realignment) the last pilots processed in the two polarizations can be one
  pilot apart, because a block boundary may fall between them. The swap bit is set to 0 if ``w_Y`` equals ``A(w_X)`` or
  ``N(A(w_X))`` or if ``N(w_Y) = A(w_X)``, and to 1 if ``w_X`` equals
  ``A(w_Y)`` or ``N(A(w_Y))`` or if ``N(w_X) = A(w_Y)``.

The tests for 0 and for 1 never hold together. In every other case the swap
bit keeps its value. It is 0 after reset and restart. The swap bit after
block b applies to the output of block b.

X/Y realignment
---------------

The Y filters of the equalizer start as the conjugate-reversed X filters,
which mirrors them about the centre tap. An X filter whose energy sits c taps
away from the centre tap therefore gives a Y filter c taps away on the other
side, and the two outputs leave c symbols apart. The centroid feedback of
the timing loop moves the sampling phase by at most half a symbol, so
nothing holds c near zero. A 15-tap filter can settle with c anywhere from -7
to 7, and the reach of the realignment is R = 7 symbols.

The two pilot grids then differ by d. The unit delays the earlier input by d
symbols so that pilots of the same time leave on the same lane. There is a
shift per input polarization, ``sh_X`` and ``sh_Y`` (0 to R). After the state
machines of block b, when both polarizations are in LOCK:

- with d in 1 to R: ``sh_X = d`` and ``sh_Y = 0``,
- with d in S - R to S - 1: ``sh_Y = S - d`` and ``sh_X = 0``,
- otherwise both are 0.

The two ranges never meet, because 2R < 32 and S is at least 32. R symbols
hold at most one block boundary, which the swap test allows for. When not
both are in LOCK the shifts keep their values. They are 0 after reset and
restart. The shifts after block b apply to the output of block b. When a
shift changes, that input repeats or drops as many symbols once.

Realignment in the frequency-domain builds
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With the parameter ``EQ_FD`` set, the 65-tap filters can leave X and Y up to
32 symbols apart. The pilot grids tell a distance only below S/2, so the
reach is R = 15, the largest with 2R < 32. The rules above hold with this R.
Outputs more than 15 symbols apart are not realigned.

The wider shift takes one more register. The shifted lanes ``A_p`` and the
record of the block are registered once more before the output register,
which then applies the swap, the rotation and the differential decoding as
above. The latency is ``lat_pilot(P, 1) = lat_pilot(P) + 1`` (15 cycles at
P = 32, 10 at P = 96). The records, the slip reach D and every decision are
those of the 15-tap builds, so a model needs only the wider shift and the
longer delay.

Output
------

Block b is output with its record as finally rewritten. For input p let
``V_p[k]`` be lane k of the block, that is the received symbol, its rotation
from the record and its flag. Flag bit k is set when ``lock`` is set and k is
one of ``d``, ``d + S`` or ``d + 2S``, with ``d = (off - pos0_b) mod S`` and
``off`` after block b.

The shifted lanes are ``A_p[k] = V_p[k - sh_p]`` for ``k >= sh_p`` and
``A_p[k] = T_p[P - sh_p + k]`` otherwise, where ``T_p`` is ``V_p`` of the
previous valid block of input p (all zero after reset). Output o
(0 = X, 1 = Y) takes input ``src = swap ? 1 - o : o``:

- flag bit k of output o is the flag of ``A_src[k]``,
- ``lock_o[o]`` is ``lock`` of input ``src`` after block b,
- symbol k is ``A_src[k]`` multiplied by ``(-j)^r``, where r is its rotation,
  or ``(-j)^qref`` for a data symbol when differential decoding is enabled.

Differential decoding
---------------------

The transmitter takes the data symbols of each polarization in
order, skipping pilots. With ``a_n`` the symbol mapped from the bits of data
symbol n (QPSK or 16QAM as in the Interface specification) it sends
``x_n = a_n * j^v``, where v is the quadrant of the previous sent data symbol
of that polarization, 0 for the first data symbol of the stream. Pilots are
sent unchanged and never enter the chain.

With ``cfg.diff_en`` set, data symbol k of output o is multiplied by
``(-j)^qref`` instead of its rotation. ``qref`` is the quadrant of the
received symbol (before any rotation) of the nearest lower lane of
``A_src`` that is not flagged. When no such lane exists in the block,
``qref`` is the register ``Q_o``. ``Q_o`` is loaded after every valid block
with the quadrant of the received symbol of the last unflagged lane of
output o, whatever ``diff_en`` is, and it is 0 after reset. A flagged symbol
is a pilot and is output with its rotation as usual. Without lock there are
no flags and every symbol is data.

A decision error in a reference symbol corrupts the symbol that
follows it as well. A slip between two data symbols corrupts one symbol.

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
     - differential decoding of the data symbols of both outputs

The working copy is loaded from ``cfg_i`` by the first valid block after
reset and by the first valid block whose epoch differs from the working
epoch. That block and later ones use the new values. When a load changes S,
the block is processed as after a restart.

Restart
-------

``restart_i`` in cycle t applies to the first valid block entering in cycle t
or later. That block is processed from the reset state: ``pos0 = 0``, every
``run`` at 0, both state machines in SEARCH with no candidate and ``pend``
none, ``swap = 0``, both shifts 0, ``off = 0``, error and slip counts 0.
Blocks entered before cycle t are finished with the old state, and no slip
after the restart rewrites them. ``T_p``, ``Q_o``, the delay line and the
latency are not affected.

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
     - state machine in LOCK. A falling edge is a loss of pilot lock.
   * - ``err_count``
     - pilot errors in LOCK since restart, saturating
   * - ``slip_count``
     - confirmed slips since restart, saturating
   * - ``offset``
     - ``off``, the last offset taken from stage one, 0 after restart

Loss of lock seen by software
-----------------------------

During start-up the search can lock while the equalizer is still blind and
lose that lock again when the equalizer changes phase or re-seeds Y. Such a
loss is not a link event, so the pilot-loss interrupt (``IRQ_STATUS.PILOT_LOSS``)
and the pilot-lock loss count of ``SNAP_EVENTS`` take only losses after the
link has come up. The search itself is not held back and ``lock`` keeps its
meaning, so the lock bits in ``tuser`` still show every lock.

The monitor keeps one armed flag per polarization:

- A start clears both flags. A start is reset, a relock, any cycle with
  ``STATUS.LOS`` set, and a timing acquisition time-out restart
  (``stat_tl_t.acq_restart``).
- A cleared flag is set in a cycle where ``lock`` of its polarization is high
  and the equalizer status has shown the last phase of its sequence for the
  previous 255 cycles or more. The last phase follows the active
  configuration: DD-LMS when ``EQ_CTRL.DD_EN`` is set, otherwise RDE for
  16QAM and joint CMA for QPSK. The 255 cycles exceed the latency from the
  equalizer to the pilot unit in both builds.
- A falling edge of ``lock`` counts as a loss only while the flag of its
  polarization is set.

A start therefore never raises PILOT_LOSS, including the lock drop that the
restart itself causes about four cycles later.

Testbenches
-----------

``make sim-pilot`` and ``make sim-pilot96`` compare every output with the
transaction model. One case slips the quadrant by +1 and -1 at S = 256 and at
S = 200, which is not a multiple of P in either build, with an idle cycle
between the two pilots that confirm the first slip. At S = 256 and P = 32 the
change point lies exactly D blocks back.

``make sim-pilot_sync`` and ``make sim-pilot_sync96`` check the unit against
the transmitted stream itself, through a quadrant rotation, an optional
tributary swap, noise and idle cycles. Once both outputs are locked, every
flag must sit on a transmitted pilot, every pilot must be flagged and every
hard decision must equal the bit sent on that output's own tributary. Lock
must come within ``2 * ((10 + L) + (5 + max(L, 6)))`` pilots. Wrong symbols
are allowed only from a slip up to its first pilot, or one per slip with
differential encoding. Random data without pilots and a single repeated
symbol must give no flag and no lock, and a restart on an idle cycle with the
spacing below its minimum must give no flag in the next block. With Y delayed
by one to seven symbols either way, the pilots of both outputs must leave
on the same lanes.
