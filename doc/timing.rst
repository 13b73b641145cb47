Synthesis and timing
====================

The design is synthesized unit by unit and added up, at the slow
ASAP7 corner (SS libraries, RVT cells) against the one 320 MHz clock on
``clk_i``. Layout has not been run, so every figure here comes from synthesis
and its own timing.

.. list-table:: Make targets
   :header-rows: 1

   * - target
     - what it synthesizes
   * - ``make synth-unit UNIT=<module> P=<n>``
     - one module alone, with ``P`` as its parameter
   * - ``make synth-glue P=<n>``
     - ``svl_top`` with every unit a black box, that is the glue between the
       units
   * - ``make synth P=<n>``
     - the whole design bottom-up, row by row of ``syn/hierarchy.tsv``, then
       the table of units and total
   * - ``make synth-part P=<n> RUN=<row>``
     - one row of ``syn/hierarchy.tsv``

Each run writes its netlist and reports to ``$(BUILD)/synth/<module>_P<n>/``
(``$(BUILD)/synth/P<n>/<row>/`` for the rows of the plan) and prints a
summary of cells, worst setup slack and the worst path.

Constraints
-----------

The constraints of a unit and of the top are in ``syn/svl.sdc``.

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

A sub-module that the bottom-up build runs alone takes ``syn/svl_part.sdc``
instead. Its ports meet registers or macro outputs inside its unit, so every
port has a delay of 250 ps, which covers the macros' read time of 218 ps. The
run of the unit itself treats its boxed sub-modules as the synthesis tool
does for a box without a timing model, with outputs valid at 0.4 and inputs
due at 0.6 of the period. A path that crosses a box is therefore timed in two
parts against these estimates, and a path from a port of a sub-module that
fans out widely is pessimistic, because the port cannot be copied the way a
register can.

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

The wrapper takes its write and read addresses one cycle ahead
(``next_waddr_i``, ``next_raddr_i``) and registers them, so the address pins
of the macros are driven straight from registers. There is one copy of each
address register per group of four columns, kept apart in synthesis by an
attribute, so a copy drives at most four macros. The copies are reset to 0.
Enables and write data are taken in the cycle of the access, and read data
leave one cycle after it, as before. Both users pass the next value of their
address counters.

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

Equalizer delay line and filter product
---------------------------------------

Three changes close ``svl_eq`` at P = 32 without a change of ``LAT_EQ``.

- The write and read address registers of the delay line drove the address
  pins of all 39 macros (-2289 ps). The RAM wrapper now takes its addresses a
  cycle ahead and holds one copy per four columns (see Memories), so a copy
  drives four macros.
- The complex product of the filter summed two products and rounded them in
  one cycle. The shared partial product ``xr * (hr + hi)`` now has a register
  stage of its own, and the taps and pre-added samples follow it by one
  register, so a block still meets one tap set. The filter takes one cycle
  more and the output delay one less, so the output latency and the tap-update
  loop are unchanged.
- The two filters of a butterfly output register the same input window.
  Their copies are kept apart in synthesis by an attribute, so each copy
  drives the multipliers of one filter only.

The address copies alone gave -132 ps (``make synth-unit UNIT=svl_eq P=32``),
on the filter product from a window register that fed the multipliers of both
filters. The filter stage and the separate window copies add 63,813 registers
at P = 32. That form met the clock with 81 ps to spare, on the tap update of
the adaptation (``u_adapt.pend_q`` to ``u_adapt.tap_q[1050]``, ``8a68995``).

The changes made for the large build (see Equalizer at P = 96) hold at P = 32
too, where the filters run in two lane groups per output. The unit now meets
the clock with 203 ps to spare, on a tap register into the second product of
a filter, and has 2,992,777 cells (343,212 registers) against 2,542,838
(248,456) before. The run took 9.9 GB.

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

Carrier recovery with the frequency aid
---------------------------------------

The frequency aid, the frequency limit, the lane ramp from the frequency
copies and the per-group copies of Kp changed the worst paths of
``svl_cpr``. The whole unit was run at P = 32 three times, one run at a time
with four threads, and the loop alone at P = 96.

.. list-table::
   :header-rows: 1

   * - source
     - module and build
     - cells (registers)
     - report slack
     - estimate slack
     - worst path
     - target
   * - ``56e76bf``
     - ``svl_cpr``, P = 32
     - 1,004,905 (220,346)
     - -311 ps
     - +16 ps
     - ``g_pol[0].u_dpll.u_loop.step_left_q[7]`` to ``g_pol[0].u_dpll.u_loop.step_q[38]``
     - ``make synth-unit UNIT=svl_cpr P=32``
   * - ``5eb5e00``
     - ``svl_cpr``, P = 32
     - 994,469 (219,239)
     - -215 ps
     - +65 ps
     - ``g_pol[0].u_dpll.u_loop.psi_q[31]`` to ``g_pol[0].u_dpll.u_loop.dsum_q[47]``
     - ``make synth-unit UNIT=svl_cpr P=32``
   * - ``7c4eae8``
     - ``svl_cpr``, P = 32
     - 1,010,254 (219,426)
     - -327 ps
     - +11 ps
     - ``g_pol[0].u_dpll.u_loop.g_ramp[3].freq_copy_q[2]`` to ``g_pol[0].u_dpll.ramp_old_q[1279]``
     - ``make synth-unit UNIT=svl_cpr P=32``
   * - ``ed144e2``
     - ``svl_cpr_loop``, P = 96
     - 29,251 (5,447)
     - -158 ps
     - +16 ps
     - ``step_l2_q[3]`` to ``psi_q[39]``
     - ``make synth-unit UNIT=svl_cpr_loop P=96``
   * - ``da98f72``
     - ``svl_cpr_aid``, P = 96
     - 7,432 (1,622)
     - -97 ps
     - +29 ps
     - ``tag_i[2914]`` to ``hold_q``
     - ``make synth-unit UNIT=svl_cpr_aid P=96``

