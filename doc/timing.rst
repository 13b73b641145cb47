Synthesis and timing
====================

The design is synthesized at the slow ASAP7 corner (SS libraries, RVT cells)
against the one 320 MHz clock on ``clk_i``. The small build is synthesized
unit by unit, and the large build bottom-up from ``syn/hierarchy.tsv``.
Neither build is expected to fit one run in the shared 23 GB of this machine,
since ``svl_eq`` and ``svl_cd`` alone take 7 to 10 GB at P = 32. Synthesis
times setup only.
Hold and the fast corner are timed in layout, for the blocks in Layout and
netlist checks.

Flow
----

========================================= =====================================================
make target                               what it synthesizes
========================================= =====================================================
``make synth-unit UNIT=<module> P=<n>``   one module alone, with ``P`` as its parameter
``make synth-part P=<n> RUN=glue``        ``svl_top`` with every unit a black box
``make synth P=<n>``                      every row of ``syn/hierarchy.tsv`` for that P, then
                                          the table of rows and total
``make synth-part P=<n> RUN=<row>``       one row of ``syn/hierarchy.tsv``
========================================= =====================================================

Each run writes its netlist and reports to ``$(BUILD)/synth/<module>_P<n>/``
(``$(BUILD)/synth/P<n>/<row>/`` for a row of the plan) and prints cells,
worst setup slack and the worst path. ``syn/synth_table.py`` adds the rows
up. A row runs again when its line of the plan, its unit's folder, the shared
sources (``rtl/svl_pkg.sv``, ``rtl/common``) or the constraints change, so in
a new build folder every row runs.

In the bottom-up build most units run whole. ``svl_cd``, ``svl_eq`` and
``svl_cpr`` run by their largest sub-modules. Each unique sub-module runs
once with the parameters of its instance and counts once per instance, and
the unit runs with those sub-modules as black boxes. The glue is ``svl_top`` with
every unit boxed.

Constraints
-----------

``syn/svl.sdc`` holds the constraints of a unit and of the top.

- One clock of 3125 ps on ``clk_i``.
- Every input but the clock has an input delay of 625 ps maximum and 100 ps
  minimum, and every output an output delay of 625 ps maximum and 50 ps
  minimum. The minimum delays are there for layout.
- Paths from ``rst_ni`` and into asynchronous reset pins are false paths,
  because the reset network is not buffered before placement. Layout times
  recovery and removal once the reset tree is built.

Unit boundaries
---------------

The 625 ps budgets add up only where one side of a unit boundary is a
register, because the driving unit may use the period up to 625 ps before
its end and the receiving unit takes the value as arriving 625 ps after the
edge. So we keep logic on one side only wherever the protocol allows it.

- The register block decides its write strobes, write data and snapshot
  pulses in the APB setup phase and registers them at its end, so they reach
  the coefficient banks, the equalizer taps and the monitor from registers.
- The top gives every unit a second synchronizer flop of its own, so the
  glue's part of each reset net is one flop and one inverter on one unit pin.
- The sub-modules of the carrier recovery take the tag pipeline from its
  registers. Stage 0, which the unit forms from its inputs, reaches them as a
  constant, because none of them reads it.

A few paths pass logic on both sides of a boundary by design. For these the
driver's output delay and the receiver's input delay add up to the period,
by port name, in ``syn/svl.sdc`` and ``syn/pnr/svl_pnr.sdc``, so the two unit
runs together time the whole path.

.. list-table:: Budgeted port pairs
   :header-rows: 1

   * - driver
     - receiver
     - due, ps
     - path
   * - ``coef_rdata_o``, ``bank_use_o`` (``svl_cd``), ``tap_rdata_o``
       (``svl_eq``, ``svl_fdeq``)
     - ``coef_rdata_i``, ``cd_bank_use_i``, ``tap_rdata_i`` (``svl_regs``)
     - 625
     - read register or bank in use into the byte merge, read data and swap
       term of ``svl_regs``
   * - ``coef_addr_o``, ``coef_we_o``, ``coef_wdata_o``, ``tap_addr_o``,
       ``tap_wdata_o`` (``svl_regs``)
     - ``coef_addr_i``, ``coef_we_i``, ``coef_wdata_i`` (``svl_cd``),
       ``tap_addr_i``, ``tap_wdata_i`` (``svl_eq``, ``svl_fdeq``)
     - 1000
     - APB address or merged word through ``svl_regs`` into the read
       registers and banks
   * - ``irq_src_o`` (``svl_mon``)
     - ``irq_src_i`` (``svl_regs``)
     - 1000
     - unit status through the edge detectors into the interrupt status
       register

