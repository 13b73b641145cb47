svl_interp
==========

The interpolator resamples the CD output of both polarizations onto the
far-end symbol grid at two samples per symbol. An NCO places 2P output
positions per block, and 2P cubic Lagrange Farrow sections per polarization
evaluate the stream at those positions. Because the far end is slower than
P times the clock, roughly one block in 30 to 160 (small build) or 10 to 50
(large build) carries only 2P-1 outputs.
Such a block raises ``skip_o``, and the elastic buffer absorbs the difference.

The unit has no configuration and no restart input. The timing loop drives the
NCO through ``nco_delta_i``, ``nco_load_i`` and ``nco_phase_i``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - width
     - meaning
   * - ``x_i``, ``y_i``
     - ``smp_t [2P]``
     - CD output block, sample 0 oldest
   * - ``side_i``
     - ``side_t``
     - valid and epoch of the input block
   * - ``nco_delta_i``
     - 24
     - step excess ``d``, unsigned, units of 2^-24 input samples
   * - ``nco_load_i``
     - 1
     - replace the NCO position
   * - ``nco_phase_i``
     - 25
     - new position, one integer bit and 24 fraction bits
   * - ``x_o``, ``y_o``
     - ``smp_t [2P]``
     - interpolated block, output 0 oldest
   * - ``skip_o``
     - 1
     - the block holds 2P-1 outputs, output 2P-1 is don't-care
   * - ``side_o``
     - ``side_t``
     - ``side_i`` delayed by ``LAT_INTERP``

Timing
------

A block on the input port in cycle t is called block t. Its outputs appear on
the output port in cycle t + 10 (``LAT_INTERP``), together with ``side_o`` and
``skip_o``. ``skip_o`` is low whenever ``side_o.valid`` is low. The output data
of an invalid block are don't-care.

Block t is interpolated from the following window ``W[0 .. 2P+3]`` of one
polarization:

.. list-table::
   :header-rows: 1

   * - window index
     - sample
   * - ``W[0]``
     - sample 2P-1 of the input bus in cycle t-1
   * - ``W[1 + j]``, j = 0 .. 2P-1
     - sample j of block t
   * - ``W[2P + 1 + j]``, j = 0 .. 2
     - sample j of the input bus in cycle t+1

A bus whose ``side_i.valid`` is low enters the window as zeros. This matters
only around the first valid block after reset, because the CD output stays
valid from then on.

NCO
---

The NCO state is the position ``tau0`` of output 0, in input samples from
sample 0 of the block, held as an unsigned integer ``T`` with 24 fraction bits
(``tau0 = T * 2^-24``, 0 <= T < 2^25). Block t uses the controls sampled on the
ports in cycle t-1:

- ``d(t) = min(nco_delta_i, 65536)``, so ``Delta = 1 + d * 2^-24`` lies in
  [1, 1 + 2^-8].
- If ``nco_load_i`` was high, ``T(t) = nco_phase_i``.
- Otherwise, if block t-1 was valid, ``T(t) = next(t-1)`` as below.
- Otherwise ``T(t) = T(t-1)``.

With ``A = (2P-1)*d(t)`` and ``B = 2P*d(t)``, block t computes:

.. code-block:: text

   s       = T + A
   skip    = s >= 2^24
   next    = skip ? s - 2^24 : T + B

``skip`` is true exactly when output 2P-1 would sit at or beyond position 2P.
The block then carries n = 2P-1 outputs, otherwise n = 2P, and ``next``
equals ``T + n*(2^24 + d) - 2P*2^24``. After reset ``T = 0`` and ``d = 0``.

T stays below 2^25 for any loaded value. A loaded value of 1.0 or more starts
with a skip block.

Output positions
----------------

For k = 0 .. 2P-1:

.. code-block:: text

   F[k]   = T + k*d(t)                 (at most 26 bits)
   off[k] = F[k] >> 24                 (0, 1 or 2)
   mu[k]  = (F[k] >> 12) & 0xFFF       (12-bit fraction, truncated)
   i[k]   = min(k + off[k], 2P)

Output k therefore sits at input position ``tau0 + k*Delta``, between block
samples ``i[k]`` and ``i[k] + 1``. Its four taps are ``s0 .. s3 = W[i[k]] ..
W[i[k] + 3]`` (block samples ``i[k]-1 .. i[k]+2``). The clamp only affects
output 2P-1 of a skip block, which is don't-care.

Farrow section
--------------

Every output and every real component (``re`` and ``im`` of X and Y) goes
through the same integer arithmetic. The coefficients are the cubic Lagrange
polynomial in mu scaled by 6, so they are exact integers:

.. code-block:: text

   C3 = -s0 + 3*s1 - 3*s2 + s3
   C2 = 3*s0 - 6*s1 + 3*s2
   C1 = -2*s0 - 3*s1 + 6*s2 - s3
   C0 = 6*s1

   v2 = C2 + ((mu*C3 + 2048) >> 12)
   v1 = C1 + ((mu*v2 + 2048) >> 12)
   v0 = C0 + ((mu*v1 + 2048) >> 12)

   y  = sat10((v0*10923 + 32768) >> 16)

Shifts are arithmetic, so each step is round half up. ``10923 / 65536`` stands
in for 1/6. ``sat10`` clamps to [-512, 511]. No intermediate value overflows
(``abs(C) < 2^13`` and ``abs(v) < 2^15``), so the order above is the only rounding.

At mu = 0 the output equals ``s1`` exactly for every input, which a directed
test can use.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - cycle
     - stage
   * - t
     - input register
   * - t+1
     - NCO recursion (add, compare, select), per-block T and d registered
   * - t+1
     - products ``k*d``
   * - t+2
     - positions ``F[k]``, window ``W`` assembled
   * - t+3
     - tap select
   * - t+4
     - coefficients
   * - t+5 .. t+7
     - Horner steps
   * - t+8, t+9
     - scale by 1/6, round and saturate

The NCO recursion is the only feedback path and closes in one cycle. ``A``
and ``B`` are registered one cycle ahead from the clamped step.

Assertions
----------

- ``T`` stays below 2^25.
- ``off[k]`` of every output is at most 2.
- A valid output block with ``skip_o`` follows a valid input block.
- Outputs and sideband are known whenever ``side_o.valid`` is high.

Results
-------

``make sim-farrow`` drives one Farrow section with 4,000 random and
smooth tap sets and compares it with floating-point cubic Lagrange
interpolation at the same 12-bit mu. Every output is within one LSB of the
rounded and clipped reference (245 are off by one), and mu = 0 returns ``s1``
exactly. Bit-exactness of the whole unit against the transaction model is
checked by ``make sim-timing``.