``56e76bf`` saturated the frequency exactly. The clamp compared the new
frequency after the integral step and chose among three differences for the
ramp correction, so the step shifter, a three-operand add, the compare and a
40-bit select lay in one cycle (-311 ps). ``5eb5e00`` replaced the clamp by
the drop rule of the specification, which reads only the top bits of the
stored frequency, and gave every lane group four-bit copies of Kp. Its
worst ends at P = 32 are

- the integral sum through the compares and the weighted lane terms
  (``dsum_q``, -215 ps, against -50 ps on ``3cf90e2``),
- the lane product ``m * f(b-1)`` from the frequency copies
  (``ramp_old_q``, -154 ps),
- the lane product with the newest step and aid (``ramp_q``, -126 ps),
- and the integral step into the ramp frequency copies (``ramp_freq_q``,
  -115 ps).

``7c4eae8`` put the lane products, the frequency adds and the integral sum on
explicit carry-save trees and cut every Kp shift register of the loop to four
bits. Synthesis closed the lane product trees with ripple adders (about 38 ps
a bit over 40 bits), and the unit fell to -327 ps, so the change was
reverted in ``ed144e2``. The unit kept the form of ``5eb5e00``
(-215 ps at P = 32) until the integral pair below.

At P = 96 the loop alone misses by 158 ps, from the integral step select
through the limit and the phase sum, and by 118 ps into the ramp frequency
copies. The aid alone misses by 97 ps from a configuration field of its
tag input through the gate to the no-lock hold. Run alone, that input carries
the input delay of a port (625 ps), while in the unit the tag leaves a
pipeline register. All 20 worst ends of that run start at the same input,
and in the whole unit at P = 32 no path of ``svl_cpr_aid`` is among the 20
worst ends. The whole unit at P = 96 with the aid (``make synth-unit UNIT=svl_cpr P=96``)
was stopped by the system for lack of memory on the shared machine, so the
unit has no P = 96 figure with the aid.

Carrier recovery with the integral pair
---------------------------------------

The DPLL now registers its integral sum as a carry-save pair, and the cycle
after the loop cycle aligns the pair and takes both halves as operands (see
"Integral path by cycle" in ``doc/units/svl_cpr.rst``). The loop phase and
frequency carry 47 + M fraction bits, so the loop phase is 68 bits wide at
P = 32 and 70 at P = 96, and the frequency and the pair are 79 bits. The lane
ramp ``m * u(b)`` is a carry-save pair per lane in the loop cycle and one add
in the next cycle. ``LAT_CPR`` and ``LAT_CPR_ERR`` are unchanged.

The first run of the whole unit on this form (``c2efcfa``) met the clock by
the estimate (-6 ps) and missed it by 317 ps in the report. Synthesis builds
for the clock by its own estimate of the layout and gives all spare time to
area, so adds with time to spare become long carry chains, and the report,
which charges every net by its fan-out, times such chains late. The worst
path ran from the frequency through a carry chain of some 50 full adders into
``psi_q``, and the second worst was the lane ramp add, a 68-bit add alone in
its cycle (-238 ps). The loop alone at P = 32 on ``fb1c673`` gave -164 ps
built for the clock and +225 ps built for 2,800 ps, with the same cell count.

The carrier recovery is therefore built for a period of 2,750 ps
(``SYNTH_PERIOD=2750``) and still timed against the clock of 3,125 ps. The
option only shortens the period that synthesis aims at. The constraints and
the reports are those of every other unit. Every row below was built that
way, except the first.

.. list-table::
   :header-rows: 1

   * - source
     - module and build
     - cells (registers)
     - report slack
     - estimate slack
     - worst path
     - target
   * - ``c2efcfa``
     - ``svl_cpr``, P = 32, built for the clock
     - 1,040,981 (229,437)
     - -317 ps
     - -6 ps
     - ``g_pol[1].u_dpll.u_loop.freq_q[387]`` to ``g_pol[1].u_dpll.u_loop.psi_q[67]``
     - ``make synth-unit UNIT=svl_cpr P=32``
   * - ``fb1c673``
     - ``svl_cpr``, P = 32
     - 1,048,442 (230,096)
     - +152 ps
     - +1 ps
     - ``g_pol[1].u_dpll.u_loop.align_q[180]`` to ``g_pol[1].u_dpll.u_loop.eps_threshold_q[13]``
     - ``make synth-unit UNIT=svl_cpr P=32 SYNTH_PERIOD=2750``
   * - ``fb1c673``
     - ``svl_cpr_dpll``, P = 32, netlist for layout
     - 106,213 (18,276)
     - +180 ps
     - 0 ps
     - ``u_loop.psi_q[59]`` to ``u_loop.psi_q[67]``
     - ``make pnr-synth UNIT=svl_cpr_dpll P=32 SYNTH_PERIOD=2750``
   * - ``fb1c673``
     - ``svl_cpr_dpll``, P = 96
     - 318,881 (54,708)
     - +90 ps
     - +8 ps
     - ``u_loop.psi_q[61]`` to ``u_loop.taken_sum_q[31]``
     - ``make synth-part P=96 RUN=svl_cpr.dpll SYNTH_PERIOD=2750``
   * - ``fb1c673``
     - ``svl_cpr``, P = 96, V&V, DPLL and rotation as black boxes
     - 513,761 (147,254)
     - +399 ps
     - +144 ps
     - ``g_pol[0].g_polar[82].u_polar.stage_q[273]`` to ``g_pol[0].g_polar[82].u_polar.stage_q[307]``
     - ``make synth-part P=96 RUN=svl_cpr SYNTH_PERIOD=2750``
   * - ``fb1c673``
     - ``svl_cpr_loop``, P = 96
     - 97,227 (20,180)
     - +239 ps
     - +138 ps
     - ``psi_q[54]`` to ``taken_sum_q[27]``
     - ``make synth-unit UNIT=svl_cpr_loop P=96 SYNTH_PERIOD=2750``

