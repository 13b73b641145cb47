svl_fdeq
========

The frequency-domain equalizer replaces ``svl_eq`` in the builds with
``EQ_FD = 1``. It applies four 65-tap T/2 filters (xx, xy, yx, yy) as a 2x2
butterfly by overlap-save, in the frame geometry of the CD unit. Each valid
block gives P symbols per polarization to ``svl_foe``. The taps adapt from the
errors that ``svl_cpr`` returns for one marked block in every U, and the
tap centroid goes to the timing loop, as in ``svl_eq``.

The unit holds the filter path (``svl_fdeq_filt``), the two coefficient banks
(``svl_fdeq_bank``) and the adaptation. The filter path and the engine of the
adaptation use the transform sections and the block floating point of
``svl_cd``, which sit in ``rtl/common`` as ``svl_fft``.

Ports
-----

EP is 2P and EP4 is P/4.

.. list-table::
   :header-rows: 1

   * - port
     - type
     - meaning
   * - ``clk_i``, ``rst_ni``
     - 1, 1
     - clock and asynchronous active-low reset
   * - ``restart_i``
     - 1
     - returns taps and sequence to their start values (a one-cycle pulse, or
       high throughout loss of signal)
   * - ``cfg_i``
     - ``cfg_fdeq_t``
     - active configuration
   * - ``mod_i``
     - ``mod_e``
     - modulation format
   * - ``x_i``, ``y_i``
     - ``smp_t [EP]``
     - EB output block, sample 0 oldest
   * - ``side_i``
     - ``side_t``
     - valid and epoch of the input block
   * - ``x_o``, ``y_o``
     - ``sym_t [P]``
     - equalized symbols, symbol 0 oldest
   * - ``side_o``
     - ``sym_side_t``
     - valid, epoch, error mode, ``usable`` and ``mark`` (the block whose
       errors are returned)
   * - ``err_x_i``, ``err_y_i``
     - ``sym_t [EP4]``
     - errors of the marked block, P/4 lanes per cycle
   * - ``err_side_i``
     - ``side_t``
     - valid in each of the four error cycles, epoch of the marked block
   * - ``err_phase_i``
     - 2
     - error cycle c carries lanes c*P/4 to c*P/4 + P/4 - 1
   * - ``centroid_o``, ``centroid_y_o``
     - 16 signed, 16 signed
     - tap centroids of the X output and of the Y output
   * - ``centroid_valid_o``, ``centroid_joint_o``
     - 1, 1
     - new centroid, and the sequence is past its X-only phase
   * - ``tap_snap_i``
     - 1
     - copies the 4 x 65 tap registers to the snapshot
   * - ``tap_addr_i``
     - 9
     - snapshot address, tap k of filter f at f*65 + k (f = 0 to 3 for xx, xy,
       yx, yy)
   * - ``tap_rdata_o``, ``tap_wdata_i``
     - 32, 32
     - tap, real part in bits 31:16 and imaginary part in bits 15:0
   * - ``tap_we_i``
     - 1
     - tap write
   * - ``stat_o``
     - ``stat_eq_t``
     - phase, updates, restarts, reseeds and centroid

Filter path
-----------

The filter path works on every block and is free running. Block t on
``x_i``/``y_i`` in cycle t leaves on ``x_o``/``y_o`` in cycle t + 40
(``LAT_FDEQ``), in every mode and in both builds. ``side_o.valid`` and
``side_o.epoch`` are those of block t. The output data of an invalid block
are don't-care.

Frame
^^^^^

Per polarization the frame ``f[n]``, n = 0 to N-1 with N = 2P + 64, holds
the last 64 samples of the previous valid block (n = 0 to 63, oldest first)
followed by the 2P samples of the current block (n = 64 + i for sample i).
N is 128 in the small build and 256 in the large build. The history loads on
valid blocks only and is zero after reset. Restart does not clear it.

Filter
^^^^^^

With ``h_ab[m]`` the taps of filter ab (output a, input b), output symbol j
(0 to P-1) of the X output is, before rounding,

.. code-block:: text

   X_j = 4 * sum over m = 0..64 of  h_xx[m] * x[64 + 2j - m] + h_xy[m] * y[64 + 2j - m]

