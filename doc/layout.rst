Layout and netlist checks
=========================

The small build (P = 32) is laid out unit by unit on ASAP7 with the stock
OpenROAD flow scripts. A unit that is too large for one layout on this machine
is laid out at a smaller P that it supports, or by its sub-modules (see
Blocks). Each block starts from its own synthesized netlist and
shares one configuration (``syn/pnr/config.mk``) and one SDC
(``syn/pnr/svl_pnr.sdc``) with every other block. The routed netlist of each
unit is then checked for equivalence with its RTL, and the netlists of the units that drive
the top's control outputs are simulated from an unknown start through reset.
The tools behind each step are listed in ``tools/README.rst``.

Flow
----

.. list-table::
   :header-rows: 1

   * - step
     - make target
     - output under ``$(BUILD)/pnr/<module>_P<n>/``
   * - synthesis for layout
     - ``make pnr-synth UNIT=<module> P=<n>``
     - ``synth/netlist.v`` and the synthesis stages
   * - floorplan to final report
     - ``make pnr-layout UNIT=<module> P=<n>``
     - ``flow/`` (results, reports, logs)
   * - report check
     - ``make pnr-check UNIT=<module> P=<n>``
     - pass or fail line
   * - equivalence with the RTL
     - ``make pnr-equiv UNIT=<module> P=<n>``
     - ``equiv.log``, ``equiv.json``
   * - all four for one unit
     - ``make pnr-unit UNIT=<module> P=<n>``
     -
   * - all four for one row of ``syn/pnr/runs.tsv``
     - ``make pnr-unit RUN=<run>`` (also for each step above)
     - ``$(BUILD)/pnr/<run>/``
   * - all four for every row of ``syn/pnr/runs.tsv``
     - ``make pnr``
     -

Synthesis for layout uses the same script, libraries and constraints as
``make synth-unit``, with two differences. Every register keeps the polarity
of the RTL, and the inner stages of synthesis are kept as hints for the
equivalence check. The figures of ``doc/timing.rst`` therefore do not apply
to these netlists one for one.

``make pnr`` runs outside the CI and takes one layout at a time on four cores.

Settings
--------

.. list-table::
   :header-rows: 1

   * - setting
     - value
   * - corners
     - WC (SS libraries) and BC (FF libraries), RVT, NLDM
   * - register file macros
     - ``fakeregfile_32x46``, ``_64x64`` and ``_128x64`` through
       ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS``, halo 2 um by 2 um
   * - hard blocks (``PNR_BLOCKS``)
     - cells 8 um, rows and power grid 6 um off each macro
   * - core utilization
     - 45%, aspect ratio 1, 2 um margin
   * - pin spacing
     - one track, on M4 and M5
   * - die edge of a pin-limited block
     - 0.01224 um per port plus 2 um, with the utilization lowered to fit
       (``syn/pnr/pin_floorplan.tcl``)
   * - repair targets
     - every failing end point, hold margin 5 ps
   * - second hold pass after the clock tree
     - no limit on the buffers it adds (``syn/pnr/hold_repair.tcl``)

The macros have one Liberty view, which both corners read. Pins are placed
one track apart because the ports of most units are several thousand bits
wide (5,234 for ``svl_ebuf``) and the default of two tracks made the die
size depend on the pins rather than on the cells.

Some blocks still have more ports than the edge of the die that their cells
set at 45% can hold. Before the floorplan, the shared configuration counts
the ports of every block and compares two die edges: the one the cells give
at the shared utilization, and the one the ports need. The second takes two
sides of the die on each pin layer, 83.3 positions per micron of edge at the
0.048 um pitch of M4 and M5, and asks for 2% more positions than ports plus
1 um at each end of the edge, because the pin placer leaves the tracks next
to a corner free (0.7 um). Where the ports need the larger edge, the
utilization is lowered until the die has that edge. Otherwise the block keeps
the shared utilization and its floorplan does not change.

Of the rows of the run table, the rule lowers the utilization of only the two
sections with groups of 2 points (8,971 ports) and of ``svl_cd_coef`` with
four copies (16,464 ports). The block closest to the limit is
``svl_cd_bfp``, whose cells give an edge of 114.8 um where its 8,971 ports
need 111.8 um. Its floorplan was run again with the rule and gave the same
core area (12,230.6 um²). ``svl_cpr_loop`` (6,271 ports on the current RTL)
was checked the same way, with an edge of 112.6 um from its cells against
78.8 um. For every other row, the edge that its ports need is at most 74%
of the edge of its die in Results (the sections of 8 points).

An input that feeds a register directly meets the whole clock insertion
delay (about 200 ps at WC) against its minimum input delay of 100 ps, so each
such register needs hold buffers. The repair after the clock tree stops at a
number of buffers set by the size of the design, and in ``svl_cd_bfp``, where
most of the 8,972 registers take an input directly, that left hold at WC
short by 106.2 ps. The second hold pass adds buffers until every hold check
is met, and it changes nothing in a block where they already are after the
flow's own repair. It was added during the layout of the sub-modules, and
Results says which blocks ran with it.

Blocks
------

``syn/pnr/runs.tsv`` holds one row per block that ``make pnr`` lays out: the
run name, the module and its parameters. A unit is laid out whole at P = 32
where one layout fits this machine. We take a layout to fit when it needs
under 9 GB and about 30 minutes on four cores. Past 40,000 cells a unit may
instead be laid out at a smaller P that its parameter rules allow, or by its
sub-modules at the parameters they have in the small build. A sub-module
whose copies are identical across lanes, bins or output symbols is laid out
with fewer copies where it is still too large. A smaller size counts only where
the RTL's own parameter checks accept it. Synthesis does not run these
checks, so each reduced size was elaborated by hand in the simulator, where a
failed check stops the run at time zero (``svl_cd_fft`` at N = 64 does).

.. list-table::
   :header-rows: 1

   * - unit
     - laid out as
     - reason
   * - ``svl_cpr_loop``, ``svl_interp``, ``svl_ebuf``, ``svl_regs``,
       ``svl_mon``, ``svl_pilot``, ``svl_demap``, ``svl_tloop``
     - whole, P = 32
     - one layout each. ``svl_interp`` took 70 minutes, past the limit
       above, and stays whole because the NCO loop closes inside it.
   * - ``svl_foe``
     - whole, P = 8
     - 338,501 cells at P = 32. The unit has no rule on P, and its lanes
       differ only in their place in the block, so P = 8 keeps every path
       but the depth of the sum over the lanes.
   * - ``svl_fe``
     - ``svl_fe_iq``, ``svl_fe_agc``, ``svl_fe_los``, ``svl_fe_frac``,
       ``svl_fe_dc``, each at P = 32
     - the unit takes P = 32 or 96 only (``a_build``), and its sub-modules
       alone add up to 556,115 cells at P = 32
   * - ``svl_cd``
     - ``svl_cd_section`` in its eight forms (forward and inverse, groups of
       128, 32, 8 and 2 points) and ``svl_cd_bfp`` at N = 128,
       ``svl_cd_coef`` at N = 128 with two and with four copies, and
       ``svl_cd_cmul`` at N = 32 and N = 128
     - the unit takes P = 32 or 96 only and its transform N = 128 or 256.
       At N = 128 the forward transform is 437,798 cells and the inverse
       398,848 (sum of their sections and normalizers). ``svl_cd_cmul`` is
       310,186 cells at N = 128. Its bins are identical, so N = 32
       (77,472 cells) keeps every path but the fan-out of the shared
       exponent. At N = 128 its layout took 27 minutes and 6.0 GB on three
       cores, within the limit above, so it is laid out at both sizes.
       With the four copies of the unit, ``svl_cd_coef`` has
       16,464 ports, more than the 13,424 pin positions on the edge of the
       die of its cells. The copies are equal registers
       (``a_copies_equal``), so two copies keep every path but the fan-out
       of the write data. Four copies are laid out on a die set by the
       ports (see Settings).
   * - ``svl_eq``
     - ``svl_eq_grad``, ``svl_eq_stat``, ``svl_eq_adapt`` and
       ``svl_eq_centroid`` at P = 32, and ``svl_eq_fir`` at four symbols
       (``SYMS`` = 4)
     - ``svl_eq_stat`` needs P of at least 32 (``a_lanes_fit``), and the
       unit is 2,992,777 cells at P = 32 (``make synth-unit UNIT=svl_eq P=32``
       on ``807081d``). One lane
       group of the filter (16 symbols, two groups per butterfly output in
       the small build) is 575,643 cells. Its symbols are identical,
       so four symbols (149,695 cells) keep every path of the filter but the
       fan-out of the taps.
   * - ``svl_cpr``
     - ``svl_cpr_rotate``, ``svl_cpr_vv`` and ``svl_cpr_dpll`` at P = 32
     - the V&V window needs P of at least 32 (``a_lanes``), and the unit is
       about one million cells at P = 32 (``doc/timing.rst``)

