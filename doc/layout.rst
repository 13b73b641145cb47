Layout and netlist checks
=========================

The small build (P = 32) is laid out block by block on ASAP7 under the stock
OpenROAD flow scripts. Every block starts from its own synthesized netlist
and shares one configuration (``syn/pnr/config.mk``) and one SDC
(``syn/pnr/svl_pnr.sdc``). The routed netlist of each block is then checked
for equivalence with its RTL, and the netlists of the units that drive the
top's control outputs are simulated from an unknown start through reset. The
tools behind each step are named in ``tools/``.

Flow
----

Each step takes the block as ``UNIT=<module> P=<n>`` or as ``RUN=<row>``, a
row of ``syn/pnr/runs.tsv`` that names the module and its parameters. Its
output lies in ``$(BUILD)/pnr/<row>/``.

========================= ============================= =============================
step                      make target                   output
========================= ============================= =============================
synthesis for layout      ``make pnr-synth RUN=<row>``  ``synth/netlist.v``, stages
floorplan to final report ``make pnr-layout RUN=<row>`` ``flow/``
report check              ``make pnr-check RUN=<row>``  pass or fail
equivalence with the RTL  ``make pnr-equiv RUN=<row>``  ``equiv.log``, ``equiv.json``
the four above            ``make pnr-unit RUN=<row>``
every row of the table    ``make pnr``
========================= ============================= =============================

Synthesis for layout uses the script, libraries and constraints of
``make synth-unit``, except that every register keeps the polarity of the RTL
and the inner stages are kept as hints for the equivalence check. The
figures of Synthesis and timing therefore do not apply to these netlists one
for one. ``make pnr`` runs outside CI, one layout at a time on four cores.

Settings
--------

================================ ==============================================
setting                          value
================================ ==============================================
corners                          WC (SS) and BC (FF), RVT, NLDM
register file macros             ``fakeregfile_32x46``, ``_64x64``, ``_128x64``,
                                 halo 2 um
core utilization                 45%, aspect ratio 1, margin 2 um
pins                             one track apart, on M4 and M5
pin-limited die edge             0.01224 um per port plus 2 um
repair targets                   every failing end point, hold margin 5 ps
second hold pass after CTS       no limit on the buffers it adds
================================ ==============================================

- The macros have one Liberty view, which both corners read.
- Pins go one track apart because the ports of most units are several
  thousand bits wide (5,234 for ``svl_ebuf``), and at two tracks the pins
  rather than the cells would set the die.
- Where the ports need a longer die edge than the cells give at 45%,
  ``syn/pnr/pin_floorplan.tcl`` lowers the utilization until the die has
  that edge. This applies to the ``svl_cd`` sections of 2 points (8,971
  ports) and to ``svl_cd_coef`` with four copies (16,464 ports).
- An input that feeds a register directly meets the whole clock insertion
  delay (about 200 ps at WC) against its minimum input delay of 100 ps. The
  flow's own repair stops at a buffer count set by the design size, which
  left ``svl_cd_bfp`` 106.2 ps short on hold at WC.
  ``syn/pnr/hold_repair.tcl`` therefore adds buffers until every hold check
  is met. It changes nothing where the flow's repair already met hold.

Constraints
-----------

- One clock of 3125 ps on ``clk_i``.
- Every input but the clock has an input delay of 625 ps maximum and 100 ps
  minimum, and every output an output delay of 625 ps maximum and 50 ps
  minimum, except the maximum delays of the port pairs that share the period
  across a unit boundary (Synthesis and timing, Unit boundaries).
- ``rst_ni`` is timed like the other inputs, so recovery and removal are
  checked on every asynchronous reset pin once the reset tree is built. In
  synthesis (``syn/svl.sdc``) the reset is a false path, because it is not
  buffered before placement.

There is no other timing exception.

A block passes when every signal net is routed, the detailed router reports
no DRC violation, and the setup and hold slacks are not negative at WC and
BC. ``syn/pnr/signoff.tcl`` writes ``6_signoff.rpt`` with the worst and total
slack per corner and check and the counts of signal and unrouted nets.
``syn/pnr/check_reports.py`` reads it with the router's DRC report and fails
on any miss and on any missing report or section. It also fails on a macro
without a timing model and on a macro supply pin that the power grid does not
reach.

Blocks
------