and likewise for Y with ``h_yx`` and ``h_yy``, where x and y are the frames
and the taps are in units of 16384. Output j is therefore the filter output at
the even frame sample 64 + 2j. Tap m multiplies an even sample (symbol centre)
when m is even, and the centre tap 32 multiplies ``x[32 + 2j]``, which is
sample 2j - 32 of the current block. The longest tap reaches frame sample
2j, so no output wraps around the frame.

A tap word of 16384 is a gain of 4.0 at the output, as in ``svl_eq``, so the
start spike on tap 32 takes the front end's RMS of 128 per component to about
``SYM_ONE`` = 512.

Coefficients
^^^^^^^^^^^^

The filter reads ``W_ab[k]``, bin k = 0 to N-1 of filter ab, as a ``coef_t``
with 14 fraction bits. Nominally the bank holds the N-point DFT of the taps
zero-padded to N, in tap words, in natural bin order:

.. code-block:: text

   W_ab[k] = sum over m = 0..64 of  h_ab[m] * exp(-j*2*pi*m*k/N)

A bank word of 16384 is therefore a gain of 4.0 at the output, the gain of
the start spike. The adaptation forms the words from the taps with its own
rounding and saturation (see Adaptation). The filter path uses whatever the
active bank holds.

Arithmetic
^^^^^^^^^^

``rnd``, ``sat``, ``bitrev``, the twiddle table, ``section`` and ``bfp`` are
those of ``svl_cd`` (Arithmetic). Here ``bfpW(v)`` is ``bfp`` for inputs of up
to W bits per component: s is the smallest value in 0 to W-16 for which every
component lies in [-2^(15+s), 2^(15+s) - 1], and each component becomes
``sat16(rnd(v, s))``. ``bfp`` of ``svl_cd`` is ``bfp19``. ``a >> d`` is an
arithmetic shift right (floor). Products are exact.

Each polarization takes its N-point transform as in ``svl_cd``:

.. code-block:: text

   v = f * 64
   E = 0
   for G in (N, N/4, N/16, N/64):
     v, s = bfp19(section(v, G, forward));   E += s
   X[k] = v[bitrev(k, log2(N))]              # Ex = E, and Y, Ey likewise

The two spectra are aligned to the larger exponent before the cross sum. The
shift is applied to every real product of the polarization with the smaller
exponent, and the sum is rounded once:

.. code-block:: text

   E  = max(Ex, Ey)
   dx = E - Ex
   dy = E - Ey
   for a in (x, y), k in 0 .. N-1, with A = W_ax[k] and B = W_ay[k]:
     S_a[k].re = (X.re*A.re >> dx) - (X.im*A.im >> dx) + (Y.re*B.re >> dy) - (Y.im*B.im >> dy)
     S_a[k].im = (X.re*A.im >> dx) + (X.im*A.re >> dx) + (Y.re*B.im >> dy) + (Y.im*B.re >> dy)

Decimation to one sample per symbol adds the two halves of each spectrum
before the rounding. This gives exactly the even samples of the N-point
inverse transform:

.. code-block:: text

   for k in 0 .. N/2-1:
     D_a[k] = rnd(S_a[k] + S_a[k + N/2], 14)     # real and imaginary part, 21 bits
   D_a, s = bfp21(D_a);   E_a = E + s

Each output then takes the N/2-point inverse transform with its own exponent.
The groups are (64, 16, 4) for N/2 = 64 and (128, 32, 8, 2) for N/2 = 128,
and the last group has no block floating point step:

.. code-block:: text

   for G in the groups of N/2 but the last:
     D_a, s = bfp19(section(D_a, G, inverse));   E_a += s
   w = section(D_a, last group, inverse)
   u[n] = w[bitrev(n, log2(N/2))]
   out_a[j] = sat12(scale(u[32 + j], 4 + log2(N) - E_a))      # j = 0 .. P-1

``scale(v, r)`` is ``rnd(v, r)`` for r >= 0 and ``v * 2^-r`` for r < 0, as in
``svl_cd``. The constant 4 + log2(N) undoes the input shift of 6, the
unnormalized inverse of N points and the output gain of 4. ``out_x`` goes to
``x_o`` and ``out_y`` to ``y_o``, real part to ``re``.

Every step stays within its width. S fits 35 bits, D 21 bits, and ``u`` 19
bits. Ex and Ey are at most 12, and E_a at most 23 in the small build and 26
in the large build, so exponents fit 5 bits. The alignment shift d is at most
12. Saturation can only occur in the block floating point steps and at the
output.