A layout by sub-modules leaves out the logic of the unit that lies outside
them: the pipeline registers of the side band in every unit, the input
widening and output reordering of ``svl_cd``, the delay line of ``svl_eq``
and the polar CORDIC of each lane of ``svl_cpr``. The rows ``svl_cpr_P32``
and ``svl_fe_P32`` lay out that logic of ``svl_cpr`` and ``svl_fe`` over
their sub-modules (see Units over hard blocks).

Units over hard blocks
----------------------

``svl_cpr`` and ``svl_fe`` are also laid out whole at P = 32, with their
sub-modules as hard blocks. Each block is the routed layout of its own row of
``syn/pnr/runs.tsv``, and the unit has a row after them that names those rows
in its fifth field. ``make pnr-unit RUN=<unit row>`` then runs the following
steps.

- Each block runs to its report check unless its abstract is already there.
  The flow's abstract stage then reads the routed block with its parasitics
  and writes an abstract LEF and one Liberty timing model per corner. These
  and the block's GDS are kept in ``abstract/`` in the block's folder
  (``make pnr-abstract RUN=<block row>``).
- The unit is synthesized with the block modules as black boxes. Every boxed
  instance must carry the parameters of its block's row, which
  ``syn/pnr/box_params.py`` checks before it drops them from the netlist.
- The top is laid out with the shared configuration and SDC. ``PNR_BLOCKS``
  adds the abstracts as macros, in the same way as the register file macros,
  and each corner reads the block model of that corner. The blocks' GDS is
  given to the merge of the final GDS.
- The blocks have a pin on every routing track of their edges. With
  ``PNR_BLOCKS`` set, the cells of the top keep 8 um off each macro, and its
  rows and power grid 6 um. The grid is built up to the block outlines and
  ``syn/pnr/block_halo.tcl`` then cuts its shapes back to the halo edge and
  removes the vias in the halo, to keep the tracks to the pins free.
- The report check is the same as for every block. The sign-off report also
  counts the macros and those of them that have a timing model, and the check
  fails on any macro without one. It also counts the supply pins of the
  macros and those that a wire or via of the grid's own net touches on the
  pin's layer, and the check fails on any supply pin off the grid. The
  count holds for the register-file macros of every block as well.
  ``svl_demap`` laid out again with it (``make pnr-synth pnr-layout pnr-check
  RUN=svl_demap_P32``
  on ``2f66248``) gave the figures of its row and all 70 supply pins of its
  35 macros on the grid.
- The routed top is checked for equivalence with the RTL of the unit, with
  the block modules boxed on both sides.

The slacks of the top therefore cover every path that enters or leaves a
block, through the block's model, and every path between two blocks. The
models hold the clock insertion delay of the block in their arcs. Paths
inside a block are signed off by the block's own layout. The abstract blocks
every routing layer over the block, so the top routes around its blocks.

Note that the power grid of the top does not reach the supply pins of the
blocks. They are the M6 straps of the block's own grid, which end 2 um
inside the block outline. The block routes signals on M7, so its abstract
blocks M7 over the whole block and no via from the top can land on the
straps, and the platform's grid stops there with an error. The
blocks therefore get no grid connection, and the report check fails on
their supply pins. The IR drop analysis of the final report stops on those
pins, so it is skipped for a unit with blocks. A block whose supply pins the top can reach must be laid
out again, either with M6 as its top routing layer, so that top-level M7
straps can land on its M6 straps, or with openings in the M6 obstruction of
its abstract at the strap ends.

The logic of ``svl_cd`` and ``svl_eq`` outside their sub-modules is not laid
out (see Not run).

Constraints
-----------

- One clock of 3125 ps on ``clk_i``.
- Every input but the clock has an input delay of 625 ps maximum and 100 ps
  minimum. Every output has an output delay of 625 ps maximum and 50 ps
  minimum.
- ``rst_ni`` is timed like the other inputs, so recovery and removal are
  checked on every asynchronous reset pin. In the top every unit takes its
  reset from the reset synchronizer, and by the end of the layout the reset
  tree is built. This differs from ``syn/svl.sdc``, where the reset is a
  false path before placement.

There is no other timing exception.

Pass criteria
-------------

A block passes when all of the following hold in its final reports:

- every signal net is routed,
- the detailed router reports no DRC violation,
- the setup and hold slacks are not negative at WC and at BC.

A step of the flow writes ``6_signoff.rpt`` with the worst and total slack
per corner and check, and the counts of signal nets and unrouted nets.
``syn/pnr/check_reports.py`` reads it with the router's DRC report and fails
on any miss and on any missing report or section.

Results
-------

Each unit below was laid out at P = 32 with ``make pnr-unit UNIT=<module> P=32``.
``svl_interp`` and ``svl_ebuf`` were run on ``ad3df92``, as were the first
rows of ``svl_cpr_loop``, ``svl_regs`` and ``svl_mon``. Rows marked
``9d87f97`` were run again after the carrier recovery changes of that merge,
which also touch the register block and the monitor. Rows marked ``ef31fa1``
were run on that commit. Rows marked ``e2ad887`` were run on that commit on
three cores (``make pnr-unit RUN=svl_cpr_loop_P32`` and
``RUN=svl_demap_P32``). Cells are the logic
cells after layout, without taps and fillers. Slack figures are the worst
slack and the total negative slack in picoseconds.

.. list-table::
   :header-rows: 1

   * - unit
     - cells (synthesis)
     - cells (routed)
     - die
     - setup WC
     - setup BC
     - hold WC
     - hold BC
     - DRC
     - unrouted
     - equivalence
   * - ``svl_cpr_loop``
     - 14,086
     - 17,361
     - 4,961 um²
     - +375.9 / 0
     - +1788.3 / 0
     - +32.1 / 0
     - +36.2 / 0
     - 0
     - 0
     - equivalent
   * - ``svl_cpr_loop`` (``9d87f97``)
     - 15,468
     - 19,164
     - 5,471 um²
     - +303.6 / 0
     - +1762.8 / 0
     - +35.8 / 0
     - +37.2 / 0
     - 0
     - 0
     - equivalent
   * - ``svl_cpr_loop`` (``e2ad887``)
     - 35,884
     - 45,307
     - 12,595 um²
     - +270.3 / 0
     - +1733.9 / 0
     - +52.2 / 0
     - +27.7 / 0
     - 0
     - 0
     - equivalent
   * - ``svl_interp``
     - 444,862
     - 511,753
     - 152,965 um²
     - +953.5 / 0
     - +1965.6 / 0
     - +37.5 / 0
     - +11.6 / 0
     - 0
     - 0
     - no answer directly, equivalent in two steps (``d76219f``)
   * - ``svl_ebuf``
     - 39,464
     - 48,077
     - 12,958 um²
     - +1301.6 / 0
     - +1955.2 / 0
     - +53.7 / 0
     - +26.1 / 0
     - 0
     - 0
     - equivalent
   * - ``svl_regs``
     - 3,763
     - 5,345
     - 1,702 um²
     - +1219.8 / 0
     - +1563.0 / 0
     - +58.1 / 0
     - +44.0 / 0
     - 0
     - 0
     - equivalent
   * - ``svl_regs`` (``9d87f97``)
     - 4,130
     - 5,820
     - 1,870 um²
     - +1163.1 / 0
     - +1529.6 / 0
     - +55.1 / 0
     - +41.4 / 0
     - 0
     - 0
     - equivalent
   * - ``svl_mon``
     - 3,238
     - 4,694
     - 1,567 um²
     - +1782.4 / 0
     - +1831.4 / 0
     - +30.5 / 0
     - +25.1 / 0
     - 0
     - 0
     - equivalent
   * - ``svl_mon`` (``9d87f97``)
     - 3,340
     - 4,812
     - 1,615 um²
     - +1774.1 / 0
     - +1827.8 / 0
     - +31.2 / 0
     - +24.7 / 0
     - 0
     - 0
     - equivalent
   * - ``svl_pilot`` (``ef31fa1``)
     - 121,146
     - 143,413
     - 42,682 um²
     - +878.8 / 0
     - +2042.8 / 0
     - +36.3 / 0
     - +12.2 / 0
     - 0
     - 0
     - equivalent
   * - ``svl_demap`` (``ef31fa1``)
     - 190,535
     - 235,817
     - 68,425 um²
     - +525.2 / 0
     - +1871.1 / 0
     - +42.4 / 0
     - +8.9 / 0
     - 0
     - 0
     - equivalent
   * - ``svl_demap`` (``e2ad887``)
     - 191,632
     - 235,561
     - 68,700 um²
     - +686.2 / 0
     - +1749.4 / 0
     - +41.0 / 0
     - +8.1 / 0
     - 0
     - 0
     - equivalent
   * - ``svl_tloop`` (``ef31fa1``)
     - 160,481
     - 223,040
     - 53,099 um²
     - +369.3 / 0
     - +1621.1 / 0
     - +43.3 / 0
     - +14.1 / 0
     - 0
     - 0
     - equivalent
   * - ``svl_tloop`` (``32f3c60``, time-out after a loss of lock)
     - 161,049
     - 220,372
     - 53,221 um²
     - +362.4 / 0
     - +1607.7 / 0
     - +37.9 / 0
     - +15.0 / 0
     - 0
     - 0
     - equivalent