``svl_cd_coef``, which is laid out alone, names the same ports ``rdata_o``,
``bank_use_o``, ``addr_i``, ``we_i`` and ``wdata_i``. Every other input of a
unit is due at 625 ps, and every other output has an output delay of
625 ps.

``make boundary-check`` synthesizes each unit of ``syn/boundary.tsv`` and
fails if a path from a data input reaches an output that the row does not
name, if a budgeted output is not due at its pair's time or if such a path
has negative slack. It also follows the reset pins of every unit in the glue
netlist, and the tag pins of the carrier recovery sub-modules with those
sub-modules boxed, back to a register or a constant within one or two cells
(``syn/boundary_boxes.tsv``).

.. table:: ``make boundary-check``

   ==================== ========= ===================== ======================================
   row                  endpoints worst slack, ps       worst path
   ==================== ========= ===================== ======================================
   ``svl_regs`` P=32    83        +309.2                ``cd_bank_use_i`` to ``coef_we_o``
   ``svl_regs`` P=32 FD 115       +309.2                ``cd_bank_use_i`` to ``coef_we_o``
   ``svl_regs`` P=96    83        +306.3                ``cd_bank_use_i`` to ``coef_we_o``
   ``svl_mon`` P=32     5         +290.9                pilot lock to ``irq_src_o``
   ==================== ========= ===================== ======================================

The boxed rows pass: the 12 reset pins of the glue at P = 32 in both
equalizer builds, each on a net of its own one inverter from its flop, and
the 19,656 tag pin bits of the carrier recovery sub-modules at P = 32, each
a constant or at most two cells from a register.

The ten other units of the small build without the FD equalizer have a
row each and pass with no path from an input to an output. ``svl_fdeq`` and
the units at P = 96 other than ``svl_regs`` are not checked.

A sub-module run alone in the bottom-up build takes ``syn/svl_part.sdc``
instead, with 250 ps on every port, which covers the 218 ps read time of the
register file macros. The unit run times its boxed sub-modules as the
synthesis tool does a box without a timing model, with outputs valid at 0.4
and inputs due at 0.6 of the period.

Settings
--------

- ``svl_cpr`` and ``svl_foe`` are built for a period of 2,750 ps
  (``SYNTH_PERIOD=2750``, and the seventh field of their rows in the plan)
  and still timed against the 3,125 ps clock. Synthesis builds for the clock
  by its own estimate of the layout and gives all spare time to area, which
  in these units leaves long ripple chains that its own report then times
  late (the frequency into the phase register of ``svl_cpr``, the estimate
  difference and the window sums of ``svl_foe``). The option only
  shortens the period that synthesis aims at. The constraints and reports
  are those of every other unit.
- The RAM wrapper ``svl_ram_1r1w`` builds an array of up to 4,096 bits from
  registers and a larger one from the PDK's one-read one-write register file
  macros (``fakeregfile_32x46``, ``_64x64`` and ``_128x64``, chosen by
  depth). Synthesis binds the wrapper's instances to the macros' Liberty
  cells. The demapper's output FIFO takes 35 macros at P = 32 and 105 at
  P = 96, and the equalizer's delay line 39 and 103.
- The wrapper's read data hold the last word read until the next read, in
  both forms. The macros do not promise this (the PDK's model leaves their
  output unknown at a clock edge without a read), so the macro form copies
  the word into a hold register in the cycle after its read and selects the
  copy while no read follows. Where the read enable is tied high, as in the
  equalizer's delay line, synthesis removes the hold.

Each run gives two setup slacks. The report slack times the netlist with an
ideal clock and wires by fan-out, before any repair. The estimate slack adds
wires from a rough placement, port buffers and the clock tree. We treat a
negative report slack as a miss. The estimate slack of a run built for
2,750 ps is taken at that period and is not compared with the report.

Small build
-----------