Pipeline
^^^^^^^^

Register k holds block t in cycle t + k.

.. list-table::
   :header-rows: 1

   * - registers
     - P = 32
     - P = 96
   * - frame (history and block, 10 bits)
     - R1
     - R1
   * - forward transform, both polarizations
     - R2 to R19
     - R2 to R19
   * - half products (bank copies read here), E, dx and dy
     - R20
     - R20
   * - full products, aligned
     - R21
     - R21
   * - sums, decimation and rounding
     - R22
     - R22
   * - block floating point (shift, shifted data)
     - R23, R24
     - R23, R24
   * - inverse transform of N/2 points, both outputs
     - R25 to R34
     - R25 to R39
   * - last inverse butterflies, output scaling and saturation
     - R35
     - R40
   * - delay
     - R36 to R40
     - none

Block t is multiplied in cycle t + 19, from the spectra in R19 and the bank
copies of that cycle. Each real product is formed as two partial products,
the high and the low byte of the data times the coefficient, which R21 adds
before the alignment shift, so the result is the exact product. The forward
transform of N points takes 18 registers in both builds. The last section of
the inverse has no register of its own, so the inverse of 64 points takes 10
registers and that of 128 points 15. The small build pads its output by five
registers and both builds meet ``LAT_FDEQ`` = 40 exactly.

The adaptation takes the spectra of a marked block from R19 (natural bin
order, 16 bits, with Ex and Ey), together with the sideband of that register.

Coefficient banks
-----------------

Two banks, each of 4 x N ``coef_t`` words in flops, hold the filters'
coefficients. Every bin product reads all 4N words of the active bank in
every cycle, through registered copies. The select names the active bank. It
is 0 after reset.

Write port
^^^^^^^^^^

The writer is the adaptation engine. It writes the inactive bank one filter
at a time and then flips the select, so every block is filtered by one
complete set.

.. list-table::
   :header-rows: 1

   * - signal
     - type
     - meaning
   * - ``we_i``
     - 1
     - write all N bins of one filter of the inactive bank
   * - ``filter_i``
     - 2
     - the filter written, 0 to 3 for xx, xy, yx, yy
   * - ``wdata_i``
     - ``coef_t [N]``
     - bin k in element k
   * - ``flip_i``
     - 1
     - make the inactive bank active
   * - ``start_i``
     - 1
     - load the start transform into both banks and set the select to 0
   * - ``sel_o``
     - 1
     - active bank

A write has no bank address, because it always goes to the bank that is
inactive in its cycle. Each write carries a whole filter, the width of one
transform of the engine.

- A write in cycle c lands at the end of cycle c.
- A flip in cycle c toggles the select at the end of cycle c. The block
  multiplied in cycle c + 1 and every later block use the new bank. A write
  in the same cycle as the flip is part of the new active bank.
- ``start_i`` in cycle c loads the start transform into both banks and sets
  the select to 0, at the end of cycle c. The block multiplied in cycle c + 1
  is the first to use it. A write or flip in the same cycle is ignored.
- Reset puts the start transform in both banks and the select to 0, so the
  banks never hold power-up contents.

The adaptation asserts ``start_i`` in every cycle in which the taps take their
start values (reset excepted, which the banks do themselves), so banks and
taps always agree.

Start transform
^^^^^^^^^^^^^^^

The start taps are a spike of 16384 on tap 32 of xx and yy, and zero on
every tap of xy and yx. Their transform is exact in ``coef_t``:

.. code-block:: text

   W_xx[k] = W_yy[k] = (COS[m], -SIN[m])    m = (32 * k * 256 / N) mod 256
   W_xy[k] = W_yx[k] = 0

This is exp(-j*2*pi*32*k/N), ``(-j)^k`` for N = 128 and for N = 256 the
8-entry cycle of the CD bypass, ``COS`` and ``SIN`` being the twiddle table.

Assertions
----------

- ``P`` is 32 or 96, and the filter pipeline adds up to ``LAT_FDEQ``, at
  elaboration.
- The alignment shift is at most 12 for a valid block.
- ``side_o`` is always known, and ``x_o``/``y_o`` are known while
  ``side_o.valid`` is high.