A unit is laid out whole at P = 32 where one layout fits this machine, which
we take as under 9 GB and about 30 minutes on four cores. Past 40,000 cells
a unit may instead be laid out at a smaller P that its own parameter checks
accept, or by its sub-modules at their small-build parameters. A sub-module
whose copies are identical across lanes, bins or symbols may be laid out with
fewer copies. Synthesis does not run the parameter checks, so each reduced
size was elaborated in the simulator, where a failed check stops the run.

.. list-table::
   :header-rows: 1

   * - unit
     - laid out as
     - reason
   * - ``svl_cpr_loop``, ``svl_interp``, ``svl_ebuf``, ``svl_regs``,
       ``svl_mon``, ``svl_pilot``, ``svl_demap``, ``svl_tloop``
     - whole, P = 32
     - ``svl_interp`` took 70 minutes, but stays whole because the NCO loop
       closes in one clock inside it, as the write rotator does in
       ``svl_ebuf`` and the proportional loop in ``svl_cpr_loop``
   * - ``svl_foe``
     - whole, P = 8
     - 338,501 cells at P = 32. Its lanes differ only in their place in the
       block, so P = 8 keeps every path but the depth of the lane sum
   * - ``svl_fe``
     - ``svl_fe_iq``, ``_agc``, ``_los``, ``_frac``, ``_dc``
     - takes P = 32 or 96 only, and its sub-modules add up to 556,115 cells
   * - ``svl_cd``
     - the transform section in its eight forms and its block floating
       point (rows ``svl_cd_section_*`` and ``svl_cd_bfp_N128``, now the
       shared ``svl_fft_section`` and ``svl_fft_bfp``), ``svl_cd_coef`` with two and four copies, ``svl_cd_cmul`` at N = 32
       and 128
     - takes N = 128 or 256 only, and its forward transform alone is
       437,798 cells. The reduced rows keep every path but the fan-out of
       the shared exponent or of the write data
   * - ``svl_eq``
     - ``svl_eq_grad``, ``svl_eq_stat``, ``svl_eq_adapt``,
       ``svl_eq_centroid``, and ``svl_eq_fir`` at 4 of its 16 symbols
     - ``svl_eq_stat`` needs P of at least 32, and the unit is 2,992,777
       cells. The filter's symbols are identical, so four keep every path
       but the fan-out of the taps
   * - ``svl_cpr``
     - ``svl_cpr_rotate``, ``svl_cpr_vv``, ``svl_cpr_dpll``
     - the V&V window needs P of at least 32, and the unit is about one
       million cells

A layout by sub-modules leaves out the logic of the unit outside them: the
sideband pipelines of every such unit, the input widening and output
reordering of ``svl_cd``, the delay line of ``svl_eq`` and the polar CORDIC
of each lane of ``svl_cpr``.

Results
-------