The estimate slack of a run built for 2,750 ps is taken at that period, so
it is not comparable with the report slack at the clock.

Built for 2,750 ps the whole unit at P = 32 meets the clock with 152 ps to
spare, for 0.7 % more cells and 0.6 % more area than the run built for the
clock. Its worst paths are the aligned integral step into the next
block-start phase (``psi_q`` and its copy ``eps_threshold_q``) and the
integral sum into the pair that the next block takes (``taken_sum_q``,
+175 ps). The lane ramp adds are no longer among the 20 worst ends.

At P = 96 the whole unit was not run, because it ran out of memory before on
the shared machine. One polarization's ``svl_cpr_dpll`` (loop, prefix, aid
and ramp) ran whole with the constraints of a sub-module, whose ports stand
for the pipeline registers of the tags, and the unit ran with its V&V, DPLL
and rotation as black boxes. ``svl_cpr_vv`` and ``svl_cpr_rotate`` were not
run at P = 96 on this source. The bottom-up build has since run all four rows
of the unit on a later source (see Whole design at P = 96).

One polarization's ``svl_cpr_dpll`` at P = 32 was laid out from the netlist
of the table (``make pnr-unit UNIT=svl_cpr_dpll P=32 SYNTH_PERIOD=2750``) with
the layout constraints of every unit, whose clock is 3,125 ps. It passes the
checks of ``doc/layout.rst``: 122,196 logic cells on a die of 188.4 um
square, setup slack +463.7 ps at WC and +1562.7 ps at BC, hold slack
+43.3 ps at WC and +18.2 ps at BC, no DRC violation and no unrouted net. The
routed netlist is proved equal to its RTL (``make pnr-equiv UNIT=svl_cpr_dpll
P=32``, exit 0).

Whole design at P = 96
----------------------

The large build does not fit one synthesis run on a 24 GB machine, so
``make synth P=96`` builds it bottom-up from ``syn/hierarchy.tsv``. Most
units run whole. ``svl_cd``, ``svl_eq`` and ``svl_cpr`` run by their largest
sub-modules: each unique sub-module is synthesized once with the parameters
of its instance and counted once per instance, and the unit itself runs with
those sub-modules as black boxes. The glue is ``svl_top`` with every unit a
black box, which leaves the reset synchronizer and the wiring between the
units. Every run uses four threads, one at a time, and no run takes more than
about 6 GB.

A row runs again when its line of the plan, the folder of its module, the
shared sources (``rtl/svl_pkg.sv`` and ``rtl/common``) or the constraints
change. The glue depends on every source. ``SYNTH_ELSEWHERE`` names units that
are synthesized in another build: their rows are skipped, and the table lists
them without adding them to the total.

A row can name its own build period in a seventh field of the plan, which
``make synth`` passes to synthesis as ``SYNTH_PERIOD`` does. The rows of
``svl_cpr`` are built for 2,750 ps in both builds, because built for the clock
synthesis leaves long ripple chains in that unit, which its own report then
times late (see Carrier recovery with the integral pair). The clock and the
constraints are unchanged, so every report still times against 3,125 ps.

.. list-table::
   :header-rows: 1

   * - unit
     - form
   * - ``svl_cd``
     - ``svl_fft`` (forward and inverse, two of each) and ``svl_fft_bfp``
       (two), and the unit with those boxed, so the coefficient products are
       timed in place
   * - ``svl_eq``
     - ``svl_eq_fir`` (one lane group of 16 symbols, twelve instances),
       ``svl_eq_grad`` (two), ``svl_eq_stat``, and the unit with those boxed
   * - ``svl_cpr``
     - ``svl_cpr_vv``, ``svl_cpr_dpll`` and ``svl_cpr_rotate`` (two each), and
       the unit with those boxed, all built for 2,750 ps
   * - every other unit and the glue
     - whole

The rows of ``svl_cpr``, ``svl_regs`` and the glue were run on ``689db18``
with ``make synth P=96``. Every other row was run with
``make synth P=96 SYNTH_ELSEWHERE=svl_cpr`` on ``807081d``, and ``svl_demap``
on ``e1f9d79``. We did not run those rows again, because their sources differ
from ``689db18`` only in ``rtl/svl_pkg.sv``, where the configuration of the
carrier recovery gained the fields of the aid's reopen gate, and only
``svl_cpr``, ``svl_regs`` and ``svl_top`` read that type. Note that
``make synth`` runs a row again whenever the shared sources are newer than its
run, so in a new build folder every row runs again. Area is the cell area in square
micrometres.