- ``start_i``, ``we_i`` and ``flip_i`` are known, and ``filter_i`` is known
  with every write.
- The select changes only with ``start_i`` or ``flip_i``.
- The copies read by the bin products equal the active bank in every cycle.
- Both banks are equal in the cycle after ``start_i``.

Adaptation
----------

The taps are kept in the time domain, four filters of 65 complex taps
(``w_xx``, ``w_xy``, ``w_yx``, ``w_yy``), and the coefficient bank in use is
their transform. Taps are 16-bit signed per component with 12 fraction bits,
as in ``svl_eq``. One block in every U valid blocks is marked, its errors come
back from ``svl_cpr``, and an adaptation engine turns them into a tap update
and a new bank in three passes of one shared N-point transform.

Steps and rounds
^^^^^^^^^^^^^^^^

A step is a cycle in which a valid block is multiplied by the bank (block t
is multiplied in cycle t + 19, Pipeline). Steps are numbered k = 0, 1, 2 and so on from reset
(modulo 256 in the hardware). Round r holds steps ``32r`` to ``32r + 31``,
and slot ``k mod 32`` names a step within its round. The engine pipeline,
its transform and every engine register advance on steps only, so an idle
cycle stalls the engine and never moves a result.

Marking
^^^^^^^

With ``U = 2^u_log2`` from the marking copy of the configuration, the block of
step k is marked when ``k mod 32 = S_MARK``, ``(k div 32) mod (U/32) = 0`` and
marking is not held (see Update epoch). Its ``side_o.mark`` is set, and its two
input spectra (``X`` and ``Y`` of R19, 16-bit per component in natural bin
order, with their exponents ``Ex`` and ``Ey``) are written to the spectrum FIFO (``svl_ram_1r1w``, eight entries)
in that step.

The unit keeps a working copy of ``cfg_fdeq_t`` and ``mod``, loaded from
``cfg_i`` and ``mod_i`` in every step whose block carries an epoch different
from the copy's, and in the first step after reset. A new commit waits until
the previous epoch has reached the demapper, so in that step ``cfg_i`` holds
the values of the block's own epoch, however short the epoch. The marking copy
of ``u_log2`` is loaded at slot 0 of every round from the working copy as it
stands after that step's load. A change of U therefore takes effect at the
first round that starts with or after the first step of the new epoch, and
updates in flight continue. Each marked update carries the working copy of
its marking step, after that step's load, to the end of its pass three.

The error of the marked block returns on ``err_x_i``/``err_y_i`` in four
cycles with ``err_side_i.valid`` high, cycle c carrying symbols
``c*P/4 .. c*P/4 + P/4 - 1``. The four cycles are collected into the error
buffer, ``e_x(j)`` and ``e_y(j)`` for j = 0 to P-1 (12 bits per component).

The last error cycle of a block marked in step k lies at most ``D_E - 1``
cycles after step k, with

.. code-block:: text

   D_E = (LAT_FDEQ - 19) + LAT_FOE + D_CPR_FD + 4 = 71

where ``D_CPR_FD`` = 38 is the delay from a marked block at the ``svl_cpr``
input to its first error cycle (``svl_cpr`` spec). A step takes at least one
cycle, so the errors are complete D_E steps after the marked step.
``S_MARK = (-D_E) mod 32 = 25``, so they complete exactly at the start of a
round. Both numbers hold in both builds.

One error buffer serves every update, so the errors of the next marked block
(step k + 32 at U = 32) must not arrive before pass one has read the buffer
in step k + 72. This holds when fewer than 27 cycles between steps k + 32 and
k + 72 are idle, which the EB guarantees with its isolated idle cycles. A
longer stall overwrites the buffer, and an assertion reports it. Error cycles
that no marked block since reset stands behind (after a reset of this unit
alone) are ignored.

Passes
^^^^^^

An update takes three passes in three consecutive rounds. Pass one starts in
the round that begins at step ``k_mark + D_E``.