.. table:: Small build, ``make pnr-unit RUN=<row>`` (or its steps one by one)

   ========================== ========= ======= ======== ======== ======== ======= ======= ==== ======== ==============
   row                        source    cells   die um²  setup WC setup BC hold WC hold BC  DRC unrouted equivalence
   ========================== ========= ======= ======== ======== ======== ======= ======= ==== ======== ==============
   ``svl_cpr_loop_P32``       e2ad887   45,307  12,595   +270.3   +1733.9  +52.2   +27.7   0    0        proved
   ``svl_interp_P32``         d76219f   511,753 152,965  +953.5   +1965.6  +37.5   +11.6   0    0        two steps
   ``svl_ebuf_P32``           ad3df92   48,077  12,958   +1301.6  +1955.2  +53.7   +26.1   0    0        proved
   ``svl_regs_P32``           5a71f30   6,440   2,047    +263.2   +322.0   +57.6   +43.9   0    0        proved
   ``svl_mon_P32``            f88833e   4,853   1,629    +241.1   +309.7   +12.8   +23.9   0    0        proved
   ``svl_pilot_P32``          3349805   147,294 43,807   +899.4   +2049.6  +38.9   +14.6   0    0        proved
   ``svl_demap_P32``          77a7602   245,824 70,367   +725.0   +1750.3  +49.9   +4.6    0    0        proved
   ``svl_tloop_P32``          32f3c60   220,372 53,221   +362.4   +1607.7  +37.9   +15.0   0    0        proved
   ``svl_foe_P8``             8b9afab   107,059 31,684   +481.3   +1795.9  +42.6   +14.5   0    0        proved
   ``svl_fe_iq_P32``          f75e872   126,993 34,827   +663.0   +1636.2  +46.3   +26.1   0    0        proved
   ``svl_fe_agc_P32``         f75e872   73,349  21,818   +586.9   +1596.2  +56.0   +24.4   0    0        proved
   ``svl_fe_los_P32``         f75e872   44,762  13,306   +1350.0  +1959.0  +42.7   +21.6   0    0        proved
   ``svl_fe_frac_P32``        f75e872   43,021  12,717   +944.4   +1758.8  +66.9   +41.4   0    0        proved
   ``svl_fe_dc_P32``          f75e872   5,829   1,782    +1552.3  +2110.5  +43.1   +22.8   0    0        proved
   ``svl_cd_section_f128``    f75e872   142,673 37,661   +1092.5  +1884.6  +44.8   +17.2   0    0        proved
   ``svl_cd_section_f32``     f75e872   135,070 34,392   +1098.0  +1895.7  +39.9   +16.9   0    0        proved
   ``svl_cd_section_f8``      f75e872   101,354 22,741   +1206.7  +1909.4  +32.6   +14.1   0    0        proved
   ``svl_cd_section_f2``      e2ad887   41,964  12,501   +1597.7  +2079.8  +34.3   +46.7   0    0        proved
   ``svl_cd_section_i128``    f75e872   140,484 37,668   +1085.1  +1887.3  +47.8   +14.3   0    0        proved
   ``svl_cd_section_i32``     f75e872   129,618 34,395   +1078.9  +1897.4  +47.6   +15.2   0    0        proved
   ``svl_cd_section_i8``      f75e872   87,010  22,749   +1222.6  +1913.1  +42.3   +16.1   0    0        proved
   ``svl_cd_section_i2``      e2ad887   41,964  12,501   +1597.7  +2079.8  +34.3   +46.7   0    0        proved
   ``svl_cd_bfp_N128``        f75e872   77,224  13,182   +1687.1  +2217.3  +48.4   +36.6   0    0        proved
   ``svl_cd_coef_N128_C2``    5a71f30   64,819  20,140   +255.3   +423.3   +69.2   +46.8   0    0        proved
   ``svl_cd_coef_N128``       5a71f30   91,948  41,422   +211.8   +407.7   +57.7   +36.0   0    0        proved
   ``svl_cd_cmul_N32``        f75e872   97,968  25,214   +816.6   +1705.3  +53.7   +18.1   0    0        proved
   ``svl_cd_cmul_N128``       e2ad887   563,299 98,340   +303.4   +1511.1  +56.6   +19.1   0    0        proved
   ``svl_eq_fir_S4``          807081d   176,024 49,878   +1139.9  +2050.3  +47.9   +23.0   0    0        no answer
   ``svl_eq_grad_P32``        807081d   319,805 90,172   +1260.7  +1983.6  +47.7   +19.6   0    0        proved
   ``svl_eq_stat_P32``        b9150aa   54,190  17,857   +1158.3  +1866.9  +40.1   +14.5   0    0        proved
   ``svl_eq_adapt``           7a2992a   135,903 28,712   +495.7   +1541.0  +58.5   +28.8   0    0        proved
   ``svl_eq_centroid``        807081d   23,668  7,357    +805.5   +1689.7  +49.5   +31.6   0    0        proved
   ``svl_cpr_rotate_P32``     c2efcfa   161,572 45,815   +523.5   +1602.3  +44.2   +13.9   0    0        two steps
   ``svl_cpr_vv_P32``         c2efcfa   264,936 79,053   +537.6   +1581.7  +42.1   +12.4   0    0        no answer
   ``svl_cpr_dpll_P32``       d76219f   121,752 35,589   +510.4   +1856.2  +45.5   +15.7   0    0        no answer
   ========================== ========= ======= ======== ======== ======== ======= ======= ==== ======== ==============

Source is the RTL commit of the layout. Cells are the logic cells after
layout, without taps and fillers. Slacks are the worst slack in picoseconds,
and the total negative slack is 0 in every row. "Two steps" means proved
in two steps (Equivalence). ``svl_cpr_dpll_P32`` is built for 2,750 ps, the
period of its row. Every block meets the pass criteria.