The layouts of ``svl_pilot``, ``svl_demap`` and ``svl_tloop`` took 9, 14
and 12 minutes on four cores, with a peak of 1.9, 3.5 and 2.8 GB. Each
equivalence check of these three took under 7 minutes. The second layout of
``svl_demap`` took 8 minutes on three cores, with a peak of 3.6 GB. The
check of the second ``svl_demap`` layout reached the wall budget of 1800 s
with 7,177 compare points open, while layouts of other blocks ran on the
machine. With ``PNR_EQUIV_WALL=4500`` it was proved in 17 minutes with a peak
of 2.6 GB (``make pnr-equiv RUN=svl_demap_P32 PNR_EQUIV_WALL=4500``). The
third layout of ``svl_cpr_loop`` took 2.4 minutes with a peak of 0.8 GB, and
its equivalence check 142 s with 1.2 GB. Its RTL had grown since the second
(carry-save integral sum, ramp outputs per lane and per group) to 35,884
cells and 6,271 ports.

Reduced sizes and sub-modules
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The blocks of the units that are laid out at a smaller P or by their
sub-modules (see Blocks) ran with ``make pnr-synth``, ``pnr-layout`` and
``pnr-check``, each with ``RUN=<run>``, one at a time on four cores, while
the machine was shared with other jobs. Each row names the RTL commit of the
block. The blocks from another branch ran on a checkout of that commit with
the layout files of this one. The ``svl_eq`` blocks come from ``807081d``,
where the filter is built in lane groups (``SYMS``), and the ``svl_cpr``
blocks from the carrier recovery branch. The sources of ``svl_cpr_rotate``
and ``svl_cpr_vv`` are the same from ``c2efcfa`` up to ``5c98c20``.
``svl_cpr_dpll`` was laid out from ``fb1c673`` with the same configuration and
SDC, from a netlist synthesized for a period of 2,750 ps (``SYNTH_PERIOD``).
Its frequency aid changed after that commit (``e4a0068``). Time is the sum of the
flow steps and memory is the peak of any one step.

