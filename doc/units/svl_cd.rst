svl_cd
======

The CD unit compensates chromatic dispersion of both polarizations by
overlap-save filtering in the frequency domain. Each clock, each polarization
forms a frame of N = 2P + 64 samples (the last 64 samples of the previous
block followed by the 2P samples of the current one), takes its N-point DFT
with a fully parallel radix-2^2 DIF FFT, multiplies bin k by the coefficient
H[k], transforms back with a radix-2^2 IFFT and keeps the last 2P samples.
N is 128 in the small build and 256 in the large build.

Every coefficient set is designed with a bulk delay of 32 samples (half the
overlap), so a dispersion response of up to +/-32 samples fits in the frame.
Bypass replaces the coefficients by the pure 32-sample delay. Switching
between sets or into bypass therefore never moves the stream.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - width
     - meaning
   * - ``cfg_i``
     - ``cfg_cd_t``
     - ``bypass`` and ``bank`` of the active configuration
   * - ``x_i``, ``y_i``
     - ``smp_t [2P]``
     - FE output blocks, sample 0 oldest
   * - ``side_i``
     - ``side_t``
     - valid and epoch of the input block
   * - ``x_o``, ``y_o``
     - ``smp_t [2P]``
     - compensated blocks
   * - ``side_o``
     - ``side_t``
     - ``side_i`` delayed by ``LAT_CD``
   * - ``coef_we_i``
     - 1
     - write ``coef_wdata_i`` to word ``coef_addr_i`` of bank ``coef_bank_i``
   * - ``coef_bank_i``
     - 1
     - bank of the write and of the read-back
   * - ``coef_addr_i``
     - 8
     - frequency bin k, 0 to N-1
   * - ``coef_wdata_i``, ``coef_rdata_o``
     - ``coef_t``
     - coefficient, real part in the upper 16 bits
   * - ``bank_use_o``
     - 1
     - bank the coefficient multiplier uses now

Timing and stream alignment
---------------------------

The block on ``x_i``/``y_i`` in cycle t is called block t. Its result leaves in
cycle t + 40 (``LAT_CD``) with ``side_o``. The output data of an invalid block
are don't-care. In every mode, output sample i of block t corresponds to input
stream sample ``i - 32`` of block t, where a negative index reaches back into
the previous valid block (index ``2P + i - 32`` there). In bypass the output
equals that input sample within transform rounding.

The history register holds samples 2P-64 to 2P-1 of the last valid input
block. It loads on valid blocks only and is zero after reset, so the first
frame after reset starts with 64 zeros. An invalid block neither loads the
history nor changes any other state.

Coefficients
------------

``coef_t`` holds H[k] with 14 fraction bits (16384 is 1.0), so a coefficient
magnitude up to about 2 can be stored. A compensation set is
``H[k] = exp(-j*2*pi*k*32/N) * C(k)``, and C(k) is the inverse of the fibre
response inside the signal band, tapered to zero outside it:

.. code-block:: text

   nu = k/N for k < N/2, k/N - 1 otherwise     # cycles per ADC sample
   f  = 2*nu / (1 - d)                          # cycles per symbol
   fp = (1 + a)/2 + 0.005                       # pass edge
   W  = 1                                       for |f| <= fp
        0.5 * (1 + cos(pi * (|f| - fp) / 0.03)) for fp < |f| < fp + 0.03
        0                                       for |f| >= fp + 0.03
   C(k) = W * exp(-j * D * (2*pi*f)^2 / 2)
   word = sat16(floor(16384 * H[k] + 0.5))     # real and imaginary part

D is the accumulated dispersion beta2*L in symbol periods squared (T^2), a the
roll-off of the transmit pulse and d the far end's rate offset below the
nominal rate (0 when it is not known). With a = 0.2 the set is flat to 0.605/T
and zero from 0.635/T. The 0.005/T margin covers a rate offset of up to
500 ppm with room to spare, and also a carrier offset of that size. A larger
carrier offset moves the edge of the signal band into the taper. That case
has not been measured, and the BER setting runs at 0.001/T.

In ADC samples, the compensation delays frequency f by ``4*pi*D*f``. A set
serves D when that delay stays within +/-32 samples at every bin with a
nonzero weight. The last such bin lies at 0.625/T for N = 128 and 0.633/T for
N = 256, so the set serves up to 4.07 T^2 in the small build and 4.02 T^2 in
the large build, over the whole 100 to 500 ppm range. The BER setting
(4.0 T^2) is inside both.