.. list-table::
   :header-rows: 1

   * - pass
     - transform inputs (slot of issue)
     - results (slot)
     - budget
   * - 1, error frames
     - error frame x (0), error frame y (1)
     - ``E'_x``, ``E'_y`` into the E registers (``L + 0``, ``L + 1``)
     - ``L + 2`` steps
   * - 2, gradients
     - FIFO read (30 of the round before), products ``Q_xx``, ``Q_xy``,
       ``Q_yx``, ``Q_yy`` (3 to 6)
     - steps of the four filters accumulated (``L + 4`` to ``L + 7``), sequence
       decided (``L + 8``), seed or restart written (``L + 9``)
     - ``L + 10`` steps
   * - 3, tap transforms
     - taps of xx, xy, yx, yy zero-padded to N (7 to 10)
     - inactive bank written (``L + 8`` to ``L + 11``), select flipped (31)
     - 32 steps

L is the latency of the forward N-point transform of the filter path, 18 in
both builds, so every pass ends inside its round and the three passes of
three different updates use the transform in different slots. The
transform is issued in slots 0 to 10 only.

A product takes four steps before its issue: the multiplies, the sum with its
rounding, the search for the block floating point shift, and the shift. Filter
f is therefore multiplied in slot ``31 + f`` (modulo 32), and the FIFO entry of
the update is read in slot 30 of the round of its pass one.

Pass two reads the taps that pass two of the previous round accumulated, and
pass three reads them in slots 7 to 10, before this round's accumulation. The
set written by pass three of update u is therefore exactly the taps after u's
own step. The new select is in force for the block of the first step of the
next round. The loop delay from a marked step to the first step filtered with
its update is ``D_E + 96`` = 167 steps in both builds.

Arithmetic
^^^^^^^^^^

``rnd``, ``scale``, ``sat`` and ``bfp19`` are those of the filter path, and
``fft(v)`` is its forward transform of N points (the four sections, each
followed by ``bfp19``, the result taken in natural order through ``bitrev``)
with its exponent counted from 0. An inverse
transform is ``conj(fft(conj(v)))``, unnormalized. The transform takes 16-bit
inputs, so the conjugate at its input negates with saturation (an imaginary
part of -32768 enters as 32767). The conjugate of its output is exact.

Pass one, per polarization a:

.. code-block:: text

   eps[n] = 16 * e_a(j)   for n = 64 + 2j, j = 0 .. P-1;   0 elsewhere
   E'_a, e_Ea = fft(eps)            # natural bin order after bit reversal

Pass two, for filter ab (a the output, b the input polarization) and every
bin k:

.. code-block:: text

   q.re = rnd(E'_a.re * X'_b.re + E'_a.im * X'_b.im, 15)
   q.im = rnd(E'_a.im * X'_b.re - E'_a.re * X'_b.im, 15)
   Q_ab, e_Q = bfp19(q)
   g, e_g = conj(fft(conj(Q_ab)))   # natural order, lag m at index m
   r = s + log2(N) - 3 - (e_Ea + e_Xb + e_Q + e_g)
   w_ab[m] = sat16(w_ab[m] + sat16(scale(g[m], r)))   for m = 0 .. 64

per component, where s is the step of the phase in which the update's block
was filtered (``mu_cma_shift``, ``mu_dd_shift`` or ``mu_rde_shift``). Lags 65
to N-1 are dropped, so the update is the constrained one and the filter never
wraps. ``g[m] * 2^(e_Ea + e_Xb + e_Q + e_g + 5 - log2(N))`` equals, within
rounding, the exact sum ``sum over j of e_a(j) * conj(x_b(64 + 2j - m))`` over
the marked block's frame, so the step is that sum divided by ``2^(s+2)``, the
same step per update as ``svl_eq`` with its 8-bit delay line. The error is
"wanted minus actual", so adding it is the gradient step.

Pass three, for filter f:

.. code-block:: text

   t[m] = w_f[m] for m = 0 .. 64;   0 for m = 65 .. N-1
   V, e_V = fft(t)

and bin k of filter f in the inactive bank receives
``sat16(V[k] * 2^e_V)`` per component, the DFT of the taps in tap words of the
Coefficients section. One bank write carries all N bins of a filter.

Update epoch
^^^^^^^^^^^^

