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
     - copies the 4 x 65 taps in force to the snapshot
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