Note that the inverse over the whole ADC band (W = 1 everywhere) spans
``8*pi*D`` samples and therefore fits the overlap only up to 2.5 T^2. Above
that, noise outside the signal band wraps around the frame and lands on
fixed output positions at both ends of every block. The unit test measures
this at 4.0 T^2, 12 dB SNR and 300 ppm. It compares each output position with
the same response applied to the whole stream in one transform, and a
position fails when its error power exceeds a quarter of the channel noise
(18 dB below the signal), which would cost it 1 dB of SNR. The table gives
the worse polarization.

.. list-table::
   :header-rows: 1

   * - set
     - P = 32 (``make sim-cd_wrap``)
     - P = 96 (``make sim-cd_wrap96``)
   * - whole ADC band
     - worst position -12.0 dB, positions 0 to 12 and 51 to 63 fail
     - worst position -12.0 dB, positions 0 to 12 and 179 to 191 fail
   * - band-limited
     - worst position -22.1 dB, none fails
     - worst position -22.0 dB, none fails

There are two banks of N words in flops, and both polarizations share them.
Both banks are zero after reset, and the registers start the unit in bypass.
A write lands at the end of the cycle in which ``coef_we_i`` is high.
``coef_rdata_o`` returns the word at ``coef_bank_i``/``coef_addr_i`` of the
previous cycle, after any write of that cycle (the write data are forwarded).
Addresses N and above are ignored by writes and read as zero.

The registers write only the bank that is not in use, which an assertion
checks (``coef_we_i`` implies ``coef_bank_i != bank_use_o``).

Configuration and bank switch
-----------------------------

``bypass`` and the working bank change together at the coefficient
multiplier. They are loaded from ``cfg_i`` at the end of cycle t + 18 when
block t is valid and is the first block after reset or its epoch differs
from the working epoch. Block t reaches the multiplier in cycle t + 19 and it
and every later block use the new bank and bypass setting. ``bank_use_o``
shows the working bank from cycle t + 19 on and is 0 after reset. No output
block mixes two coefficient sets.

The bypass coefficients are ``H[k] = (COS[m], -SIN[m])`` with
``m = (32 * k * 256 / N) mod 256`` in the twiddle table below, which is
``(-j)^k`` for N = 128 and an 8-entry cycle for N = 256.

Arithmetic
----------

The transform sections, the block floating point step and the twiddle table
are shared with the frequency-domain equalizer (``svl_fft``,
``svl_fft_section``, ``svl_fft_bfp`` and ``svl_fft_twiddle_pkg`` in
``rtl/common``). The transforms work on one polarization at a time. X and Y use the same
coefficients but have their own block exponents. ``rnd(v, s)`` is
``(v + 2^(s-1)) >> s`` with an arithmetic shift, and ``satW`` clamps to the
signed W-bit range. Complex values are pairs of integers.

Twiddle table
^^^^^^^^^^^^^

For m = 0 to 255, ``COS[m] = round(16384*cos(2*pi*m/256))`` and
``SIN[m] = round(16384*sin(2*pi*m/256))``, rounded to the nearest integer (no
ties occur). Both builds use this 256-entry table.

Section
^^^^^^^

A section with group size G works on N points ``x`` and returns N points
``z``. For G >= 4, with ``M = G/4``, ``R = (0, 2, 1, 3)`` and ``J = -j`` in the
forward transform and ``+j`` in the inverse:

.. code-block:: text

   for each group base in 0, G, 2G, ... N-G
     for n2 in 0 .. M-1
       a0..a3 = x[base + n2 + q*M] for q = 0..3
       b0 = a0 + a2      b2 = a0 - a2
       b1 = a1 + a3      b3 = J * (a1 - a3)
       c0 = b0 + b1      c1 = b0 - b1      c2 = b2 + b3      c3 = b2 - b3
       z[base + n2 + q*M] = rot(c_q, n2 * R[q] * 256 / G)

Multiplying by ``-j`` maps (re, im) to (im, -re), by ``+j`` to (-im, re).
``rot(c, m)`` multiplies by the twiddle exp(-j*2*pi*m/256) in the forward
transform and exp(+j*2*pi*m/256) in the inverse:

.. code-block:: text

   forward  re = (c.re*COS[m] + c.im*SIN[m] + 8192) >> 14
            im = (c.im*COS[m] - c.re*SIN[m] + 8192) >> 14
   inverse  re = (c.re*COS[m] - c.im*SIN[m] + 8192) >> 14
            im = (c.im*COS[m] + c.re*SIN[m] + 8192) >> 14

For m = 0 this returns c exactly. With 16-bit inputs the c values fit in 18
bits and the rotated values in 19 bits, so nothing saturates inside a section.
For G = 2 the section is a plain radix-2 butterfly,
``z[base] = x[base] + x[base+1]`` and ``z[base+1] = x[base] - x[base+1]``.

The twiddle sections use G = N, N/4 and N/16. The last section has G = N/64
(G = 2 for N = 128 and G = 4 for N = 256) and needs no rotation.

Block floating point
^^^^^^^^^^^^^^^^^^^^

``bfp(v)`` takes the N points of one polarization (at most 19 bits per
component) and returns 16-bit points and a shift s. The shift is the smallest
s in 0..3 for which every real and imaginary part of every point lies in
[-2^(15+s), 2^(15+s) - 1]. Each component becomes ``sat16(rnd(v, s))``. The
shifts of a frame add up to its exponent E.

Frame
^^^^^

For the frame ``f[n]`` (n = 0 to 63 the history, n = 64 + i sample i of the
block) of one polarization:

.. code-block:: text

   v = f * 64                                  # 10 bits to 16 bits
   E = 0
   for G in (N, N/4, N/16, N/64):              # forward
     v, s = bfp(section(v, G, forward));   E += s
   X[k] = v[bitrev(k)]                         # bitrev over log2(N) bits
   Z[k].re = (X.re*H.re - X.im*H.im + 8192) >> 14
   Z[k].im = (X.re*H.im + X.im*H.re + 8192) >> 14
   Z, s = bfp(Z);                          E += s
   for G in (N, N/4, N/16):                    # inverse
     Z, s = bfp(section(Z, G, inverse));   E += s
   w = section(Z, N/64, inverse)               # no bfp
   y[n] = w[bitrev(n)]
   out[i] = sat10(scale(y[64 + i], 6 + log2(N) - E))

``scale(v, r)`` is ``rnd(v, r)`` for r >= 0 and ``v * 2^-r`` for r < 0. The
constant 6 undoes the input shift and log2(N) the unnormalized inverse
transform. Samples 0 to 63 of ``y`` are dropped.

Pipeline
--------

Register k holds block t in cycle t + k.

.. list-table::
   :header-rows: 1

   * - registers
     - step
   * - R1
     - frame (history and block, 10 bits)
   * - R2 to R6
     - forward section G = N: butterflies, products, rotation sums, shift
       from the OR tree, shifted data
   * - R7 to R11
     - forward section G = N/4
   * - R12 to R16
     - forward section G = N/16
   * - R17 to R19
     - forward section G = N/64: butterflies, shift, shifted data
   * - R20 to R23
     - coefficient products (bank read here), sums, shift, shifted data
   * - R24 to R38
     - inverse sections G = N, N/4 and N/16, five registers each
   * - R39
     - inverse section G = N/64 (butterflies only)
   * - R40
     - output scaling and saturation, ``x_o``/``y_o``

The shift of a block-floating-point step is taken from an OR tree over all N
points in the cycle after the rotation sums, and applied in the next one.

Precision
---------

The target is an SQNR of 35 dB or better against a floating-point overlap-save
by ``numpy.fft`` with the same coefficients, for random, low-level and
dispersed inputs in both builds. The reference keeps full precision, so the
10-bit output rounding counts against the design. The table gives the worse
polarization of each class.

.. list-table::
   :header-rows: 1

   * - input
     - P = 32 (``make sim-cd_sqnr``)
     - P = 96 (``make sim-cd_sqnr96``)
   * - random, RMS 128 per component
     - 53.0 dB
     - 52.8 dB
   * - low level, RMS 32
     - 44.0 dB
     - 43.2 dB
   * - dispersed QPSK
     - 52.5 dB
     - 52.7 dB

At low level the output rounding dominates, because the output keeps the
scale of the input.

Assertions
----------

- A coefficient write never targets the bank in use.
- ``bank_use_o`` changes only in the cycle after a configuration load, and the
  loaded fields are known.
- Outputs are known while ``side_o.valid`` is high.
- ``P`` is 32 or 96 at elaboration.