.. list-table:: Units at P = 96
   :header-rows: 1

   * - unit
     - cells (registers)
     - macros
     - area
     - report slack
     - estimate slack
     - worst path
     - target
   * - ``svl_fe``
     - 1,460,148 (146,809)
     - 0
     - 214,583
     - +266 ps
     - +20 ps
     - ``cfg_i[217]`` to ``g_frac[3].u_frac.early_q[3262]``
     - ``make synth-part P=96 RUN=svl_fe``
   * - ``svl_cd``
     - 5,273,888 (989,576)
     - 0
     - 800,141
     - +116 ps
     - +303 ps
     - ``g_section[1].u_section.bfly_q[1386]`` to ``g_section[1].u_section.g_rotate.prod_q[5199]`` (in ``svl_cd.ifft``)
     - ``make synth P=96``
   * - ``svl_interp``
     - 1,249,225 (194,304)
     - 0
     - 198,568
     - +45 ps
     - +34 ps
     - ``g_out[149].u_yi.mu2_q[2]`` to ``g_out[149].u_xi.v1_q[14]``
     - ``make synth-part P=96 RUN=svl_interp``
   * - ``svl_ebuf``
     - 154,026 (23,143)
     - 0
     - 19,703
     - +485 ps
     - +193 ps
     - ``side_i[1]`` to ``wr_q[47]``
     - ``make synth-part P=96 RUN=svl_ebuf``
   * - ``svl_tloop``
     - 417,879 (53,435)
     - 0
     - 61,447
     - +80 ps
     - +248 ps
     - ``u_est.prod_ri_q[4]`` to ``u_est.acc_im_q[39]``
     - ``make synth-part P=96 RUN=svl_tloop``
   * - ``svl_eq``
     - 8,578,261 (957,776)
     - 103
     - 1,290,929
     - +29 ps
     - +130 ps
     - ``x_b2_q[2781]`` to ``prod_re_q[5509]`` (in ``svl_eq.fir``)
     - ``make synth P=96``
   * - ``svl_foe``
     - 1,047,759 (100,070)
     - 0
     - 146,172
     - +45 ps
     - +27 ps
     - ``u_phase_pipe.g_regs.stage_q[21]`` to ``u_rot.trig_q[991]``
     - ``make synth-part P=96 RUN=svl_foe``
   * - ``svl_cpr``
     - 3,090,619 (668,294)
     - 0
     - 491,198
     - +132 ps
     - +23 ps
     - ``square_q[1821]`` to ``fourth_prod_q[5681]`` (in ``svl_cpr.vv``)
     - ``make synth P=96``
   * - ``svl_pilot``
     - 239,623 (63,736)
     - 0
     - 37,411
     - +70 ps
     - +63 ps
     - ``g_pol[1].u_search.found_off_o[0]`` to ``g_pol[1].u_lock.window_count_q[5]``
     - ``make synth-part P=96 RUN=svl_pilot``
   * - ``svl_demap``
     - 546,664 (53,873)
     - 105
     - 85,941
     - +26 ps
     - +106 ps
     - ``g_noise[1].u_noise.shift_c_q[3]`` to ``g_noise[1].u_noise.noise_q[30]``
     - ``make synth-part P=96 RUN=svl_demap``
   * - ``svl_regs``
     - 4,355 (1,150)
     - 0
     - 730
     - +779 ps
     - +696 ps
     - ``paddr_i[11]`` to ``prdata_o[0]``
     - ``make synth-part P=96 RUN=svl_regs``
   * - ``svl_mon``
     - 3,381 (1,068)
     - 0
     - 595
     - +1752 ps
     - +1623 ps
     - ``u_snr.diff_q[24]`` to ``u_snr.snr_o[8]``
     - ``make synth-part P=96 RUN=svl_mon``
   * - ``svl_top`` glue
     - 23 (3)
     - 0
     - 2
     - +2984 ps
     - +1 ps
     - ``u_reset_sync.sync_q[0]`` to ``u_reset_sync.sync_q[1]``
     - ``make synth-part P=96 RUN=glue``
   * - total
     - 22,065,851 (3,253,237)
     - 208
     - 3,347,420
     - +26 ps
     -
     -
     - ``make synth P=96``

The large build adds up to 22,065,851 cells (3,253,237 registers), 208
register file macros and 3,347,420 square micrometres. Every row meets the
clock by the report slack. The tightest are ``svl_demap`` (+26 ps) and the
equalizer's filter lane group (+29 ps). The carrier recovery adds 3,090,619
cells, and its tightest row is the V&V (+132 ps). ``svl_regs`` grew by the
reopen register of the aid (4,153 cells before).

``svl_fe``, ``svl_interp``, ``svl_foe`` and ``svl_pilot`` give the same
cell counts and slacks as their earlier runs in this document. ``svl_cd`` is
limited by a rotation of the inverse FFT (+116 ps), and its coefficient
products now meet the clock in place (see Coefficient product in place).

``svl_foe`` missed by 261 ps at first, in the derotation, where the complex
product, the rounding and the saturation of each lane shared a cycle behind
symbol registers with 21 loads (``u_rot.y_q[6385]`` to ``u_rot.y_o[1790]``,
``make synth-unit UNIT=svl_foe P=96`` on ``ad3df92``). Two changes close it
without a change of ``LAT_FOE`` or of any result.

- The four products of the derotation have a register stage of their own,
  and the table lookup moves into the cycle of the phase sum, so the
  derotation keeps its four cycles. This alone gave -66 ps on ``89d8030``
  (``make synth-part P=96 RUN=svl_foe``),
  from the squares ``s1_q`` into the real part of the fourth power
  ``q1_re_q`` in the estimator, behind a register with 25 loads and an
  inverter with 31.
- The squares are held in two copies, one for each part of the fourth power,
  kept apart in synthesis by an attribute. The unit then meets the clock with
  45 ps to spare, on the table lookup of the derotation.