.. list-table::
   :header-rows: 1

   * - block
     - cells (synthesis)
     - cells (routed)
     - die
     - setup WC
     - setup BC
     - hold WC
     - hold BC
     - DRC
     - unrouted
     - time, memory
   * - ``svl_foe``, P = 8 (``f75e872``)
     - 99,252
     - 106,902
     - 31,674 um²
     - +492.0 / 0
     - +1769.8 / 0
     - +43.4 / 0
     - +15.9 / 0
     - 0
     - 0
     - 9 min, 1.7 GB
   * - ``svl_fe_iq``, P = 32 (``f75e872``)
     - 105,360
     - 126,993
     - 34,827 um²
     - +663.0 / 0
     - +1636.2 / 0
     - +46.3 / 0
     - +26.1 / 0
     - 0
     - 0
     - 13 min, 2.0 GB
   * - ``svl_fe_agc``, P = 32 (``f75e872``)
     - 66,631
     - 73,349
     - 21,818 um²
     - +586.9 / 0
     - +1596.2 / 0
     - +56.0 / 0
     - +24.4 / 0
     - 0
     - 0
     - 2 min, 1.3 GB
   * - ``svl_fe_los``, P = 32 (``f75e872``)
     - 40,409
     - 44,762
     - 13,306 um²
     - +1350.0 / 0
     - +1959.0 / 0
     - +42.7 / 0
     - +21.6 / 0
     - 0
     - 0
     - under 2 min, 0.8 GB
   * - ``svl_fe_frac``, P = 32 (``f75e872``)
     - 38,632
     - 43,021
     - 12,717 um²
     - +944.4 / 0
     - +1758.8 / 0
     - +66.9 / 0
     - +41.4 / 0
     - 0
     - 0
     - under 2 min, 0.9 GB
   * - ``svl_fe_dc``, P = 32 (``f75e872``)
     - 4,299
     - 5,829
     - 1,782 um²
     - +1552.3 / 0
     - +2110.5 / 0
     - +43.1 / 0
     - +22.8 / 0
     - 0
     - 0
     - under 2 min, 0.4 GB
   * - ``svl_cd_section``, N = 128, GROUP = 128, INVERSE = 0 (``f75e872``)
     - 104,167
     - 142,673
     - 37,661 um²
     - +1092.5 / 0
     - +1884.6 / 0
     - +44.8 / 0
     - +17.2 / 0
     - 0
     - 0
     - 2 min, 1.9 GB
   * - ``svl_cd_section``, N = 128, GROUP = 32, INVERSE = 0 (``f75e872``)
     - 95,588
     - 135,070
     - 34,392 um²
     - +1098.0 / 0
     - +1895.7 / 0
     - +39.9 / 0
     - +16.9 / 0
     - 0
     - 0
     - 2 min, 1.7 GB
   * - ``svl_cd_section``, N = 128, GROUP = 8, INVERSE = 0 (``f75e872``)
     - 63,520
     - 101,354
     - 22,741 um²
     - +1206.7 / 0
     - +1909.4 / 0
     - +32.6 / 0
     - +14.1 / 0
     - 0
     - 0
     - 3 min, 1.3 GB
   * - ``svl_cd_section``, N = 128, GROUP = 128, INVERSE = 1 (``f75e872``)
     - 104,274
     - 140,484
     - 37,668 um²
     - +1085.1 / 0
     - +1887.3 / 0
     - +47.8 / 0
     - +14.3 / 0
     - 0
     - 0
     - 2 min, 1.8 GB
   * - ``svl_cd_section``, N = 128, GROUP = 32, INVERSE = 1 (``f75e872``)
     - 95,560
     - 129,618
     - 34,395 um²
     - +1078.9 / 0
     - +1897.4 / 0
     - +47.6 / 0
     - +15.2 / 0
     - 0
     - 0
     - 2 min, 1.7 GB
   * - ``svl_cd_section``, N = 128, GROUP = 8, INVERSE = 1 (``f75e872``)
     - 63,511
     - 87,010
     - 22,749 um²
     - +1222.6 / 0
     - +1913.1 / 0
     - +42.3 / 0
     - +16.1 / 0
     - 0
     - 0
     - 2 min, 1.2 GB
   * - ``svl_cd_bfp``, N = 128 (``f75e872``)
     - 39,020
     - 77,224
     - 13,182 um²
     - +1687.1 / 0
     - +2217.3 / 0
     - +48.4 / 0
     - +36.6 / 0
     - 0
     - 0
     - 5 min, 1.0 GB
   * - ``svl_cd_coef``, N = 128, COPIES = 2 (``f75e872``)
     - 51,722
     - 65,514
     - 20,186 um²
     - +1699.2 / 0
     - +2127.6 / 0
     - +66.1 / 0
     - +42.9 / 0
     - 0
     - 0
     - 3 min, 1.3 GB
   * - ``svl_cd_cmul``, N = 32 (``f75e872``)
     - 77,472
     - 97,968
     - 25,214 um²
     - +816.6 / 0
     - +1705.3 / 0
     - +53.7 / 0
     - +18.1 / 0
     - 0
     - 0
     - 2 min, 1.5 GB
   * - ``svl_cd_section``, N = 128, GROUP = 2, INVERSE = 0 (``e2ad887``)
     - 18,443
     - 41,964
     - 12,501 um²
     - +1597.7 / 0
     - +2079.8 / 0
     - +34.3 / 0
     - +46.7 / 0
     - 0
     - 0
     - under 2 min, 0.7 GB
   * - ``svl_cd_section``, N = 128, GROUP = 2, INVERSE = 1 (``e2ad887``)
     - 18,443
     - 41,964
     - 12,501 um²
     - +1597.7 / 0
     - +2079.8 / 0
     - +34.3 / 0
     - +46.7 / 0
     - 0
     - 0
     - under 2 min, 0.7 GB
   * - ``svl_cd_coef``, N = 128, COPIES = 4 (``e2ad887``)
     - 67,744
     - 91,632
     - 41,426 um²
     - +1763.2 / 0
     - +2162.8 / 0
     - +76.6 / 0
     - +42.2 / 0
     - 0
     - 0
     - 5 min, 1.9 GB
   * - ``svl_cd_cmul``, N = 128 (``e2ad887``)
     - 310,186
     - 563,299
     - 98,340 um²
     - +303.4 / 0
     - +1511.1 / 0
     - +56.6 / 0
     - +19.1 / 0
     - 0
     - 0
     - 27 min, 6.0 GB
   * - ``svl_eq_fir``, SYMS = 4 (``807081d``)
     - 149,695
     - 176,024
     - 49,878 um²
     - +1139.9 / 0
     - +2050.3 / 0
     - +47.9 / 0
     - +23.0 / 0
     - 0
     - 0
     - 7 min, 2.7 GB
   * - ``svl_eq_grad``, P = 32 (``807081d``)
     - 271,572
     - 319,805
     - 90,172 um²
     - +1260.7 / 0
     - +1983.6 / 0
     - +47.7 / 0
     - +19.6 / 0
     - 0
     - 0
     - 10 min, 4.8 GB
   * - ``svl_eq_stat``, P = 32 (``807081d``)
     - 30,757
     - 33,032
     - 10,832 um²
     - +1275.2 / 0
     - +1919.8 / 0
     - +44.8 / 0
     - +15.1 / 0
     - 0
     - 0
     - under 2 min, 0.6 GB
   * - ``svl_eq_adapt``, no parameters (``807081d``)
     - 77,092
     - 129,029
     - 27,371 um²
     - +455.8 / 0
     - +1507.3 / 0
     - +56.9 / 0
     - +28.9 / 0
     - 0
     - 0
     - 2 min, 1.7 GB
   * - ``svl_eq_centroid``, no parameters (``807081d``)
     - 22,020
     - 23,668
     - 7,357 um²
     - +805.5 / 0
     - +1689.7 / 0
     - +49.5 / 0
     - +31.6 / 0
     - 0
     - 0
     - under 2 min, 0.5 GB
   * - ``svl_cpr_rotate``, P = 32 (``c2efcfa``)
     - 136,780
     - 161,572
     - 45,815 um²
     - +523.5 / 0
     - +1602.3 / 0
     - +44.2 / 0
     - +13.9 / 0
     - 0
     - 0
     - 8 min, 2.2 GB
   * - ``svl_cpr_vv``, P = 32 (``c2efcfa``)
     - 227,645
     - 264,936
     - 79,053 um²
     - +537.6 / 0
     - +1581.7 / 0
     - +42.1 / 0
     - +12.4 / 0
     - 0
     - 0
     - 4 min, 3.5 GB
   * - ``svl_cpr_dpll``, P = 32 (``fb1c673``)
     - 106,213
     - 122,196
     - 35,495 um²
     - +463.7 / 0
     - +1562.7 / 0
     - +43.3 / 0
     - +18.2 / 0
     - 0
     - 0
     - 5 min, 1.9 GB

Each block in the table meets the pass criteria, with the following history.

- ``svl_cd_bfp`` missed hold on its first layout, by 106.2 ps at WC and
  24.4 ps at BC (total -123,415.2 and -21,332.1 ps), with every net routed
  and no DRC violation. Its worst path runs from ``data_i[4435]`` straight
  into ``data_q[4435]``. The row above is its second layout, with the second
  hold pass of the shared configuration, which added 17,511 hold buffers to
  the 10,112 of the first repair.
- ``svl_cd_coef`` with four copies stopped at pin placement on its first
  layout, with 16,464 ports for 13,424 positions, and the row with two
  copies was laid out in its place. The row with four copies is its second
  layout, with the die edge set by its ports (see Settings). Its die of
  203.5 um has 16,840 positions, at a utilization of 28.4%.
- ``svl_cd_section`` with groups of 2 points, forward and inverse
  (18,443 cells, 8,971 ports), stopped at pin placement on its first
  layout, with 6,436 positions on the edge of its die. The rows above are
  its second layout, with the die edge set by its ports. Its die of
  111.8 um has 9,196 positions, at a utilization of 21.6%. At this group
  size the section is a radix-2 butterfly without rotation, which
  ``INVERSE`` does not change, so both forms synthesize to the same
  netlist and give the same layout.
- The rows marked ``e2ad887`` ran on that commit on three cores, with the
  second hold pass and the die rule of Settings.
- ``svl_eq_grad``, ``svl_cd_bfp``, ``svl_cd_coef``, the inverse section of
  32 and the sections of 128 and 8 ran with the second hold pass. The other rows
  ran before it was added. Of these, the forward section of 32 and
  ``svl_eq_adapt`` had hold ends left after the first repair behind the
  clock tree, which the repair after global routing cleared.

``svl_cpr_dpll`` belongs to the carrier recovery's own layout work and its
row is copied from that run. ``svl_demap`` changed after its first layout
(``e1f9d79`` on the equalizer branch, leaky averages of the noise estimator)
and was laid out again on ``e2ad887`` (table of units at P = 32).

Layouts over hard blocks
~~~~~~~~~~~~~~~~~~~~~~~~

These layouts ran on ``d76219f`` in one build folder, with the steps of
``make pnr-unit RUN=<run>`` run one after the other: ``pnr-blocks``,
``pnr-synth``, ``pnr-layout`` and ``pnr-check``. Every block was laid out
again for its abstract. ``svl_cpr_rotate``, ``svl_cpr_vv`` and the five blocks
of ``svl_fe`` gave the same cells and slacks as their rows above.
``svl_cpr_dpll`` changed since its row above and gave the following.

.. list-table::
   :header-rows: 1

   * - block
     - cells (synthesis)
     - cells (routed)
     - die
     - setup WC
     - setup BC
     - hold WC
     - hold BC
     - DRC
     - unrouted
     - time, memory
   * - ``svl_cpr_dpll``, P = 32, built for 2,750 ps (``d76219f``)
     - 106,508
     - 121,752
     - 35,589 um²
     - +510.4 / 0
     - +1856.2 / 0
     - +45.5 / 0
     - +15.7 / 0
     - 0
     - 0
     - 5 min, 1.8 GB

Its routed netlist is not yet proved equal to the RTL. The direct check
(``make pnr-equiv RUN=svl_cpr_dpll_P32 PNR_EQUIV_RSS=6 PNR_EQUIV_WALL=3000``)
ended with no answer at its 3000 s budget, with 13,086 compare points open,
the frequency outputs among them. The layout of ``fb1c673`` above was proved
on the RTL before the two-rule aid gate.

