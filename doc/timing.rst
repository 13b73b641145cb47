Synthesis and timing
====================

The design is synthesized unit by unit, or whole as ``svl_top``, at the slow
ASAP7 corner (SS libraries, RVT cells) against the one 320 MHz clock on
``clk_i``. Layout has not been run, so every figure here comes from synthesis
and its own timing.

.. list-table:: Make targets
   :header-rows: 1

   * - target
     - what it synthesizes
   * - ``make synth-unit UNIT=<module> P=<n>``
     - one module alone, with ``P`` as its parameter
   * - ``make synth P=<n>``
     - ``svl_top`` with all units
   * - ``make synth-glue P=<n>``
     - ``svl_top`` with every unit a black box, that is the registers, the
       monitor and the glue between the units

Each run writes its netlist and reports to ``$(BUILD)/synth/<module>_P<n>/``
and prints a summary of cells, worst setup slack and the worst path.

Constraints
-----------

The constraints are in ``syn/svl.sdc`` and serve both targets.

- One clock of 3125 ps on ``clk_i``. The ASAP7 libraries count time in
  picoseconds.
- Every input but the clock has an input delay of 625 ps maximum and 100 ps
  minimum. Every output has an output delay of 625 ps maximum and 50 ps minimum.
- Paths from ``rst_ni`` and into asynchronous reset pins are false paths. The
  reset network is not buffered before placement, so only data pins are timed.
  Recovery on the reset pins is left to layout, which must time it once the
  reset tree is built.
- Synthesis times setup only. The minimum delays are there for layout.

A unit that is synthesized alone sees the full 625 ps at its inputs, although
most of its inputs leave a register of the neighbouring unit. Paths from input
ports are therefore pessimistic in unit runs.

Memories
--------

The RAM wrapper ``svl_ram_1r1w`` builds an array of up to 4,096 bits from
registers. A larger array is built from the PDK's one-read one-write register
file macros, side by side in columns that share the addresses. The macro is
chosen by depth, and the pad bits of the last column are never written.

.. list-table::
   :header-rows: 1

   * - depth
     - macro
   * - up to 32
     - ``fakeregfile_32x46``
   * - 33 to 64
     - ``fakeregfile_64x64``
   * - 65 to 128
     - ``fakeregfile_128x64``

Both clocks of a macro take ``clk_i``. Read data leave the macro 218 ps after
the clock edge (slow corner table), so the macro's output register takes the
place of the wrapper's read register. A read of the word written at the same
edge returns the old word, as in the register build. The simulation models in
``rtl/common/macros/`` are the project's own. Synthesis reads the macros'
Liberty files and binds the wrapper's instances to those cells.

.. list-table::
   :header-rows: 1

   * - memory
     - P = 32
     - P = 96
   * - ``svl_demap`` output FIFO, 8 beats
     - 35 x ``fakeregfile_32x46`` (1,604 bits wide)
     - 105 x ``fakeregfile_32x46`` (4,804 bits wide)
   * - ``svl_eq`` delay line, 64 blocks
     - 39 x ``fakeregfile_64x64`` (2,464 bits wide)
     - 103 x ``fakeregfile_64x64`` (6,560 bits wide)

The FIFO is 8 deep and uses a quarter of each macro, because the smallest
macro has 32 words. Built from registers it would take 12,832 flip-flops at
P = 32.

Coefficient product
-------------------

The coefficient multiply of ``svl_cd`` missed by 244 ps while the bank select
and the complex product shared a cycle. Three changes in ``svl_cd_coef`` and
``svl_cd_cmul`` close it without a change of ``LAT_CD``:

- The selected coefficient set is registered. It is chosen in the cycle before
  the product with the bank select of the next cycle, and a write to that bank
  in the same cycle is forwarded, so the bank still switches between frames.
- Each product is taken as two half-width products (high and low byte of the
  data), and their sum moves into the stage that already combines the real and
  imaginary parts. The result is the same bit for bit.