- The second hold pass came after the first layouts. It ran for
  ``svl_cd_bfp``, ``svl_cd_coef``, ``svl_eq_grad``, the sections of 128 and
  8 points, the inverse section of 32 and every row of ``e2ad887``. The
  blocks laid out before it met hold without it and were not laid out again.
  In ``svl_eq_adapt`` it added 23,795 hold buffers after the flow's repair
  stopped at its limit of 19,034, and in ``svl_eq_stat_P32`` it found no
  hold check to repair.
- The worst setup paths of ``svl_regs``, ``svl_mon`` and ``svl_cd_coef``
  are budgeted port pairs (Synthesis and timing, Unit boundaries): the CD
  unit's bank in use through ``svl_regs`` to ``coef_we_o`` and a pilot lock
  through the edge detectors of ``svl_mon`` to ``irq_src_o``, both due at
  1,000 ps, and the bank-in-use register to its port, due at 625 ps.
- Only ``svl_regs_P32``, ``svl_mon_P32``, the two rows of ``svl_cd_coef``,
  ``svl_demap_P32``, ``svl_foe_P8``, ``svl_pilot_P32``, ``svl_eq_stat_P32``
  and ``svl_eq_adapt`` have been laid out since the last logic change to
  ``svl_pkg``. The first four are the blocks whose ports the port pairs name.

Equivalence
-----------

The reference is the RTL of the block at the parameters of its layout, read
flat and unoptimized, with the register file macros as black boxes compared
at their pins. The check runs in the one-way mode, in which every power-up
state of the netlist must behave as some power-up state of the RTL. Registers
are matched freely and the synthesis stages serve as hints. Only a proof
counts. A check that reaches its wall budget (``PNR_EQUIV_WALL``, 1800 s by
default) or its memory budget (``PNR_EQUIV_RSS``, 10 GB) stops with no
answer.

A block that the direct check cannot decide is proved in two steps
(``make pnr-equiv-steps RUN=<row>``). ``pnr-equiv-routed`` checks the routed
netlist against the synthesized one, both through the cell libraries and
without hints, which takes a minute or less because layout only buffers,
resizes and repairs between the registers. ``pnr-equiv-synth`` then checks
the synthesized netlist against the RTL as the direct check does. Both run in
the one-way mode, so together they make the claim of the direct check.

.. table:: Checks with budgets of their own, and the blocks without a proof

   ====================== ==================================== ======================================================================
   row                    result                               make target
   ====================== ==================================== ======================================================================
   ``svl_interp_P32``     routed 40 s, synthesized 51 min      ``make pnr-equiv-steps RUN=svl_interp_P32 PNR_EQUIV_RSS=10``
   ``svl_cpr_rotate_P32`` routed 21 s, synthesized 138 s       ``make pnr-equiv-steps RUN=svl_cpr_rotate_P32 PNR_EQUIV_RSS=10``
   ``svl_demap_P32``      proved in 6 min                      ``make pnr-unit RUN=svl_demap_P32 PNR_EQUIV_WALL=4500``
   ``svl_eq_grad_P32``    proved in 25 min, 2.2 GB             ``make pnr-equiv RUN=svl_eq_grad_P32 PNR_EQUIV_RSS=3``
   ``svl_cd_cmul_N128``   proved in 8 min                      ``make pnr-equiv RUN=svl_cd_cmul_N128 PNR_EQUIV_WALL=3600``
   ``svl_eq_fir_S4``      routed proved, synthesized no answer ``make pnr-equiv-steps RUN=svl_eq_fir_S4`` (2,404 points open)
   ``svl_cpr_vv_P32``     routed proved, synthesized no answer ``make pnr-equiv-steps RUN=svl_cpr_vv_P32`` (2,121 points open)
   ``svl_cpr_dpll_P32``   no answer in 3000 s                  ``make pnr-equiv RUN=svl_cpr_dpll_P32 PNR_EQUIV_RSS=6 PNR_EQUIV_WALL=3000``
   ====================== ==================================== ======================================================================

The direct checks of ``svl_interp``, ``svl_cpr_rotate``, ``svl_eq_fir`` and
``svl_cpr_vv`` gave no answer within their budgets. The time of the check
grows with the Farrow sections of ``svl_interp`` (8P, each with three 12 by
18-bit products), so the same RTL was also laid out at P = 8
(``make pnr-unit UNIT=svl_interp P=8 PNR_EQUIV_WALL=5400``) and proved
directly in 27 minutes. The second step of ``svl_cpr_vv`` also gave no
answer with 10 GB in 330 s. An earlier layout of ``svl_cpr_dpll``
(``fb1c673``, before the two-rule aid gate) was proved.