.. table:: P = 32, one unit a run, ``make synth-unit UNIT=<module> P=32`` and ``make synth-part P=32 RUN=glue``

   =================== ======= ========= ========= ====== ====== =========================================
   module              source  cells     registers report est.   worst path
   =================== ======= ========= ========= ====== ====== =========================================
   ``svl_fe``          bba268d 531,603   55,293    +36    +13    configuration port into fractional deskew
   ``svl_cd``          0275699 2,483,442 463,059   +37.1  +53.7  IFFT rotation product
   ``svl_interp``      3be2be2 419,371   64,923    +94    +391   Farrow Horner step
   ``svl_ebuf``        3be2be2 38,038    7,741     +504   +832   sideband input to the write register
   ``svl_tloop``       74be736 460,942   57,576    +75.8  +53.6  estimator sample copy into a product
   ``svl_eq``          7a2992a 3,025,898 349,575   +149.5 +80.3  configuration port into the reseed count
   ``svl_foe``         8b9afab 353,322   34,747    +119.1 +10.8  input copy into a differential product
   ``svl_cpr``         b1d3a69 1,036,111 230,134   +64.9  -19.1  loop phase into the taken sum
   ``svl_pilot``       3349805 107,010   37,158    +299.6 +387.6 search into the found flag
   ``svl_demap``       77a7602 189,202   20,273    +12.4  +0.3   leaky noise average
   ``svl_regs``        5a71f30 4,659     1,191     +309.2 +220.0 bank in use to coefficient strobe
   ``svl_mon``         5b38adc 3,381     1,068     +290.9 +199.6 pilot lock to interrupt source
   ``svl_top`` glue    5a71f30 45        15        +2922  +267   reset synchronizer into a unit copy
   =================== ======= ========= ========= ====== ====== =========================================

Slacks are in picoseconds. ``svl_cpr`` and ``svl_foe`` are built for
2,750 ps (``make synth-unit UNIT=svl_cpr P=32 SYNTH_PERIOD=2750``, and the
same for ``svl_foe``). The rows add up to
8,653,024 cells, 1,322,753 of them registers, and 74 register file macros
(39 in ``svl_eq``, 35 in ``svl_demap``). This sum of unit runs is the figure
for the whole small build, because ``make synth P=32`` has not been run.

The ``svl_cd`` and ``svl_eq`` rows come from ``make boundary-svl_cd_P32``
and ``make boundary-svl_eq_P32``, which run the same synthesis under the
port pairs.

The ``svl_tloop`` row is the unit with the determinant form of the detector,
which tripled its cells. The rows of earlier commits predate it.

``svl_pilot`` with ``EQ_FD = 1`` (``make synth-unit UNIT=svl_pilot P=32
SYNTH_PARAMS="EQ_FD=1"`` on ``3349805``) has 114,048 cells, 39,345 of them
registers, and +280.9 ps report slack (+305.5 ps estimate) from the search
into the found offset. None of its 20 worst ends is in the realignment. It
was not synthesized at P = 96.

Every unit meets the clock by the report slack, ``svl_cpr`` and ``svl_foe``
only when built for 2,750 ps. ``svl_demap`` has 12 ps to spare on its leaky noise average,
whose subtract and add synthesis builds differently from run to run (41 ps
on ``7ed4991``), so its margin is small in either build. The next end of the
same average has 97 ps. The worst paths of ``svl_fe`` and ``svl_eq`` start
at their configuration ports, which inside ``svl_top`` leave a register of
``svl_regs`` and have more margin. In ``svl_eq`` that path runs through the
correlation guard's test into the reseed count of the adaptation. The worst
path of ``svl_regs`` runs from the CD unit's bank in use to the coefficient
strobe, a budgeted pair due at 1,000 ps (Unit boundaries).

Large build
-----------