``svl_tloop`` meets the clock with 80 ps to spare, on the spectral-line
estimator as at P = 32. That row predates the change of the acquisition
time-out after a loss of lock, which ``make synth-unit UNIT=svl_tloop P=96``
gives +58.2 ps on the same estimator path (with the unit's own constraints,
so the two figures are not compared one for one). ``svl_ebuf``, ``svl_regs``, ``svl_mon`` and the glue
meet it with wide margins.

.. list-table:: Sub-module and unit runs of the units built by parts, P = 96
   :header-rows: 1

   * - row
     - instances
     - cells (registers)
     - area
     - report slack
     - estimate slack
     - worst path
     - peak memory
     - target
   * - ``svl_cd.fft``
     - 2
     - 885,661 (200,119)
     - 140,474
     - +168 ps
     - +308 ps
     - ``g_section[1].u_section.bfly_q[1386]`` to ``g_section[1].u_section.g_rotate.prod_q[5199]``
     - 3531 MB
     - ``make synth-part P=96 RUN=svl_cd.fft``
   * - ``svl_cd.ifft``
     - 2
     - 800,728 (182,973)
     - 128,788
     - +116 ps
     - +303 ps
     - ``g_section[1].u_section.bfly_q[1386]`` to ``g_section[1].u_section.g_rotate.prod_q[5199]``
     - 3561 MB
     - ``make synth-part P=96 RUN=svl_cd.ifft``
   * - ``svl_cd.bfp``
     - 2
     - 109,556 (17,932)
     - 13,874
     - +1356 ps
     - +868 ps
     - ``shift_q[1]`` to ``data_o[325]``
     - 450 MB
     - ``make synth-part P=96 RUN=svl_cd.bfp``
   * - ``svl_cd``
     - 1
     - 1,681,998 (187,528)
     - 233,870
     - +395 ps
     - +4 ps
     - ``u_coef.g_bin[240].g_copy[1].copy_q[11]`` to ``g_pol[0].u_cmul.hi_q[23110]``
     - 6061 MB
     - ``make synth-part P=96 RUN=svl_cd``
   * - ``svl_eq.fir``
     - 12
     - 567,568 (57,060)
     - 83,445
     - +29 ps
     - +130 ps
     - ``x_b2_q[2781]`` to ``prod_re_q[5509]``
     - 2631 MB
     - ``make synth-part P=96 RUN=svl_eq.fir``
   * - ``svl_eq.grad``
     - 2
     - 783,892 (108,072)
     - 117,034
     - +513 ps
     - +666 ps
     - ``slice_a_q[7553]`` to ``prod_a_im_q[7390]``
     - 3030 MB
     - ``make synth-part P=96 RUN=svl_eq.grad``
   * - ``svl_eq.stat``
     - 1
     - 29,501 (5,717)
     - 4,420
     - +999 ps
     - +1303 ps
     - ``x_i[158]`` to ``sq_re_q[159]``
     - 254 MB
     - ``make synth-part P=96 RUN=svl_eq.stat``
   * - ``svl_eq``
     - 1
     - 170,160 (51,195)
     - 51,105
     - +406 ps
     - +4 ps
     - ``u_adapt.shift_q[0]`` to ``u_adapt.step_q[1439]``
     - 1014 MB
     - ``make synth-part P=96 RUN=svl_eq``
   * - ``svl_cpr.vv``
     - 2
     - 605,914 (129,066)
     - 97,873
     - +132 ps
     - +23 ps
     - ``square_q[1821]`` to ``fourth_prod_q[5681]``
     - 2759 MB
     - ``make synth-part P=96 RUN=svl_cpr.vv``
   * - ``svl_cpr.dpll``
     - 2
     - 322,389 (54,734)
     - 47,180
     - +138 ps
     - +26 ps
     - ``u_loop.align_q[501]`` to ``u_loop.psi_q[69]``
     - 1705 MB
     - ``make synth-part P=96 RUN=svl_cpr.dpll``
   * - ``svl_cpr.rotate``
     - 2
     - 360,126 (76,720)
     - 56,810
     - +528 ps
     - +9 ps
     - ``trig_i[2326]`` to ``rot_prod_q[8657]``
     - 1905 MB
     - ``make synth-part P=96 RUN=svl_cpr.rotate``
   * - ``svl_cpr``
     - 1
     - 513,761 (147,254)
     - 87,471
     - +399 ps
     - +144 ps
     - ``g_pol[0].g_polar[82].u_polar.stage_q[273]`` to ``g_pol[0].g_polar[82].u_polar.stage_q[307]``
     - 2635 MB
     - ``make synth-part P=96 RUN=svl_cpr``

The four rows of ``svl_cpr`` are built for 2,750 ps, so their estimate slack
is taken at that period and is not comparable with the report slack. Every
row meets the clock by the report. The DPLL's worst path is the aligned
integral step into the next block-start phase, as at P = 32, with 138 ps to
spare against 90 ps on ``fb1c673`` before the changes to the aid's gate. The
V&V is limited by the fourth power of the symbols, and the rotation by a path
from its table input, whose port stands for the register of the lane phase
stage. The unit with these boxed gives the same figures as on ``fb1c673``,
because ``svl_cpr.sv`` has not changed since. Its worst path lies in the
CORDIC that takes the angle of one lane's symbol.

Equalizer at P = 96
-------------------

On ``23ceadb`` three paths of ``svl_eq`` missed at P = 96: the filter product
(-438 ps, ``re_b_q`` to ``k1_q`` in ``svl_eq_fir``), the gradient product
(-291 ps, ``slice_a_q`` to ``prod_a_re_q``) and the tap update (-61 ps,
``u_adapt.pend_q`` to ``u_adapt.tap_q``). All three now meet the clock.
``LAT_EQ``, the timing of the tap update against the error and every result
are unchanged.