The flow's abstract stage took 1 to 15 minutes per block, nearly all of it in
writing the two timing models, while the machine was shared. In the table
of units, cells are those of the top alone, without the blocks, and the die
holds the blocks.

Neither unit passes. The first layout of ``svl_fe_P32``, with its cells,
rows and grid 2 um off the blocks, was routed but its detailed router
stopped with 462 violations after five rounds, 31 of them shorts. Of
these, 451 lie along three block edges (the lower edges of one
``svl_fe_iq`` and one ``svl_fe_agc`` and the upper edge of the other
``svl_fe_agc``), where the top's wires reach the block pins. The
extraction of the final report then stopped on the shorts, so the sign-off
report was not written and the check fails on the missing reports. After
global routing the worst setup slack at WC was +64.2 ps (estimated wires, no
negative end point). That layout took 16 minutes on two cores, with a peak
of 3.8 GB in detailed routing. ``svl_cpr_P32`` was still in global placement after
21 minutes, at an overflow of 0.15 and an estimated worst setup slack of
-2,381.7 ps, when it was stopped for lack of time. Its macro placement took
14 minutes. Neither routed top was checked for equivalence.

``svl_fe_P32`` was laid out again on ``5671f15``, with the cells 8 um and the
rows and grid 6 um off each block, by ``make pnr-layout pnr-check
RUN=svl_fe_P32`` on the netlist of the first run. Every net was routed with
no router violation, and setup and hold are met at both corners (row
below). The check fails only on the supply pins: none of the 26 supply pins
of the 13 blocks touches the grid. The layout took 12 minutes on four cores
with a peak of 4.2 GB. The routed top holds 194,064 logic cells against
29,877 after synthesis, nearly all of them buffers that the repair steps put
on the long wires between the blocks.

.. list-table::
   :header-rows: 1

   * - unit
     - blocks
     - cells (synthesis, top)
     - die
     - setup WC
     - setup BC
     - hold WC
     - hold BC
     - DRC
     - unrouted
     - equivalence
     - make target
   * - ``svl_fe``, P = 32
     - ``svl_fe_iq`` x2, ``svl_fe_agc`` x2, ``svl_fe_los``,
       ``svl_fe_frac`` x4, ``svl_fe_dc`` x4
     - 29,877
     - 425,537 um²
     - +95.9 / 0
     - +1422.1 / 0
     - +53.1 / 0
     - +27.1 / 0
     - 0
     - 0
     - not run
     - ``make pnr-unit RUN=svl_fe_P32`` (5671f15; 0 of 26 block supply
       pins on the grid)
   * - ``svl_cpr``, P = 32, built for 2,750 ps
     - ``svl_cpr_vv`` x2, ``svl_cpr_dpll`` x2, ``svl_cpr_rotate`` x2
     - 201,237
     - 790,371 um²
     - not routed
     - not routed
     - not routed
     - not routed
     - not routed
     - not routed
     - not run
     - ``make pnr-unit RUN=svl_cpr_P32``

The first layout of ``svl_cpr_P32`` stopped at the power grid, before
``syn/pnr/block_pdn.tcl`` was added. The row above is its second run, with
``PNR_RESUME=1``, which placed the macros again.

The macro placer and the global
placement of ``svl_cpr_P32`` need about an hour of the shared machine, so
that unit should run when the machine is quiet, or with the blocks placed by
a script.

Units with a single-cycle loop
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Three loops close in one clock, and each is laid out at the small build.

- The proportional loop of the carrier recovery is its own module,
  ``svl_cpr_loop``.
- The interpolator NCO (add, compare and select) is part of ``svl_interp``,
  which also holds the 2P Farrow sections. ``svl_interp`` is the smallest
  module that holds it.
- The EB write rotator is part of ``svl_ebuf``, which is the smallest module
  that holds it.

The synthesis report gave ``svl_cpr_loop`` -70.6 ps on the integral sum
(``psi_q`` to ``dsum_q``) on ``ad3df92`` and -115.3 ps on ``9d87f97``, with
an ideal clock and wires estimated by fan-out. After placement, sizing and
repair the worst register path at WC has 375.9 ps to spare on ``ad3df92``
(``psi_q`` to ``dsum_q``) and 303.6 ps on ``9d87f97`` (``psi_q`` to itself),
so the report slack of synthesis is pessimistic for this module. On
``e2ad887`` synthesis reports -149.1 ps from ``align_q`` to ``psi_q``, and
after layout the worst register path, between the same two registers, has
270.3 ps to spare at WC.

Equivalence
-----------

The reference is the RTL of the block at the parameters of its layout, read
flat and unoptimized, with the register file macros as black boxes compared
at their pins. The routed netlist is the final Verilog of the flow, which
holds no tap or filler cells. The check runs in the one-way mode, in which
every power-up state of the netlist must behave as some power-up state of the
RTL, from the clock ``clk_i``. Registers are matched freely, not one to one,
and the synthesis stages serve as hints. Only a proof counts as a pass. A
check that reaches its wall budget (``PNR_EQUIV_WALL``, 1800 s) or its memory
budget stops with no answer.

``make pnr-equiv UNIT=<module> P=<n>`` (or ``RUN=<row>``) checks a layout of
this build. A layout in another build folder is checked with
``NETLIST_ROUTED`` set to its final Verilog and ``NETLIST_STAGES`` to its
synthesis stages, and ``NETLIST_PARAMS`` gives the parameters of the
reference. The memory budget
is 10 GB (``PNR_EQUIV_RSS``). The runs below were given 3 GB and a wall
budget of up to 5400 s, because they ran outside the two memory slots of the
shared machine. The check of ``svl_cd_cmul`` at N = 128 ran in a memory slot
with the budget of 10 GB. All but ``svl_interp`` read the layout from the build folder
of the layout runs.

The results at P = 32 are in the last column of the table above. The table
below holds the checks of reduced sizes and sub-modules, on the RTL of
``f75e872`` where no other commit is named. The gradient block of ``svl_eq`` was laid out on
``807081d`` and checked against that RTL with a short budget, so its routed
netlist is not proved. The other blocks of the layout run table were not
checked.