Planted-fault runs of the checker (the first AND2 cell of a copy of the
candidate turned into an OR2) found the difference in ``svl_interp`` at
P = 8, ``svl_cd_section_f2``, ``svl_interp_P32`` (routed against
synthesized) and ``svl_eq_grad_P32`` (both steps). Their make rules are no
longer part of the flow, so no planted-fault check runs today.

Gate-level simulation
---------------------

The netlists run on the PDK's cell models with timing off, from an unknown
state, with the project's own models of the register file macros.
``GATE_NETLIST`` picks the routed netlist (the default), the synthesized one
(``synth``) or a netlist file.

The reset check starts every state element unknown, holds every input but
the clock and reset at zero, releases the reset after four clocks and fails
on any unknown output of its list in the 64 cycles that follow. In every
testbench but those of ``svl_regs``, ``svl_mon`` and ``svl_demap`` the reset
pin also starts unknown. ``make netlist-reset GATE_NETLIST=synth`` runs the
nine whole units in turn. Read data are not checked, since they are defined
only after a read.

.. table:: Outputs known after reset, ``make pnr-gate-reset``

   =================== ======================== ===============================================================
   block               netlist                  make target
   =================== ======================== ===============================================================
   ``svl_regs``        routed, P = 32           ``make pnr-gate-reset UNIT=svl_regs``
   ``svl_regs``        synthesized, P = 32      ``make pnr-gate-reset UNIT=svl_regs GATE_NETLIST=synth``
   ``svl_mon``         routed, P = 32           ``make pnr-gate-reset UNIT=svl_mon``
   ``svl_mon``         synthesized, P = 32      ``make pnr-gate-reset UNIT=svl_mon GATE_NETLIST=synth``
   ``svl_demap``       routed, P = 32           ``make pnr-gate-reset UNIT=svl_demap``
   ``svl_demap``       synthesized, P = 32      ``make pnr-gate-reset UNIT=svl_demap GATE_NETLIST=synth``
   ``svl_fe``          synthesized, P = 32      ``make pnr-gate-reset UNIT=svl_fe GATE_NETLIST=synth``
   ``svl_interp``      synthesized, P = 32      ``make pnr-gate-reset UNIT=svl_interp GATE_NETLIST=synth``
   ``svl_interp``      routed, P = 8            ``make pnr-gate-reset UNIT=svl_interp P=8``
   ``svl_ebuf``        synthesized, P = 32      ``make pnr-gate-reset UNIT=svl_ebuf GATE_NETLIST=synth``
   ``svl_tloop``       synthesized, P = 32      ``make pnr-gate-reset UNIT=svl_tloop GATE_NETLIST=synth``
   ``svl_foe``         synthesized, P = 32      ``make pnr-gate-reset UNIT=svl_foe GATE_NETLIST=synth``
   ``svl_foe``         routed, P = 8            ``make pnr-gate-reset UNIT=svl_foe P=8``
   ``svl_pilot``       routed, P = 32           ``make pnr-gate-reset UNIT=svl_pilot``
   ``svl_pilot``       synthesized, P = 32      ``make pnr-gate-reset UNIT=svl_pilot GATE_NETLIST=synth``
   ``svl_cpr_dpll``    synthesized, P = 32      ``make pnr-gate-reset RUN=svl_cpr_dpll_P32 GATE_NETLIST=synth``
   ``svl_eq_adapt``    routed                   ``make pnr-gate-reset RUN=svl_eq_adapt``
   ``svl_eq_adapt``    synthesized              ``make pnr-gate-reset RUN=svl_eq_adapt GATE_NETLIST=synth``
   ``svl_eq_centroid`` synthesized              ``make pnr-gate-reset RUN=svl_eq_centroid GATE_NETLIST=synth``
   ``svl_cd_coef``     synthesized, four copies ``make pnr-gate-reset RUN=svl_cd_coef_N128 GATE_NETLIST=synth``
   =================== ======================== ===============================================================