Every update carries the update epoch current when its block was marked. The
epoch changes on an X restart, a Y seed or re-seed, a tap write from the
registers, a change of the decision ``mod``, and a restart on ``restart_i``.
A pass of an update whose epoch differs from the current one does nothing: no
E registers, no accumulation, no decision, no bank write and no flip. The
update that made the change (a seed or an X restart written in slot
``L + 9``, or a new decision ``mod`` loaded in slot 0 of its pass two) takes the
new epoch with its change and goes on to pass three. The change of a seed or
X restart is in slot ``L + 9``, the cycle of its write. The epoch is compared
in every step of a pass, with the epoch as it stands at the start of the
cycle, so a change in the middle of a pass ends that pass after the cycle of
the change. For example, a tap write in slot ``L + 5`` leaves the
accumulation of xx and xy (slots ``L + 4`` and ``L + 5``) in the taps, and
the update does nothing more. A seed or X restart decided in slot ``L + 8`` is
written in slot ``L + 9`` even if the epoch changes in between.
A tap write in the cycle of a seed or X restart wins for its own tap and ends
the update, so the phase that the update decided comes into force only with
the flip of the next update. Until then the refresh puts the seeded taps in the
bank under the old phase.

After any change but ``restart_i``, marking is held until a pass three has
read all four filters after the change and flipped the select, that is, until
a flip whose slot 7 lies in a later cycle than the last change. A tap write
from the registers sets a refresh request. At slot 0 of a round with the
request set, the request clears, an update in pass two of that round is
dropped, and pass three of that round transforms the taps as they stand in
slots 7 to 10 whether or not an update is in it. A tap write in slots 7 to 10
sets the request again. A refresh is not an update, so a later change does
not stop its pass three. ``restart_i`` clears the request and the hold.

Restart on ``restart_i`` puts all four filters at their start taps, asserts
``start_i`` of the banks in the same cycle (Start transform),
empties the FIFO and the error buffer, changes the epoch and sets the phase to
X-only CMA. Marking goes on at the next marking step, because both banks
already hold the transform of the taps in use. No block is marked in a cycle
with ``restart_i`` high, and error cycles of blocks marked before the restart
are not collected.

Start taps and start-up sequence
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

After reset and restart ``w_xx[32] = w_yy[32] = 16384 + 0j`` and every other
tap is zero. The sequence, its phases, codes, steps, counts ``n`` and ``run``
and its rules are those of ``svl_eq`` (Start-up sequence), decided once per
update in pass two (slot ``L + 8``) from the update's statistics and the
decision copy of the configuration, with these differences:

- ``gen`` is replaced by the update epoch.
- Seeding Y sets ``w_yy[k] = conj(w_xx[64-k])`` and
  ``w_yx[k] = -conj(w_xy[64-k])``, with saturating negation.
- Start r of an X restart has every xx and xy tap zero except
  ``w_xx[32] = 14189`` and ``w_xy[32] = 8192 * j^((r-1) mod 4)``.
- With ``freeze`` set in its copy the update is dropped in pass two and
  nothing else happens.
- ``updates`` counts the flips that put an update in force. A refresh flip
  and an update whose flip was cancelled are not counted.
- The Y filters (yx, yy) take the step of an update unless its block was
  filtered in X-only CMA, whose Y errors are discarded. The step s is also
  that of the phase in which the block was filtered.

The phase decided with an update comes into force with its bank, at the
first step of the round after its pass three. ``side_o.mode`` and
``side_o.usable`` of a block follow the phase in force at its bin-product step.

The statistics of an update come from its marked block's output symbols:

- dispersion ``D = S >> 5``, with S the sum of the ``svl_eq`` dispersion terms
  of X symbols j = 0 to 31 and the ring of the block's ``mod`` (a copy of
  ``mod_i`` loaded when a valid block of a new epoch, or the first valid
  block after reset, leaves the unit);
- correlation over lags d = -32 to 32 and ``J = P - 16`` symbols per lag.
  For d = 0 to 32 the pairs are ``(X_j, Y_(j-d))`` and for d = -32 to -1 the
  pairs are ``(Y_j, X_(j+d))``, j = 16 to P-1. A negative index -i stands for
  symbol P - i of the valid output block before the marked one, whatever its
  taps (the signs of all-zero symbols after reset; restart does not clear
  it). ``A_d`` and ``B_d`` are the ``svl_eq`` quadrant sums of these pairs,
  each in [-2J, 2J]. The 65 taps leave the outputs at most 32 symbols apart,
  so the lags cover every distance between them.