.. list-table::
   :header-rows: 1

   * - block
     - parameters
     - cells (routed)
     - result
     - check time
     - make target
   * - ``svl_interp``
     - P = 8
     - 123,210
     - equivalent
     - 27 min, 2.0 GB
     - ``make pnr-equiv UNIT=svl_interp P=8 PNR_EQUIV_WALL=5400``
   * - ``svl_foe``
     - P = 8
     - 106,902
     - equivalent
     - 17 min, 2.1 GB
     - ``make pnr-equiv RUN=svl_foe_P8``
   * - ``svl_fe_frac``
     - P = 32
     - 43,021
     - equivalent
     - 61 s, 0.8 GB
     - ``make pnr-equiv RUN=svl_fe_frac_P32``
   * - ``svl_fe_dc``
     - P = 32
     - 5,829
     - equivalent
     - 5 s, 0.2 GB
     - ``make pnr-equiv RUN=svl_fe_dc_P32``
   * - ``svl_fe_iq``
     - P = 32
     - 126,993
     - equivalent
     - 21 min, 2.1 GB
     - ``make pnr-equiv RUN=svl_fe_iq_P32``
   * - ``svl_fe_los``
     - P = 32
     - 44,762
     - equivalent
     - 36 s, 1.1 GB
     - ``make pnr-equiv RUN=svl_fe_los_P32``
   * - ``svl_fe_agc``
     - P = 32
     - 73,349
     - equivalent
     - 50 s, 1.4 GB
     - ``make pnr-equiv RUN=svl_fe_agc_P32``
   * - ``svl_cd_section``
     - N = 128, GROUP = 32, INVERSE = 0
     - 135,070
     - equivalent
     - 6 min, 2.2 GB
     - ``make pnr-equiv RUN=svl_cd_section_f32``
   * - ``svl_cd_section``
     - N = 128, GROUP = 32, INVERSE = 1
     - 129,618
     - equivalent
     - 9 min, 2.1 GB
     - ``make pnr-equiv RUN=svl_cd_section_i32``
   * - ``svl_cd_section``
     - N = 128, GROUP = 128, INVERSE = 0
     - 142,673
     - equivalent
     - 10 min, 2.4 GB
     - ``make pnr-equiv RUN=svl_cd_section_f128``
   * - ``svl_cd_section``
     - N = 128, GROUP = 8, INVERSE = 0
     - 101,354
     - equivalent
     - 3 min, 1.6 GB
     - ``make pnr-equiv RUN=svl_cd_section_f8``
   * - ``svl_cd_section``
     - N = 128, GROUP = 128, INVERSE = 1
     - 140,484
     - equivalent
     - 9 min, 2.6 GB
     - ``make pnr-equiv RUN=svl_cd_section_i128``
   * - ``svl_cd_section``
     - N = 128, GROUP = 8, INVERSE = 1
     - 87,010
     - equivalent
     - 2 min, 1.7 GB
     - ``make pnr-equiv RUN=svl_cd_section_i8``
   * - ``svl_cd_bfp``
     - N = 128
     - 77,224
     - equivalent
     - 30 s, 0.8 GB
     - ``make pnr-equiv RUN=svl_cd_bfp_N128``
   * - ``svl_cd_cmul``
     - N = 32
     - 97,968
     - equivalent
     - 57 s, 1.1 GB
     - ``make pnr-equiv RUN=svl_cd_cmul_N32``
   * - ``svl_cd_coef``
     - N = 128, COPIES = 2
     - 65,514
     - equivalent
     - 24 s, 0.8 GB
     - ``make pnr-equiv RUN=svl_cd_coef_N128_C2``
   * - ``svl_cd_section`` (RTL of ``e2ad887``)
     - N = 128, GROUP = 2, INVERSE = 0
     - 41,964
     - equivalent
     - 16 s, 0.3 GB
     - ``make pnr-equiv RUN=svl_cd_section_f2``
   * - ``svl_cd_section`` (RTL of ``e2ad887``)
     - N = 128, GROUP = 2, INVERSE = 1
     - 41,964
     - equivalent
     - 17 s, 0.3 GB
     - ``make pnr-equiv RUN=svl_cd_section_i2``
   * - ``svl_cd_coef`` (RTL of ``e2ad887``)
     - N = 128, COPIES = 4
     - 91,632
     - equivalent
     - 54 s, 1.0 GB
     - ``make pnr-equiv RUN=svl_cd_coef_N128``
   * - ``svl_cd_cmul`` (RTL of ``e2ad887``)
     - N = 128
     - 563,299
     - equivalent
     - 8 min, 3.7 GB
     - ``make pnr-equiv RUN=svl_cd_cmul_N128 PNR_EQUIV_WALL=3600``
   * - ``svl_eq_grad`` (RTL of ``807081d``)
     - P = 32
     - 319,805
     - no answer, 6,571 points open
     - 15 min (wall budget 900 s), 1.9 GB
     - ``make pnr-equiv RUN=svl_eq_grad_P32 PNR_EQUIV_WALL=900`` on ``807081d``

Interpolator
~~~~~~~~~~~~

The direct check of the routed ``svl_interp`` at P = 32 (511,753 cells)
gave no answer in two runs. The first was ended after 947 s by the memory
limit, with the machine shared by other jobs. The second ran with 12 GB free
at its start, stayed below 4 GB and reached the wall budget of 1800 s. The
same RTL was laid out again on ``d76219f`` with identical figures and proved
in two steps (``make pnr-equiv-steps RUN=svl_interp_P32 PNR_EQUIV_RSS=10``):
the routed netlist against the synthesized one in 40 s, and the synthesized
netlist against the RTL in 51 minutes with a peak of 8.5 GB.

The time of the check grows with the number of Farrow sections, of which the
unit has 8P, each with three multiply-accumulates of 12 by 18 bits and a
constant multiply. One section alone, synthesized with the same script (1,669
cells), was proved in 36 s by hand, and the unit at P = 8 with 64 sections
took 27 minutes (table above). The 256 sections at P = 32 would need about
two hours on this machine.

We therefore laid out the same RTL at P = 8 with the same flow and settings
(``make pnr-unit UNIT=svl_interp P=8 PNR_EQUIV_WALL=5400``) and proved the
routed netlist. The layout has 110,753 cells after synthesis and 123,210
after layout on a die of 39,037 um², and it meets every pass criterion
(setup +968.5 ps at WC and +2081.7 ps at BC, hold +40.4 ps and +12.5 ps, no
DRC violation, no unrouted net). It took 8 minutes on four cores. The proof
covers the step clamp, the NCO recursion, the block positions, the window
and tap select and the sideband at P = 8, and the Farrow section, which does
not depend on P. It does not cover the P = 32 netlist.

The open tools were tried on the single section. Yosys read the RTL and the
synthesized section (its cells from their Liberty functions) into one miter
that compares the outputs from the ninth clock on, from a common all-zero
start. yosys-abc's ``dprove`` had no answer when it was stopped after 9
minutes, where the equivalence check took 36 s. The two multipliers differ in structure, so the
sequential sweep finds no inner equivalences to build on. We did not use the
open tools for ``svl_interp``. This was run by hand.

Sub-module checks
~~~~~~~~~~~~~~~~~

The routed netlists of the ``svl_eq`` blocks (``807081d``) and the two
``svl_cpr`` blocks (``c2efcfa``) were copied into the build folder and
checked against the RTL of ``d76219f``. Of the sources that these blocks
read, only ``cfg_cpr_t`` of ``svl_pkg`` changed after ``807081d`` (new
fields of the frequency aid), and none after ``c2efcfa``. No block uses
``cfg_cpr_t``, so the netlists are current. Each check ran with the memory
budget set to 3 GB (``PNR_EQUIV_RSS=3``) and the wall budget of 1800 s, two
threads, outside the memory slots of the shared machine.

.. list-table::
   :header-rows: 1

   * - block
     - parameters
     - cells (routed)
     - result
     - check time
     - make target
   * - ``svl_eq_centroid`` (layout of ``807081d``)
     - none
     - 23,668
     - equivalent
     - 19 s, 0.7 GB
     - ``make pnr-equiv RUN=svl_eq_centroid PNR_EQUIV_RSS=3``
   * - ``svl_eq_stat`` (layout of ``807081d``)
     - P = 32
     - 33,032
     - equivalent
     - 21 s, 0.7 GB
     - ``make pnr-equiv RUN=svl_eq_stat_P32 PNR_EQUIV_RSS=3``
   * - ``svl_eq_adapt`` (layout of ``807081d``)
     - none
     - 129,029
     - equivalent
     - 51 s, 1.6 GB
     - ``make pnr-equiv RUN=svl_eq_adapt PNR_EQUIV_RSS=3``
   * - ``svl_eq_fir`` (layout of ``807081d``)
     - SYMS = 4
     - 176,024
     - no answer, 3,439 points open
     - 30 min (wall budget), 2.3 GB
     - ``make pnr-equiv RUN=svl_eq_fir_S4 PNR_EQUIV_RSS=3``
   * - ``svl_cpr_rotate`` (layout of ``c2efcfa``)
     - P = 32
     - 161,572
     - no answer, memory budget reached
     - 89 s, 2.8 GB
     - ``make pnr-equiv RUN=svl_cpr_rotate_P32 PNR_EQUIV_RSS=3``
   * - ``svl_eq_grad`` (layout of ``807081d``)
     - P = 32
     - 319,805
     - equivalent
     - 25 min, 2.2 GB
     - ``make pnr-equiv RUN=svl_eq_grad_P32 PNR_EQUIV_RSS=3``
   * - ``svl_cpr_vv`` (layout of ``c2efcfa``)
     - P = 32
     - 264,936
     - no answer, 1,907 points open
     - 30 min (wall budget), 2.6 GB
     - ``make pnr-equiv RUN=svl_cpr_vv_P32 PNR_EQUIV_RSS=3``

In two steps
~~~~~~~~~~~~