.. table:: P = 96, bottom-up, ``make synth P=96`` (one row with ``make synth-part P=96 RUN=<row>``)

   ==================== ===== ========== ========= ====== ========= ====== ====== ==============================================
   row                  count cells      registers macros area um²  report est.   worst path
   ==================== ===== ========== ========= ====== ========= ====== ====== ==============================================
   ``svl_fe``           1     1,460,148  146,809   0      214,583   +266   +20    configuration port into fractional deskew
   ``svl_cd.fft``       2     885,661    200,119   0      140,474   +168   +308   FFT rotation product
   ``svl_cd.ifft``      2     800,728    182,973   0      128,788   +116   +303   IFFT rotation product
   ``svl_cd.bfp``       2     109,556    17,932    0      13,874    +1356  +868   shift to output
   ``svl_cd``           1     1,681,998  187,528   0      233,870   +395   +4     coefficient copy into a product
   ``svl_interp``       1     1,249,225  194,304   0      198,568   +45    +34    Farrow Horner step
   ``svl_ebuf``         1     154,026    23,143    0      19,703    +485   +193   sideband input to the write register
   ``svl_tloop``        1     417,879    53,435    0      61,447    +80    +248   spectral-line estimator
   ``svl_eq.fir``       12    567,568    57,060    0      83,445    +29    +130   filter product of one lane group
   ``svl_eq.grad``      2     783,892    108,072   0      117,034   +513   +666   gradient product
   ``svl_eq.stat``      1     40,481     13,957    0      7,171     +1054  +1375  input square
   ``svl_eq``           1     189,509    48,830    103    53,033    +335.7 +8.6   step shift into the adaptation's tap step
   ``svl_foe``          1     1,042,776  100,076   0      146,046   +124.6 +81.3  estimate difference
   ``svl_cpr.vv``       2     605,914    129,066   0      97,873    +132   +23    fourth power of the symbols
   ``svl_cpr.dpll``     2     322,389    54,734    0      47,180    +138   +26    integral step into the block-start phase
   ``svl_cpr.rotate``   2     360,126    76,720    0      56,810    +528   +9     table input into a rotation product
   ``svl_cpr``          1     513,761    147,254   0      87,471    +399   +144   polar CORDIC of one lane
   ``svl_pilot``        1     246,241    64,016    0      38,275    +98.6  +35.3  search offset into the lock window count
   ``svl_demap``        1     560,869    58,702    105    88,170    +75.3  +14    low-bit carry into the signal mean
   ``svl_regs``         1     4,662      1,191     0      766       +306   +221   bank in use to coefficient strobe
   ``svl_mon``          1     3,381      1,068     0      595       +291   +200   pilot lock to interrupt source
   glue                 1     45         15        0      7         +2922  +267   reset synchronizer into a unit copy
   total                      22,112,349 3,264,280 208    3,355,111 +29
   ==================== ===== ========== ========= ====== ========= ====== ====== ==============================================

Cells, registers and area of a row are for one instance, and the total counts
each instance. The four ``svl_cpr`` rows and ``svl_foe`` are built for 2,750 ps. The rows of
``svl_regs`` and the glue ran on ``5a71f30``, ``svl_mon`` on ``5b38adc``,
those of ``svl_cpr`` on ``689db18``, ``svl_demap`` on ``77a7602``
(``make synth-unit UNIT=svl_demap P=96``, the same run as its row),
``svl_foe`` on ``8b9afab`` (``make synth-part P=96 RUN=svl_foe``, built for
2,750 ps by its row), ``svl_pilot`` on ``3349805`` (``make synth-unit
UNIT=svl_pilot P=96``, also the same run), ``svl_eq.stat`` on ``b9150aa``,
``svl_eq`` on ``7a2992a`` and every other row on ``807081d``.
The ``svl_cpr`` row predates the change that gives its sub-modules the tag
pipeline from its registers, and the ``svl_cd`` row predates the port pairs,
which give its coefficient ports tighter budgets.

Every row meets the clock by the report slack. The tightest is the equalizer's filter lane group
(+29 ps). The output register of ``svl_pilot`` selects among eight shifts of
each input within the same latency, and none of its paths is among the
unit's 20 worst ends, the last of which has +242.9 ps. ``svl_demap`` missed
by 70.6 ps on ``7ed4991``, from the partial sums into the signal mean of its noise
estimate. We now register the carry of the parts' five low bits in the part
stage, and the leaky averages take the mask of their borrow from a register
loaded with the shift. Both keep every result and the latency. The estimate
of +14 ps is on the scaling products of the LLRs. The
worst path of ``svl_eq``, and its estimate of +8.6 ps, run from the
adaptation's step shift through the carry chain of its tap step. The
paths from the boxed FFTs into the coefficient products of ``svl_cd`` start
at the tool's estimate of 0.4 of the period, and none of them is among the
20 worst ends.

Frequency-domain equalizer
--------------------------

The filter path, the banks, the statistics, the taps and the adaptation
engine of ``svl_fdeq`` were synthesized alone with the constraints of a
sub-module (``syn/svl_part.sdc``), because the bank copies inside ``svl_fdeq`` drive the
filter's coefficient port. The banks have no P parameter and ran from a plan
row of their own.