The products missed for the same reason. One register fed the same operand to
several multipliers, and in the netlist the worst path ran through nets of 20
to 70 loads and then a ripple carry chain. The report slack times such nets by
their fan-out, while the estimate slack expects them to be buffered in layout,
and the estimates of these runs were positive. A register copy for every
multiplier removes these nets, as the window copies per filter did at
P = 32.

The filter product took four steps. Each was run with
``make synth-part P=96 RUN=svl_eq.fir``, and only the last was committed.

.. list-table::
   :header-rows: 1

   * - form
     - cells (registers) of one run
     - report slack
     - worst path
   * - lane groups of 16 symbols, each with its own window slice and taps
     - 507,905 (45,690)
     - -450 ps
     - ``re_b_q[381]`` to ``k1_q[11014]``
   * - and a copy of the real part for every shared partial product
     - 529,668 (49,590)
     - -297 ps
     - ``pre_a2_q[100]`` to ``prod_re_q[208]``
   * - and a copy of the pre-added sample for every product
     - 575,626 (58,170)
     - -51 ps
     - ``pre_b2_q[1970]`` to ``prod_re_q[3419]``
   * - products ``k = hr * (xr + xi) + 128``, ``k - xi * (hr + hi)`` and
       ``k + xr * (hi - hr)``, with the same copies
     - 567,568 (57,060)
     - +29 ps
     - ``x_b2_q[2781]`` to ``prod_re_q[5509]``

The lane groups alone did not help, so the fan-out of the tap registers was
not the cause, but they bring one filter run down from 10.9 GB to 2.6 GB. With
a copy of the real part per product the shared partial products met the clock
with 211 ps to spare, and the worst path moved to the second product, whose
pre-added sample fed up to eight multipliers. With that sample copied too, the
second stage still multiplied a 16-bit tap by an 11-bit sample sum and added
``k1`` in one cycle. The last form exchanges the two kinds of product between
the stages. The second stage now multiplies a 10-bit sample by a 17-bit tap
sum, as the first stage did before, and the rounding constant moves into
``k``. The shared partial products have 138 ps to spare in that form.

The gradient product took two steps (``make synth-part P=96 RUN=svl_eq.grad``).

- The two real products of each part are registered apart, and the adder tree
  adds them, with ``-e.re`` formed in the error register. The tree still has
  three stages (48 terms at P = 96, 16 at P = 32), so the gradient keeps its
  latency. This alone gave -274 ps (``slice_a_q[1993]`` to
  ``prod_a_im_q[12493]``, 709,593 cells), because each selected sample still
  fed the products of both parts.
- The selected samples are held once for each part and the error once per
  filter. This gave the row in the table above.

The tap update took two steps (``make synth-part P=96 RUN=svl_eq``).

- The base of a new tap set, the parked set or the one in force, is registered
  in the cycle before the step is ready (``base_q``), so ``pend_q`` no longer
  selects the base of every tap adder. No load or release can change the base
  in that cycle, and an assertion checks that it matches. This alone gave
  -56 ps, now on the adder itself (``u_adapt.base_q[720]`` to
  ``u_adapt.tap_q[1204]``): a 29-bit ripple add, the saturation and the
  negation of the Y seed in one cycle.
- A step of more than 18 bits saturates any tap, so the adder takes the low
  18 bits of the step and the saturation decides the rest. This gave the row
  in the table above.

The unit has not been run whole at P = 96, which would take about three times
the 9.9 GB of the small build. Its P = 96 figures are therefore the
sub-module runs and the run of the unit with them boxed, whose ports carry
the estimated delays described under Constraints. At P = 32 the whole unit,
built from the same lane groups, meets the clock with 203 ps to spare
(``make synth-unit UNIT=svl_eq P=32``).

The copies cost area. On ``23ceadb`` the unit had 7,348,679 cells (664,860
registers) and 1,161,377 square micrometres at P = 96. It now has
8,578,261 cells (957,776 registers) and 1,290,929 square micrometres.
Most of the registers are the copies per product in the filters and the
separate products of the gradient.

Coefficient product in place
----------------------------

The -397 ps of ``svl_cd.cmul`` came from the run of ``svl_cd_cmul`` alone,
where the data port stood for the output register of the forward FFT and
drove 25 loads that cannot be copied. ``svl_cd`` now runs with its
coefficient products inside, and only the FFTs and the block floating point
step after the products are boxed. The unit then meets the clock with 395 ps
to spare, on a coefficient copy into a high-byte product, and the
``svl_cd.cmul`` row has left the plan. The RTL of ``svl_cd`` is unchanged.
Note that the paths from the boxed FFTs into the products start at the tool's
guess of 0.4 of the period, and none of them is among the 20 worst ends.

Leaky averages of the demapper
------------------------------

The bottom-up build first ran ``svl_demap`` on the RTL of ``784763d``, which
had given +33 ps, and it missed by 30 ps (``g_noise[1].u_noise.signal_q[1]``
to ``signal_q[27]``, ``make synth-part P=96 RUN=svl_demap``). The leaky
average ``a + ((m - a) >>> s)`` of the noise estimator updates in one cycle
with every valid block, and synthesis built the subtract and the add as two
ripple chains with the shifter between them.

- The update was written as ``a - (a >> s) + (m >> s) - borrow``, with the
  borrow set when the low ``s`` bits of ``m`` are below those of ``a``. This
  gave -76 ps, because the compare for the borrow now came first, behind
  ``shift_c_q`` with 113 loads, and fed the carry into the chain.