- The selected set is held in four equal copies, one for each polarization's
  real and imaginary data, kept apart in synthesis by an attribute, so no
  register drives more than two multipliers.

The intermediate forms were run too (``make synth-unit UNIT=svl_cd P=32``).
Registering the set alone gave -454 ps, with one register driving the four
full-width multipliers of both polarizations through nets of 45 to 55 loads.
The half-width products with one copy gave -156 ps, and with one copy per
polarization -165 ps. The result of the final form is in the table below.

Reading the slack
-----------------

Each run gives two setup slacks.

- The report slack times the netlist with an ideal clock and wires by fan-out,
  before any repair.
- The estimate slack adds an estimate of the layout: wires by a rough
  placement, port buffers and the clock tree. A path from an input port gains
  the depth of the tree there (159 ps for ``svl_cpr_loop``), so the estimate is the more
  optimistic of the two on such paths.

We treat a negative report slack as a miss. The worst path in the tables is the
one of the report.

Carrier recovery at P = 96
--------------------------

``svl_cpr`` was synthesized whole at P = 96, so the single-cycle proportional
loop is timed in place with its tags leaving pipeline registers. Each row
below names the source it was run on.

.. list-table::
   :header-rows: 1

   * - source
     - cells (registers)
     - report slack
     - estimate slack
     - worst path
     - target
   * - ``3cf90e2``
     - 2,990,613 (643,921)
     - -95 ps
     - +89 ps
     - ``g_pol[0].u_dpll.u_loop.g_ramp[10].ramp_freq_q[4]`` to ``g_pol[0].u_dpll.low_q[1203]``
     - ``make synth-unit UNIT=svl_cpr P=96``
   * - ``c514b1f``
     - 3,062,561 (646,892)
     - -192 ps
     - +74 ps
     - ``g_pol[1].u_dpll.u_loop.psi_q[28]`` to ``g_pol[1].u_dpll.u_loop.dsum_q[41]``
     - ``make synth-unit UNIT=svl_cpr P=96``

Earlier forms of the unit missed by 172 ps (integral sum, next block-start
phase, rotation products and lane ramp) and the loop alone by 45 ps. On
``3cf90e2`` the paths that still miss are:

- the lane ramp (``low_q``, -95 ps), a carry chain over all 38 bits of
  ``phi*2^24 - k*f``,
- the next block-start phase from the ramp correction (``psi_q``, -63 ps),
  where ``P*(P-1)/2`` times the correction was summed in a chain,
- the lane phase and its table values (``trig_o``, -62 ps), behind the
  enable and Kp of one tag register driving every lane,
- the integral sum (``dsum_q``, -54 ps) through the compares and the tree of
  weighted lane terms,
- and, within 7 ps, the weighted offset sum into the loop and the product of
  the ramp correction by ``P*(P-1)/2``.

The rotation no longer appears among the worst ends. The lane phase stage
registers the table values of the total phase as magnitudes and signs, and
the rotation multiplies the magnitude by the symbol or by its registered
negation. The V&V CORDIC runs one iteration per stage and is not among the
worst ends either. It missed by 348 ps at three iterations per stage, and two
iterations per stage on its 22 bits missed by about 40 to 90 ps even in a form
with one carry chain per stage.

``c514b1f`` tried to answer the first three. The lane low bits took the carry
of their low 24 bits only as a select, every product by a constant became a
carry-save sum of shifted copies closed by a carry-select adder, and the lane
phase stage read its tag fields from copies per eight lanes. The lane ramp and
the ramp correction then met the clock, but the integral sum fell to -192 ps
behind its own carry-select adder, and the lane phase to -190 ps, where the
copies of Kp were merged again into one decoder with 174 loads. At P = 32 it
gave -289 ps on the integral sum, and with the integral sum back on a plain
add (a form that was not committed) -262 ps on the lane phase. The change was
therefore reverted, and the unit ships as ``3cf90e2``, the best of the runs (-95 ps at P = 96, -65 ps at P = 32). The
proportional loop keeps its single cycle in every form.