Every listed output was known after reset in every row. The rows of
``svl_cpr_dpll``, ``svl_eq_adapt``, ``svl_eq_centroid`` and ``svl_cd_coef``
stand for ``svl_cpr``, ``svl_eq`` and ``svl_cd``, whose status outputs they
drive. To show that the check can fail, the reset pins of the 99 reset
registers of the synthesized ``svl_ebuf`` were tied high in a copy given as
``GATE_NETLIST``, and the run reported unknown outputs.

.. table:: Unit tests on netlists (long tests)

   ================================= ===================== ======= ======== ======= ===================================================
   test                              netlist               cells   wall     memory  make target
   ================================= ===================== ======= ======== ======= ===================================================
   ``test_demap`` (4 tests)          routed, P = 32        245,824 5.1 min  3.6 GB  ``make sim-demap_gate``
   ``test_demap`` (4 tests)          synthesized, earlier  190,535 14.8 min 3.3 GB  ``make sim-demap_gate GATE_NETLIST=synth``
   ``test_pilot`` (3 tests)          synthesized, earlier  121,146 51.2 min 1.9 GB  ``make sim-pilot_gate GATE_NETLIST=synth``
   ``test_timing.test_loop_bittrue`` synthesized, P = 32   645,417 5.3 min  11.1 GB ``make sim-timing_gate GATE_NETLIST=synth``
   ``test_fe.test_deskew``           synthesized, P = 32   550,527 0.7 min  9.5 GB  ``make sim-fe_gate GATE_NETLIST=synth``
   ``test_foe.test_bit_true``        routed, P = 8         107,059 0.7 min  2.0 GB  ``make sim-foe_gate P=8``
   ``test_foe.test_bit_true``        synthesized, P = 32   368,412 3.0 min  6.9 GB  ``make sim-foe_gate P=32 GATE_NETLIST=synth``
   ================================= ===================== ======= ======== ======= ===================================================

Every test passed. The routed demapper row ran on the layout of the Results
table, with the register file model that leaves read data unknown after a
clock edge without a read. The other demapper row, which ran with the
earlier model that held its read data, and the pilot row ran on synthesized
netlists from before these units were laid out. The timing testbench holds the
netlists of ``svl_interp``, ``svl_ebuf`` and ``svl_tloop`` together.

Misses
------

- The logic between the sub-modules of ``svl_fe``, ``svl_cd``, ``svl_eq`` and
  ``svl_cpr`` has no layout. Laying ``svl_fe`` and ``svl_cpr`` out whole over
  their sub-modules as hard blocks was tried and did not pass. ``svl_fe``
  over its 13 blocks routed with 0 DRC and met setup (+95.9 ps WC,
  +1422.1 ps BC) and hold (+53.1 ps, +27.1 ps), but the power grid reached
  none of its 26 block supply pins after two attempts. The blocks' straps lie
  on M6 under M7, which the blocks route on, so no via from the top can land
  on them. ``svl_cpr`` over its six blocks stopped in global placement at an
  estimated setup slack of -2,382 ps. ``svl_cd`` and ``svl_eq`` were not
  tried. The largest unit laid out whole, ``svl_interp``, took 70 minutes
  and 6.9 GB, and these two are five to seven times larger.
- The routed ``svl_eq_fir_S4``, ``svl_cpr_vv_P32`` and ``svl_cpr_dpll_P32``
  are not proved equal to their RTL (table above).
- The whole ``svl_cpr``, ``svl_eq`` and ``svl_cd`` have no reset check.
  Their netlists have 1.0, 2.5 and 2.2 million cells, and their RTL refuses
  every smaller P that was tried. The sub-modules that drive their status
  were checked instead, and their sideband pipelines were not checked on a
  netlist.
- No top-level test runs on a netlist of the whole design. That netlist was
  not built, because the whole design is not expected to fit one synthesis
  run on this machine (Synthesis and timing). The unit tests above took 17 to 19 kB a
  cell, which gives 130 to 145 GB for the whole design against the 23 GB of
  the machine. The glue netlist with every unit a black box
  (``make synth-part P=32 RUN=glue``) renames nets that the top-level tests read
  (``eb_side``, ``pl_side``, ``epoch``, ``rst_n``), so it cannot stand in.
  Unit tests of ``svl_cd``, ``svl_eq`` and ``svl_cpr`` on netlists would need
  17 to 48 GB and were not run.