- Both sums, with and without the borrow, are now formed and the borrow only
  selects one, and the symbol power average has its own copy of the shift.
  The demapper then meets the clock with 26 ps to spare, still on the noise
  average (``shift_c_q[3]`` to ``noise_q[30]``).

The results are unchanged. At P = 32 the unit still meets the clock, but with
2 ps to spare against 43 ps on ``1299b80``, on the same path
(``g_noise[0].u_noise.shift_c_q[2]`` to ``noise_q[30]``,
``make synth-unit UNIT=svl_demap P=32``). The first form had given +216 ps
there. Synthesis builds these chains differently from run to run, so the
margin of this loop at either build is small.

Carrier recovery at P = 96
--------------------------

Before the frequency aid, ``svl_cpr`` was synthesized whole at P = 96, so the
single-cycle proportional loop is timed in place with its tags leaving pipeline registers. Each row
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
therefore reverted, and ``3cf90e2`` stayed the best of these runs (-95 ps at
P = 96, -65 ps at P = 32) until the frequency aid was added. The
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
same source (``3be2be2``), except the rows that name their own. A run writes
its own netlist, so the figures hold for that run only.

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
   * - ``svl_tloop`` (``32f3c60``, time-out after a loss of lock)
     - 151,992 (21,545)
     - +113.5 ps
     - +244.9 ps
     - the spectral-line estimator, as before
     - ``make synth-unit UNIT=svl_tloop P=32``
   * - ``svl_eq`` (``807081d``)
     - 2,992,777 (343,212), 39 macros
     - +203 ps
     - +78 ps
     - ``g_fir[0].u_fir_y.tap_a2_q[490]`` to ``g_fir[0].u_fir_y.prod_im_q[854]``
     - ``make synth-unit UNIT=svl_eq P=32``
   * - ``svl_foe`` (``b21abd3``)
     - 324,237 (27,637)
     - +14 ps
     - +1 ps
     - ``side1_q[4]`` to ``u_est.diff_q[31]``
     - ``make synth-unit UNIT=svl_foe P=32``
   * - ``svl_cpr`` (``fb1c673``, built for 2,750 ps)
     - 1,048,442 (230,096)
     - +152 ps
     - +1 ps
     - ``g_pol[1].u_dpll.u_loop.align_q[180]`` to ``g_pol[1].u_dpll.u_loop.eps_threshold_q[13]``
     - ``make synth-unit UNIT=svl_cpr P=32 SYNTH_PERIOD=2750``
   * - ``svl_pilot`` (``8b67b09``)
     - 101,362 (36,868)
     - +308 ps
     - +419 ps
     - ``g_pol[1].u_search.pair_run_q[207]`` to ``g_pol[1].u_search.found_o``
     - ``make synth-unit UNIT=svl_pilot P=32``
   * - ``svl_demap`` (``e1f9d79``)
     - 184,327 (18,756), 35 macros
     - +2 ps
     - +54 ps
     - ``g_noise[0].u_noise.shift_c_q[2]`` to ``g_noise[0].u_noise.noise_q[30]``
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

The units and the glue add up to 8,049,926 cells, 1,274,941 of them
registers, and 74 register file macros. This is the figure we give for the
whole small build, because ``make synth P=32`` was not run (see below).

No unit misses the clock by the report slack. ``svl_cpr`` meets it built for
a period of 2,750 ps and misses it by 317 ps built for the clock, see
Carrier recovery with the integral pair.

``svl_foe`` now meets the clock with 14 ps to spare, on the update of the
difference between the window angle and the smoothed estimate. The estimate
update itself, which missed by 95 ps, and the differential products (-89 ps)
are no longer among the worst ends.

``svl_cd`` now meets the clock, on an FFT rotation. ``svl_fe`` meets it with
36 ps to spare on a path from the configuration port into the fractional
deskew products. Inside ``svl_top`` the configuration leaves a register, so
that path has more margin there.

The front end and the timing loop were run again at P = 32 on ``bba268d``,
after the block sums of both units moved their valid and tag pipelines into
the adder tree and the centroid integrator of the timing loop gained its leak.
The front end row above is that run, and so is the timing loop row.

Both still meet the clock. The front end gives the same cell and register
count as before, as expected for a change that only moves registers between
modules. The worst path of the timing loop is still in the spectral-line
estimator, and the centroid integrator with its leak is not among the 20
worst ends.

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
     - 239,623 (63,736)
     - +70 ps
     - +63 ps
     - ``g_pol[1].u_search.found_off_o[0]`` to ``g_pol[1].u_lock.window_count_q[5]``
     - ``make synth-unit UNIT=svl_pilot P=96``
   * - ``svl_demap``
     - 96
     - SS, RVT
     - 545,687 (53,595)
     - +33 ps
     - +43 ps
     - ``g_noise[1].u_noise.noise_q[1]`` to ``g_noise[1].u_noise.noise_q[30]``
     - ``make synth-unit UNIT=svl_demap P=96``

Both meet the clock. The pilot figure is from ``8b67b09`` and the demapper
figure from ``784763d``. Run again in the bottom-up build on the same
demapper RTL, the demapper missed by 30 ps in the leaky average (see Leaky
averages of the demapper).

The lock state machine of ``svl_pilot`` handles up to three pilots of a block
in one cycle at P = 96. It missed by 171 ps while each pilot sat behind the
256-way select of the offset, the lane arithmetic and the updates of the
pilots before it. Two changes in ``svl_pilot_lock`` close it:

- Everything the pilots need from their data is formed ahead of the walk over
  the pilots, for every way the block can go: the derotation checks, the
  expected quadrants for a block that stays in LOCK or enters it at any slot
  and rotation, the loaded windows and the compares of the error window. The
  walk itself then only steers small flags. With this alone the run gave
  -236 ps, because the offset decode (a fan-out of 128 on one net) now led
  into every precomputed term (``off_q[6]`` to ``prbs_q[5]``).
- The held offset is also kept one-hot, so the pilots at that offset come from
  an AND-OR tree. This gave the figure in the table.

In ``svl_demap_noise`` the block mean ``((sum >> 5) * 683) >> 11`` is now one
sum of shifted part terms, with the carry of the dropped low bits, instead of
an adder in front of the constant product. The result is unchanged bit for
bit, and the mean stage now has 92 ps to spare. The worst path moved to the
leaky average.

Front end and interpolator at P = 96
------------------------------------

Both units meet the clock at the large build. ``svl_interp`` was run on
``d5c4327`` and ``svl_fe`` on ``63a84a2``.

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
   * - ``svl_fe``
     - 96
     - SS, RVT
     - 1,460,148 (146,809)
     - +266 ps
     - +20 ps
     - ``cfg_i[217]`` to ``g_frac[3].u_frac.early_q[3262]``
     - ``make synth-unit UNIT=svl_fe P=96``
   * - ``svl_interp``
     - 96
     - SS, RVT
     - 1,249,225 (194,304)
     - +45 ps
     - +34 ps
     - ``g_out[149].u_yi.mu2_q[2]`` to ``g_out[149].u_xi.v1_q[14]``
     - ``make synth-unit UNIT=svl_interp P=96``

As at P = 32, the worst path of ``svl_fe`` starts at the configuration port
and ends in the fractional deskew products, so it has more margin inside
``svl_top``. The worst paths of the interpolator are the Horner steps of the
Farrow sections (fraction times the previous term plus a coefficient, one step
per stage), the same kind of path as at P = 32.

Frequency-domain equalizer filter path and banks
------------------------------------------------

The filter path (``svl_fdeq_filt``) was synthesized alone at P = 32 and the
banks (``svl_fdeq_bank``) alone at both sizes. Both are sub-modules of
``svl_fdeq``, whose bank copies drive the coefficient port of the filter
path, so the runs that count take the constraints of a sub-module
(``syn/svl_part.sdc``). The banks have no P parameter and were run from a
plan row of their own outside ``syn/hierarchy.tsv``, because ``svl_fdeq`` is
not yet in the plan.

.. list-table::
   :header-rows: 1

   * - run
     - constraints
     - cells (registers)
     - report slack
     - estimate slack
     - worst path
   * - ``svl_fdeq_filt`` P = 32, one full product per stage (``d929f6e``)
     - unit
     - 2,470,162 (337,397)
     - -385.8 ps
     - +20.7 ps
     - ``coef_i`` into a product register
   * - ``svl_fdeq_filt`` P = 32, half products (``c5e4ca2``)
     - unit
     - 2,670,052 (433,421)
     - -163.3 ps
     - +21.9 ps
     - ``coef_i`` into a low-byte partial product
   * - ``svl_fdeq_filt`` P = 32, half products (``c5e4ca2``)
     - sub-module
     - 2,688,430 (433,421)
     - +61.8 ps
     - +59.9 ps
     - twiddle product of the first inverse section
   * - ``svl_fdeq_bank`` N = 128 (``c5e4ca2``)
     - sub-module
     - 181,378 (65,537)
     - +1,768.5 ps
     - +1,040.0 ps
     - ``filter_i`` into a bank copy
   * - ``svl_fdeq_bank`` N = 256 (``c5e4ca2``)
     - sub-module
     - 368,604 (131,073)
     - +1,873.8 ps
     - +1,014.4 ps
     - ``start_i`` into a bank copy

The first form took each 16 x 16 bin product in one stage. Besides the port
paths, it missed the clock by 60.8 ps on a register path from the forward
transform into a product. The products are now formed as two half products
and added in the next stage, as in the CD coefficient multiply, and the last
inverse section shares the output stage with the scaling to keep
``LAT_FDEQ``. With the unit constraints the only misses are the paths from
``coef_i``, which sees 625 ps of input delay there and leaves a bank copy
register inside ``svl_fdeq``. The filter path at P = 96 was not run, since
it is about twice the size of the P = 32 run, which took 7 GB and 11 minutes.

Not run
-------

The following were not run, so no figure here stands for them.

- The whole design as one run, at either build. ``svl_eq`` and ``svl_cd``
  alone took 13 to 20 minutes and about 7 to 10 GB at P = 32, so the
  machine's shared 24 GB hold neither build whole. ``make synth`` builds
  them bottom-up instead, and at P = 96 every row has run (see Whole design
  at P = 96). The small build has not been run bottom-up, so its table above
  still comes from the unit runs. Its ``svl_cpr`` row is built for 2,750 ps
  like the unit run that met the clock.
- ``svl_cpr_loop`` alone on ``3cf90e2``.
- ``svl_cpr`` as a whole unit at P = 96, which ran out of memory on the
  shared machine. Its P = 96 figures are those of the bottom-up build, with
  the V&V, DPLL and rotation run alone and the unit with them boxed.
- ``svl_fdeq_filt`` at P = 96.
- ``svl_foe`` at P = 32 after the two changes above. Its row in the small
  build's table is from before them.
- Hold timing and the fast corner in synthesis, which times setup only.
  Some units were laid out and checked at both corners and for equivalence
  with their RTL, with the results in ``doc/layout.rst``.

The units keep changing, so each figure belongs to its own run.