The loop alone was also run on intermediate forms
(``make synth-unit UNIT=svl_cpr_loop P=96``). A register copy of the compare
threshold per eight lanes made it worse (-208 ps), because the copies are
single-drive registers with no buffering before the compares, and a
carry-save tree of the lane terms in the phase sum gave -58 ps against
-56 ps for the plain counts, so both were dropped.

Units at P = 32
---------------

Every unit of the chain was run alone at the small build, and the top once
with every unit a black box (``make synth-glue``). All runs were made on the
same source (``3be2be2``), except ``svl_foe`` and ``svl_cpr``, whose rows
name their own. A run writes its own netlist, so the figures hold for that run
only.

.. list-table::
   :header-rows: 1

   * - module
     - cells (registers)
     - report slack
     - estimate slack
     - worst path
     - target
   * - ``svl_fe``
     - 531,603 (55,293)
     - +36 ps
     - +13 ps
     - ``cfg_i[203]`` to ``g_frac[0].u_frac.early_q[1086]``
     - ``make synth-unit UNIT=svl_fe P=32``
   * - ``svl_cd``
     - 2,234,264 (463,075)
     - +46 ps
     - +20 ps
     - ``g_pol[0].u_fft.g_section[1].u_section.bfly_q[684]`` to ``g_pol[0].u_fft.g_section[1].u_section.g_rotate.prod_q[2683]``
     - ``make synth-unit UNIT=svl_cd P=32``
   * - ``svl_interp``
     - 419,371 (64,923)
     - +94 ps
     - +391 ps
     - ``g_out[38].u_yi.mu3_q[2]`` to ``g_out[38].u_xi.v0_q[15]``
     - ``make synth-unit UNIT=svl_interp P=32``
   * - ``svl_ebuf``
     - 38,038 (7,741)
     - +504 ps
     - +832 ps
     - ``side_i[1]`` to ``wr_q[47]``
     - ``make synth-unit UNIT=svl_ebuf P=32``
   * - ``svl_tloop``
     - 151,773 (21,511)
     - +130 ps
     - +265 ps
     - ``u_est.prod_rr_q[1]`` to ``u_est.acc_re_q[39]``
     - ``make synth-unit UNIT=svl_tloop P=32``
   * - ``svl_eq``
     - 2,463,777 (184,523), 39 macros
     - -2289 ps
     - +17 ps
     - ``wr_addr_q[0]`` to ``wr_addr_q[1]``
     - ``make synth-unit UNIT=svl_eq P=32``
   * - ``svl_foe`` (``b21abd3``)
     - 324,237 (27,637)
     - +14 ps
     - +1 ps
     - ``side1_q[4]`` to ``u_est.diff_q[31]``
     - ``make synth-unit UNIT=svl_foe P=32``
   * - ``svl_cpr`` (``3cf90e2``)
     - 1,004,512 (221,098)
     - -65 ps
     - +94 ps
     - ``g_pol[0].u_dpll.u_loop.freq_o[1]`` to ``g_pol[0].u_dpll.ramp_q[1239]``
     - ``make synth-unit UNIT=svl_cpr P=32``
   * - ``svl_pilot``
     - 94,155 (32,868)
     - +346 ps
     - +331 ps
     - ``g_pol[1].u_search.pair_run_q[202]`` to ``g_pol[1].u_search.found_o``
     - ``make synth-unit UNIT=svl_pilot P=32``
   * - ``svl_demap``
     - 183,415 (18,657), 35 macros
     - +81 ps
     - +11 ps
     - ``g_noise[0].u_noise.noise_q[1]`` to ``g_noise[0].u_noise.noise_q[30]``
     - ``make synth-unit UNIT=svl_demap P=32``
   * - ``svl_regs``
     - 3,711 (962)
     - +705 ps
     - +619 ps
     - ``paddr_i[11]`` to ``prdata_o[0]``
     - ``make synth-unit UNIT=svl_regs P=32``
   * - ``svl_mon``
     - 3,223 (1,021)
     - +1721 ps
     - +1715 ps
     - ``u_snr.diff_q[9]`` to ``u_snr.snr_o[0]``
     - ``make synth-unit UNIT=svl_mon P=32``
   * - ``svl_top``, units as black boxes
     - 6,801 (1,986)
     - +1093 ps
     - +295 ps
     - ``paddr_i[10]`` to ``prdata_o[0]``
     - ``make synth-glue P=32``