A block that the direct check cannot decide is proved in two steps with
``make pnr-equiv-steps RUN=<row>``. The first step
(``pnr-equiv-routed``) checks the routed netlist against the netlist that
the layout started from, both read through the cell libraries, with no
hints. The layout keeps the registers and only buffers, resizes and repairs
the logic between them, so this step takes a minute or less. The second
step (``pnr-equiv-synth``) checks the synthesized netlist against the RTL
exactly as ``pnr-equiv`` checks a routed netlist, with the synthesis stages
as hints. Both steps run in the one-way mode, in which every power-up state
of the candidate must behave as some power-up state of the golden, so
together they make the claim of the direct check. The block passes only
when both steps prove equivalence.

A planted fault turns the first AND2 cell of a copy of the candidate into
an OR2 (``pnr-equiv-routed-fault`` and ``pnr-equiv-synth-fault``, which
pass only when the check reports the copy as not equivalent). Both steps
found it on ``svl_eq_grad``, and the first step found it on
``svl_interp``. The second step of ``svl_interp`` was not run with a fault
in the time at hand, because it takes as long as the proof (51 minutes).

.. list-table::
   :header-rows: 1

   * - block
     - parameters
     - routed against synthesized
     - synthesized against RTL
     - planted fault
   * - ``svl_interp`` (layout of ``d76219f``)
     - P = 32
     - equivalent, 40 s, 1.5 GB
     - equivalent, 51 min, 8.5 GB, in a memory slot with
       ``PNR_EQUIV_RSS=10``
     - routed step: found at ``y_o[1270]`` in 95 s
   * - ``svl_eq_grad`` (layout of ``807081d``)
     - P = 32
     - equivalent, 49 s, 1.0 GB
     - equivalent, 17 min, 2.5 GB
     - routed step: found at ``grad_a_o[284]`` in 3 min; synthesized step:
       found at ``grad_a_o[284]`` in 13 min
   * - ``svl_eq_centroid`` (layout of ``807081d``)
     - none
     - equivalent, 5 s, 0.3 GB
     - equivalent, 23 s, 0.6 GB
     - not run
   * - ``svl_eq_fir`` (layout of ``807081d``)
     - SYMS = 4
     - equivalent, 13 s, 0.7 GB
     - no answer, 2,404 points open, 30 min (wall budget), 2.3 GB
     - not run
   * - ``svl_cpr_rotate`` (layout of ``c2efcfa``)
     - P = 32
     - equivalent, 21 s, 0.7 GB
     - equivalent, 138 s, 3.9 GB, in a memory slot with ``PNR_EQUIV_RSS=10``
       (no answer with 3 GB, which ran out after 4 min)
     - not run
   * - ``svl_cpr_vv`` (layout of ``c2efcfa``)
     - P = 32
     - equivalent, 29 s, 0.7 GB
     - no answer, 2,121 points open, 30 min (wall budget), 2.5 GB
     - not run

Checks that can fail
~~~~~~~~~~~~~~~~~~~~

``make pnr-equiv-fault`` turns the first AND2 cell of a copy of the routed
netlist into an OR2 and passes only when the check reports the copy as not
equivalent (exit 1). On the routed ``svl_interp`` at P = 8 the check found
the difference at ``y_o[100]`` after 17 minutes
(``make pnr-equiv-fault UNIT=svl_interp P=8 PNR_EQUIV_WALL=3600``).

An earlier run by hand did the same on the routed ``svl_cpr_loop`` and also
reported the copy as not equivalent.
On the routed section of 2 points the check found the difference at
``data_o[0]`` in 31 s (``make pnr-equiv-fault RUN=svl_cd_section_f2``).
The two steps have fault targets of their own (``pnr-equiv-routed-fault``
and ``pnr-equiv-synth-fault``). On ``svl_interp`` at P = 32 the first step
found the planted difference at ``y_o[1270]`` in 95 s, and on
``svl_eq_grad`` the first step found it at ``grad_a_o[284]`` in 3 minutes
and the second in 13 minutes. The second steps of ``svl_interp``,
``svl_eq_fir`` and ``svl_cpr_rotate`` were not run on a planted fault.

Gate-level simulation
---------------------

The netlists run on the PDK's cell models with timing off, from an unknown
state, with the project's own models for the register file macros.
``GATE_NETLIST`` picks the routed netlist (the default), the synthesized one
(``synth``) or a netlist file. The synthesized netlists are those of
``make pnr-synth`` on ``f75e872``. Those of the sub-modules were made with
the arguments of ``make pnr-synth RUN=<row>`` of the layout run table.

Reset from an unknown start
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The netlist of the whole top is not simulated (see Not run), so the check
covers every unit that drives a control output or a status of ``svl_top``.
Each testbench starts every state element of the netlist unknown, holds every
input other than the clock and the reset at zero, releases the reset after
four clocks and fails on any unknown output of its list in the 64 cycles that
follow. In every testbench but those of ``svl_regs``, ``svl_mon`` and
``svl_demap`` the reset pin also starts unknown and falls before the first
clock edge. ``make netlist-reset GATE_NETLIST=synth`` runs
the units in ``RESET_UNITS`` one after the other.

.. list-table::
   :header-rows: 1

   * - unit
     - netlist
     - outputs checked
     - result
     - make target
   * - ``svl_regs``
     - routed (``9d87f97``) and synthesized, P = 32
     - ``pready_o``, ``pslverr_o``, ``irq_o``, configuration, epoch,
       restart, coefficient write, tap and monitor snapshot strobes
     - known
     - ``make pnr-gate-reset UNIT=svl_regs``, and ``GATE_NETLIST=synth``
       for the synthesized
   * - ``svl_mon``
     - routed (``9d87f97``) and synthesized, P = 32
     - snapshot (the status that the top reads back) and interrupt sources
     - known
     - ``make pnr-gate-reset UNIT=svl_mon``, and ``GATE_NETLIST=synth``
       for the synthesized
   * - ``svl_demap``
     - synthesized, P = 32
     - ``m_axis_tvalid_o``, ``out_epoch_o``, ``drop_o`` and the status
     - known
     - ``make pnr-gate-reset UNIT=svl_demap GATE_NETLIST=synth``
   * - ``svl_fe``
     - synthesized, P = 32
     - sideband and status (``los`` among it)
     - known
     - ``make pnr-gate-reset UNIT=svl_fe GATE_NETLIST=synth``
   * - ``svl_interp``
     - synthesized, P = 32
     - sideband and skip flag
     - known
     - ``make pnr-gate-reset UNIT=svl_interp GATE_NETLIST=synth``
   * - ``svl_interp``
     - routed, P = 8
     - sideband and skip flag
     - known
     - ``make pnr-gate-reset UNIT=svl_interp P=8``
   * - ``svl_ebuf``
     - synthesized, P = 32
     - sideband, parity and status
     - known
     - ``make pnr-gate-reset UNIT=svl_ebuf GATE_NETLIST=synth``
   * - ``svl_tloop``
     - synthesized, P = 32
     - NCO step, load and phase, status (``acq_restart`` among it)
     - known
     - ``make pnr-gate-reset UNIT=svl_tloop GATE_NETLIST=synth``
   * - ``svl_foe``
     - synthesized, P = 32
     - sideband and status, phase outputs while valid
     - known
     - ``make pnr-gate-reset UNIT=svl_foe GATE_NETLIST=synth``
   * - ``svl_foe``
     - routed, P = 8
     - sideband and status, phase outputs while valid
     - known
     - ``make pnr-gate-reset UNIT=svl_foe P=8``
   * - ``svl_pilot``
     - synthesized, P = 32
     - sideband, lock, pilot flags and status
     - known
     - ``make pnr-gate-reset UNIT=svl_pilot GATE_NETLIST=synth``
   * - ``svl_cpr_dpll`` (in ``svl_cpr``)
     - synthesized, P = 32
     - frequency and lock (the status of ``svl_cpr``), clear request
     - known
     - ``make pnr-gate-reset RUN=svl_cpr_dpll_P32 GATE_NETLIST=synth``
   * - ``svl_eq_adapt`` (in ``svl_eq``)
     - synthesized
     - start-up phase, tap load, block number and status (the status of
       ``svl_eq``)
     - known
     - ``make pnr-gate-reset RUN=svl_eq_adapt GATE_NETLIST=synth``
   * - ``svl_eq_centroid`` (in ``svl_eq``)
     - synthesized
     - centroid and its valid flag (outputs of ``svl_eq``)
     - known
     - ``make pnr-gate-reset RUN=svl_eq_centroid GATE_NETLIST=synth``
   * - ``svl_cd_coef`` (in ``svl_cd``)
     - synthesized, N = 128, four copies
     - bank in use (an output of ``svl_cd``)
     - known
     - ``make pnr-gate-reset RUN=svl_cd_coef_N128 GATE_NETLIST=synth``