The correlation guard is that of ``svl_eq`` (Correlation test) over 32
updates instead of eight windows. The guard count h (0 to 31) and the guard
sums ``GA_d`` and ``GB_d`` are zero after reset and restart, and every change
of the update epoch clears them at the end of its cycle, after a decision
made in that cycle. Every update decided in pass two (not dropped, not
frozen, of the current epoch) while the sequence is past X-only CMA (its
phase before the decision, whatever phase its block was filtered in) adds
its ``A_d`` and
``B_d``. The update that finds h at 31 takes the test with the sums that
include its own block:

.. code-block:: text

   M = max over d of  |GA_d| + |GB_d|          (0 to 64 J)
   correlated:  corr_thresh != 0  and  65536 * M > 64 * J * corr_thresh

after which h and the sums are zero again. Every other such update increments
h and is not correlated.
The phase rules of ``svl_eq`` then apply as they stand, the guard first in
joint CMA, RDE and DD-LMS. At ``corr_thresh`` 0.5 the limit lies 16 (P = 32)
and 36 (P = 96) standard deviations of a lag sum above zero for two
independent outputs.

The decision copy of ``cfg_fdeq_t`` and ``mod`` is loaded in slot 0 of every
pass two from the copy that the update carries. The first load after reset is
not a change of ``mod``. A pass two that does nothing (an update of an old
epoch, or one that a refresh drops in slot 0) leaves the decision copy as it
is.

Tap centroid
^^^^^^^^^^^^

Pass three also forms, from the taps it reads,

.. code-block:: text

   e_f[m] = (w_f[m].re^2 + w_f[m].im^2) >> 16
   cx = sat16(sum over m of (m - 32) * (e_xx[m] + e_xy[m]))
   cy = sat16(sum over m of (m - 32) * (e_yx[m] + e_yy[m]))

``centroid_o = cx``, ``centroid_y_o = cy`` and ``centroid_joint_o`` (phase of
the set not X-only CMA) change on every flip, and ``centroid_valid_o`` is high for one
cycle, in the cycle after the flip. One tap of offset in a unit-gain filter
gives 4096, as in ``svl_eq``. After reset and restart the outputs are zero and
``centroid_joint_o`` is low. The phase of the set after a refresh flip is the
phase in force, which a refresh does not change.

Tap access
^^^^^^^^^^

A pulse on ``tap_snap_i`` copies the 260 tap registers as they stand in that
cycle into the snapshot. They may hold one accumulated update that is not yet
in force. ``tap_rdata_o`` returns word ``tap_addr_i`` of the snapshot one
cycle later, so an address presented in the cycle of a pulse reads the
previous snapshot. The snapshot is zero after reset and is not cleared by
restart. A write (``tap_we_i``) replaces tap ``tap_addr_i`` at the end of
its cycle and overrides an accumulation or seed of the same tap in that
cycle. A write in a cycle with ``restart_i`` high is lost, because the start
taps win. Addresses 260 to 511 read zero and ignore writes.

Assertions
^^^^^^^^^^

- Two passes never issue to the transform in the same step.
- The FIFO never overflows or underflows.
- The select flips only in slot 31 after four bank writes of one pass three.
- No block is marked while marking is held.
- Error cycle c of the block marked in cycle s arrives in cycle
  ``s + D_E - 4 + c``, with the epoch of that block.
- The error buffer is never overwritten before pass one has read it.

Tests
-----

``make sim-fdeq`` (P = 32) and ``make sim-fdeq96`` compare the unit cycle by
cycle with ``dv/model/fdeq_adapt.py``, and ``make sim-fdeq_epoch`` does the
same over short configuration epochs. The testbench forms the errors of every
marked block from the unit's own outputs, as ``svl_cpr`` would with no
carrier phase.

The correlation guard is tested with tap writes that give Y the polarization
of the X output at a lag of 17 to 32 symbols, either way, in DD-LMS, in joint
CMA before ``cma_xy_updates`` and in RDE. Each copy must be re-seeded within
64 updates, with ``reseeds`` one higher and the phase of the re-seed still in
force on ``stat_o``.
Further scenarios put tap writes and a change of modulation on the decisions
of a running guard, freeze it, and set ``corr_thresh`` to 0 and to the exact
statistic of a close. Every guard scenario is also run on copies of the model
with one rule changed, and each copy must give other outputs, so that the
bit-exact run tells the rule apart. ``doc/test_plan.rst`` lists the checks.