The units and the glue add up to 7,435,625 cells, 1,091,409 of them
registers, and 74 register file macros. This is the figure we give for the
whole small build, because ``make synth P=32`` was not run (see below).

Two units miss the clock by the report slack.

- ``svl_eq``: the address registers of the delay line drive the address pins
  of all 39 macros (a fan-out of 44 and 217 fF on one register) before any
  buffering (-2289 ps). It is the price of the macro mapping, and the estimate,
  which buffers such nets, meets the clock. A registered copy of the addresses
  per group of columns, formed a cycle ahead, would remove it.
- ``svl_cpr``: the product ``(m+1)*f`` of the lane base (-65 ps), the
  integral sum through the compares and the weighted lane terms (-50 ps) and
  the integral step into the ramp frequency copies (-10 ps). The rotation,
  which missed by 159 ps, now has 500 ps to spare.

``svl_foe`` now meets the clock with 14 ps to spare, on the update of the
difference between the window angle and the smoothed estimate. The estimate
update itself, which missed by 95 ps, and the differential products (-89 ps)
are no longer among the worst ends.

``svl_cd`` now meets the clock, on an FFT rotation. ``svl_fe`` meets it with
36 ps to spare on a path from the configuration port into the fractional
deskew products. Inside ``svl_top`` the configuration leaves a register, so
that path has more margin there.

Pilot and demapper at P = 96
----------------------------

.. list-table::
   :header-rows: 1

   * - module
     - P
     - corner
     - cells (registers)
     - report slack
     - estimate slack
     - worst path
     - target
   * - ``svl_pilot``
     - 96
     - SS, RVT
     - 196,429 (47,059)
     - -171 ps
     - +38 ps
     - ``g_pol[1].u_lock.state_q[0]`` to ``g_pol[1].u_lock.window_count_q[2]``
     - ``make synth-unit UNIT=svl_pilot P=96``
   * - ``svl_demap``
     - 96
     - SS, RVT
     - 552,551 (53,595)
     - -96 ps
     - +23 ps
     - ``g_noise[1].u_noise.sig_part_q[30]`` to ``g_noise[1].u_noise.sig_mean_q[23]``
     - ``make synth-unit UNIT=svl_demap P=96``

Both miss. The pilot lock state machine handles up to three pilots of a block
in one cycle at P = 96, each behind the lane arithmetic and a 96-way select.
In the demapper the
noise and signal means are scaled by 683/65536 at P = 96, and the product ends
in a carry chain of about 40 bits.

Not run
-------

The following were not run, so no figure here stands for them.

- ``make synth`` for the whole design, at either build. The units alone take
  7.4 million cells at P = 32, ``svl_eq`` and ``svl_cd`` each took 14 to 17
  minutes and about 7 to 9 GB, and the machine's 24 GB are shared, so the
  whole design fits neither the memory nor the time at hand. The units and
  the glue above stand for it.
- Units at P = 96, except ``svl_cpr``, ``svl_cpr_loop``, ``svl_pilot`` and
  ``svl_demap``. ``svl_cpr_loop`` alone was not run on ``3cf90e2``, and
  ``svl_foe`` was not run at P = 96.
- Hold timing, the fast corner, layout and the equivalence check of the
  netlists. Synthesis times setup only, and ``make pnr`` is not built yet.

The units keep changing, so each figure belongs to its own run. The P = 96
figures in this document come from earlier runs by the owners of those units.