.. table:: ``svl_fdeq`` sub-modules, ``make synth-unit UNIT=<module> P=<n> SYNTH_SDC=syn/svl_part.sdc``

   ========================= ========= ========= ====== ====== ===============================================
   module                    cells     registers report est.   worst path
   ========================= ========= ========= ====== ====== ===============================================
   ``svl_fdeq_filt`` P=32    2,688,430 433,421   +61.8  +59.9  twiddle product of the first inverse section
   ``svl_fdeq_bank`` N=128   181,378   65,537    +1768  +1040  ``filter_i`` into a bank copy
   ``svl_fdeq_bank`` N=256   368,604   131,073   +1874  +1014  ``start_i`` into a bank copy
   ``svl_fdeq_engine`` P=32  1,044,322 143,181   -66.3  +3.4   operand select into a gradient product
   ``svl_fdeq_engine`` P=96  2,203,302 294,294   -87.2  +10.5  operand select into a gradient product
   ``svl_fdeq_stat`` P=32    59,188    12,088    +974   +1298  output symbol into its square
   ``svl_fdeq_stat`` P=96    126,110   20,803    +936   +1034  lag maxima into M
   ``svl_fdeq_taps`` P=32    158,601   25,572    +745   +881   centroid tap copy into its square
   ``svl_fdeq_taps`` P=96    158,430   25,572    +738   +864   centroid tap copy into its square
   ========================= ========= ========= ====== ====== ===============================================

The filter and bank rows ran on ``c5e4ca2``, the engine rows on
``40d8a8d``, the statistics rows on ``ab8a54c`` and the taps rows on
``dd0a104``.

With the unit's constraints (625 ps on every input) the filter path misses
by 163 ps, only on paths from its coefficient port. Each bin product is
formed as two half products added in the next stage, as in the CD
coefficient multiply.

Misses and gaps
---------------

- ``svl_cpr`` built for the clock misses it by 317 ps at P = 32
  (``make synth-unit UNIT=svl_cpr P=32`` on ``c2efcfa``, 1,040,981 cells),
  on a carry chain of about 50 full adders from the frequency into the
  block-start phase. Built for 2,750 ps it meets the clock with 64.9 ps to
  spare (row above). Two RTL rewrites of the loop at the plain
  target gave -78 to -164 ps for the loop alone.
- ``svl_cpr`` at P = 96 has not been synthesized as one unit, because the run
  ran out of memory. It is judged by its four rows above.
- ``svl_eq`` at P = 96 has not been synthesized as one unit, which would take
  about three times the 10.1 GB of the small build. It is judged by its four
  rows above, and the whole unit at P = 32, built from the same lane groups,
  meets the clock with 149.5 ps to spare (``make boundary-svl_eq_P32``).
- The whole design has not been synthesized as one run at either build, and
  the small build has not been run bottom-up (``make synth P=32``).
- The ``svl_tloop`` row at P = 96 predates the determinant form of the
  detector. With it, ``make synth-unit UNIT=svl_tloop P=96`` on ``74be736``
  gives 1,288,879 cells (149,617 registers) and +39.2 ps report slack
  (+179.6 ps estimate) on the estimator's sample copies into the product
  stage.
- ``svl_foe`` built for the clock itself misses by the report slack, by
  42.7 ps at P = 32 from the input valid register through the hold decision
  into the 32-bit adder of the estimate difference, and by 93.4 ps at P = 96
  on the differential products (both on ``8b9afab``, and -54.5 and -134.8 ps
  on the tree before the estimate was held to one turn). Two restructures of
  those paths within the same latency moved the miss into the window sums and
  made it worse (-133.7 and -165.2 ps at P = 32, -234.6 and -186.5 ps at
  P = 96), and were not kept. Built
  for 2,900 ps it gave -6.3 ps at P = 32 and +108.9 ps at P = 96.
- Every figure here but those of ``svl_demap``, ``svl_foe``, ``svl_pilot``,
  ``svl_eq`` and its statistics, and the FD equalizer's engine, statistics and
  taps predates the last logic change to ``svl_pkg``,
  which widened the sideband and configuration structures, and none of the
  others has been run again since.
- ``svl_fdeq_filt`` at P = 96 and ``svl_fdeq`` as a whole unit have not
  been synthesized. The filter path at P = 32 took 7 GB, and P = 96 is about
  twice its size.
- ``svl_fdeq_engine`` misses the clock by the report slack at both builds
  (-66.3 ps at P = 32, -87.2 ps at P = 96) and meets it by the layout
  estimate. The path runs from a copy of the operand select through the
  multiplexer of the error and spectrum operands into a partial product
  register. The same run at P = 32 on ``60578b0``, before the working
  configuration moved into the engine, gave -109.8 ps on the same path with
  1,042,008 cells (142,520 registers).