Read data (``prdata_o``, ``tap_rdata_o`` and ``coef_rdata_o``) are not
checked, because they are only defined after a read. ``ph0_o`` and ``dw_o``
of ``svl_foe`` travel with a block and are checked only while ``side_o`` is
valid, which is never the case with the inputs at zero. ``svl_interp`` drives
no output of the top directly, and it is checked because its sideband and
skip flag drive the elastic buffer.

To see that the check can fail, the reset pins of the 99 reset registers of
the synthesized ``svl_ebuf`` were tied high in a copy. The run then reported
unknown outputs after reset and failed. An earlier run tied the reset pin
of one configuration register of the routed ``svl_regs`` high, with the same
outcome. Both were run by hand, with the copy given as ``GATE_NETLIST``.

Unit tests on netlists
~~~~~~~~~~~~~~~~~~~~~~

A unit test runs on a netlist with the design file list replaced by the
netlist, the cell models and the macro models. These runs are long tests,
outside the CI, and each runs one test of its module (``COCOTB_TESTCASE``)
except the first two rows. The timing testbench holds the netlists of
``svl_interp``, ``svl_ebuf`` and ``svl_tloop``, each given an unused
parameter ``P`` so that the testbench can set it.

.. list-table::
   :header-rows: 1

   * - test
     - unit
     - netlist
     - cells
     - result
     - wall time
     - peak memory
     - make target
   * - ``test_demap`` (4 tests)
     - ``svl_demap``
     - synthesized, P = 32, earlier
     - 190,535 and 35 macros
     - 4 passed
     - 14.8 min
     - 3.3 GB
     - ``make sim-demap_gate GATE_NETLIST=synth``
   * - ``test_pilot`` (3 tests)
     - ``svl_pilot``
     - synthesized, P = 32, earlier
     - 121,146
     - 3 passed
     - 51.2 min
     - 1.9 GB
     - ``make sim-pilot_gate GATE_NETLIST=synth``
   * - ``test_timing.test_loop_bittrue``
     - ``svl_interp``, ``svl_ebuf``, ``svl_tloop``
     - synthesized, P = 32
     - 645,417
     - passed
     - 5.3 min
     - 11.1 GB
     - ``make sim-timing_gate GATE_NETLIST=synth``
   * - ``test_fe.test_deskew``
     - ``svl_fe``
     - synthesized, P = 32
     - 550,527
     - passed
     - 0.7 min
     - 9.5 GB
     - ``make sim-fe_gate GATE_NETLIST=synth``
   * - ``test_foe.test_bit_true``
     - ``svl_foe``
     - routed, P = 8
     - 106,902
     - passed
     - 2.2 min
     - 2.1 GB
     - ``make sim-foe_gate P=8``
   * - ``test_foe.test_bit_true``
     - ``svl_foe``
     - synthesized, P = 32
     - 368,210
     - passed
     - 2.8 min
     - 6.5 GB
     - ``make sim-foe_gate GATE_NETLIST=synth``

The demapper and pilot rows ran on earlier synthesized netlists, before these
two units were laid out, and have not been run on the routed netlists. The
routed ``svl_foe`` is the layout at P = 8, whose test runs 400 clock cycles
in place of 700. The front-end and timing tests start from X here, where their RTL runs start
from random values. The unit tests of ``svl_cd``, ``svl_eq`` and
``svl_cpr`` were not run on netlists (see Not run).

Not run
-------

- The reset check of the whole ``svl_cpr``, ``svl_eq`` and ``svl_cd``. Their
  netlists at P = 32 have 1.0, 2.5 and 2.2 million cells, and none of them
  can be built smaller. The parameter checks of ``svl_cpr`` and ``svl_eq``
  refuse every smaller P that was tried (16 and 24, and also 8 for
  ``svl_eq``), and ``svl_cd`` does not elaborate at P = 8 or 16. The
  sub-modules that drive their status were checked instead (table above).
  Their sidebands come from pipelines in each unit itself, which were not
  checked on a netlist.
- Unit tests on the netlists of ``svl_cd``, ``svl_eq`` and ``svl_cpr``. At
  the 17 to 19 kB a cell of the runs above they would need 17 to 48 GB.
- A top-level test on the synthesized netlist of the whole design. That
  netlist was not built, because synthesis of the whole design at P = 32 does
  not fit the machine (see ``doc/timing.rst``: the units add up to about 7.5
  million cells, and ``svl_eq`` and ``svl_cd`` alone took 7 to 9.5 GB each).
  The top does not elaborate at a P below 32, so no reduced size of it can
  stand in. Its simulation would not fit either. The unit tests on netlists
  took 17 to 19 kB a cell (11.1 GB for the 645,417 cells of the timing
  testbench, 2.05 GB for the 106,902 of the routed ``svl_foe`` at P = 8),
  which gives 130 to 145 GB for the whole design against the 23 GB of the
  machine. The ``svl_foe`` test ran 413 clock cycles in 110 s, so at the
  same rate one clock cycle of the whole design takes about 20 s. The reset
  run alone took 0.25 GB for the same netlist
  (``make pnr-gate-reset UNIT=svl_foe P=8``), which gives some 18 GB for the
  whole design, more than a run on this shared machine may take.
  The top netlist with every unit a black box (``make synth-glue``) renames
  the nets between the units, and the top-level tests read several of them
  (``eb_side``, ``pl_side``, ``epoch``, ``rst_n``), so it cannot run those
  tests either.
- Layout of ``svl_fe``, ``svl_cd``, ``svl_eq`` and ``svl_cpr`` as whole
  units, and of the top glue. These units are laid out by sub-modules, and
  the logic between their sub-modules is not laid out (see Blocks). The
  layouts of ``svl_fe`` and ``svl_cpr`` over hard blocks did not pass (see
  Units over hard blocks). ``svl_cd`` and ``svl_eq`` were not tried that way
  in the time at hand, and ``svl_eq_fir`` at 16 symbols has no layout of its
  own to serve as a block.
  ``svl_interp`` with 444,862 cells, the largest unit that was laid out
  whole, took 70 minutes on four cores with a peak of 6.9 GB in detailed
  routing. ``svl_cd`` and ``svl_eq`` are five to seven times larger.
- ``svl_foe`` at P = 32 (338,501 cells after synthesis for layout). It is
  laid out at P = 8.
- ``svl_eq_fir`` at 16 symbols. It is laid out with four symbols (see
  Blocks and Results).

Summary
-------

``make pnr`` lays out every row of ``syn/pnr/runs.tsv``. ``svl_cpr_loop``,
``svl_interp``, ``svl_ebuf``, ``svl_regs``, ``svl_mon``, ``svl_pilot``,
``svl_demap`` and ``svl_tloop`` are laid out whole at P = 32 and
``svl_foe`` whole at P = 8. ``svl_fe``, ``svl_cd``, ``svl_eq`` and
``svl_cpr`` are laid out by their sub-modules. ``svl_eq_fir`` is laid out
with fewer identical symbols, and ``svl_cd_coef`` and ``svl_cd_cmul`` both
with fewer identical copies and at their size in the small build. Every block
laid out by itself meets the pass criteria. The blocks with more ports than
the die of their cells holds, the two sections of ``svl_cd`` with groups of 2
points and ``svl_cd_coef`` with four copies, are laid out on a die set by
their ports. The rows ``svl_fe_P32`` and ``svl_cpr_P32``, which lay out these
two units whole over their sub-modules as hard blocks, do not pass.
``svl_fe_P32`` routes with no DRC violation and meets setup and hold at both
corners, but its grid reaches none of the blocks' supply pins.
``svl_cpr_P32`` stopped in global placement.
The equivalence of each routed netlist with its RTL is given under
Equivalence.
