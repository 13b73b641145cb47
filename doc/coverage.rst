Coverage
========

We measure line and branch coverage of the RTL on Verilator, running the same
cocotb testbenches as the simulator of record. Each test registered in
``dv/tests/*.mk`` is built with coverage counters by
``dv/run_verilator.py --coverage`` and leaves a ``coverage.dat`` in its test
folder. ``verilator_coverage`` merges the data of all tests and writes two lcov
files, one holding only line points and one holding only branch points.
``dv/coverage/report.py`` reads them, removes the excluded lines and prints the
rates per unit. The cover points of the top-level tests come from
cocotb-coverage, through the ``coverage_<test>.xml`` files beside each results
file.

Running it
----------

.. code-block:: sh

   make coverage BUILD=build_c1
   make coverage BUILD=build_c1 COV_TESTS="fe demap pilot"
   make coverage-report BUILD=build_c1 COV_TESTS="fe demap pilot"

The first line runs every test in ``TESTS``, both builds included. The second
runs a subset. The third merges existing data again without running anything,
for example after an edit to the exclusion list. Builds and test folders go to
``$(BUILD)/coverage``, and the report is also written to
``$(BUILD)/coverage/report.txt`` with every missed line and branch arm.

Pass criteria
-------------

The target passes only when all of the following hold:

- line coverage and branch coverage, each summed over the design in
  ``rtl/svl.f``, are at least 90% after exclusions (``COV_MIN``),
- every run leaves a ``coverage.dat`` and a readable results file,
- every design file that contains procedural code has coverage data,
- every cover point in the test plan has data and every one of its bins is hit.

A unit below 90% is flagged in the table but does not fail the target on its
own. A failing test does not stop the coverage run, because its counters are
still valid. It is listed in the report and judged by ``make test``.

How points are counted
----------------------

A line is covered when any instance in any test executed it. A branch arm is a
``branch`` point of Verilator (``if``, ``else``, ``case`` items and both sides
of ``?:``), identified by its line and kind, and is covered when any instance
took it. Two arms of the same kind on one source line therefore count once.
Verilator places line points in procedural code only. A continuous assignment
carries no line point, although a ``?:`` inside one does get its two branch
arms. Files without procedural code (``svl_top``, ``svl_cd_fft``,
``svl_cd_twiddle_pkg``) therefore have no points, and the datapath built from
``assign`` statements is measured only through its ``?:`` arms. Toggle and
expression coverage are not measured.

Exclusions
----------

Exclusions are listed in ``dv/coverage/exclusions.txt``, one per line, as a file
glob, a regular expression for the first line, an optional one for the last
line, and the reason. An exclusion that no longer matches any line is reported.
The list holds two kinds:

- Constant functions. Functions called only with parameters (``frame_len``,
  ``lat_pilot``, ``lat_total``, the CD twiddle and bit-reversal helpers,
  ``delay_coef``, ``initial_taps``) are evaluated at elaboration, so their
  lines never run in simulation.
- Arms whose statement is a ``return``. Verilator 5.052 never increments the
  counter of a case item or ``if`` arm that consists of a ``return``. On a
  small function called 20 times every such arm read 0. The exclusion hides
  real holes as well, so these arms are not measured: the saturation arms of
  ``round_sat`` and ``sat`` in ``svl_cpr_pkg`` and of ``sat`` in
  ``svl_foe_rot``, and the 257 entries of ``cos_entry`` in ``svl_foe_pkg``.

Assertions add no line or branch points, so no exclusion is needed for them.

Results
-------

The figures below were measured with ``make coverage-report BUILD=build_c1``
on the data of all 35 tests in ``TESTS``, both builds included. Each test ran
through its own ``cov-<test>`` rule, in batches rather than in one
``make coverage``. The coverage build of ``svl_top`` took about 27 minutes on
a loaded machine, and a unit build 2 to 4 minutes.

.. list-table::
   :header-rows: 1

   * - unit
     - lines
     - line rate
     - branch arms
     - branch rate
     - excluded lines
   * - cd
     - 160/160
     - 100.0%
     - 37/37
     - 100.0%
     - 31
   * - common
     - 18/18
     - 100.0%
     - 17/17
     - 100.0%
     - 0
   * - cpr
     - 364/364
     - 100.0%
     - 131/131
     - 100.0%
     - 0
   * - demap
     - 113/113
     - 100.0%
     - 78/78
     - 100.0%
     - 0
   * - eq
     - 183/187
     - 97.9%
     - 114/119
     - 95.8%
     - 5
   * - fe
     - 102/104
     - 98.1%
     - 68/68
     - 100.0%
     - 0
   * - foe
     - 161/161
     - 100.0%
     - 143/143
     - 100.0%
     - 258
   * - mon
     - 22/22
     - 100.0%
     - 8/8
     - 100.0%
     - 0
   * - pilot
     - 254/254
     - 100.0%
     - 184/190
     - 96.8%
     - 0
   * - regs
     - 204/207
     - 98.6%
     - 33/34
     - 97.1%
     - 0
   * - timing
     - 313/315
     - 99.4%
     - 269/271
     - 99.3%
     - 0
   * - top (``svl_pkg``)
     - 0/0
     - none
     - 0/0
     - none
     - 7
   * - total
     - 1894/1905
     - 99.4%
     - 1082/1096
     - 98.7%
     - 301

Line and branch rates meet the 90% target in every unit. The missed points
are listed below, and ``report.txt`` gives each line.

- Saturation arms written as ``if (...) begin return ...; end`` over several
  lines (``svl_eq_fir``, ``svl_eq_adapt``, ``svl_tloop_est``). The exclusion
  pattern matches only one-line arms, so these stay counted although they hit
  the same limit of Verilator and may well be covered.
- Clamp arms of ``svl_fe_dc`` (DC estimate above full scale) and
  ``svl_fe_agc`` (gain below zero).
- Corners of the pilot lock (check counter at full scale, an all-zero PRBS
  state) and the arm of ``svl_pilot`` where neither polarization's pattern
  follows the other's.
- Three ``default`` items of the register decode, which the address checks
  ahead of them should make unreachable, and the P = 96 reset value of
  ``acq_log2``, which only a large-build top-level test would reach.
- Saturation of ``count_q`` in ``svl_eq_adapt``.

Note that the line rates cover procedural code only, so they say little about
the datapath built from continuous assignments.

The target fails on the cover points of the test plan:

.. list-table::
   :header-rows: 1

   * - cover point
     - bins hit
     - bins not hit
   * - ``top.stall_burst``
     - 2/4
     - 1, 2
   * - ``top.eb_idle_in_window``
     - 1/2
     - ``True``
   * - ``top.pol_map``
     - 1/2
     - ``swapped``
   * - ``regs.pslverr``
     - 5/5
     - none
   * - ``regs.strobe``
     - 8/16
     - 0, 2, 5, 7, 9, 11, 12, 14

``test_cpr.test_capture`` and ``test_eq45.test_cma_45`` failed in their
coverage runs as they do in ``make test``, and their data is included.

``svl_pilot_lock.sv`` and ``svl_ebuf.sv`` were edited while the runs were
under way, so their figures merge counters of two versions of each file. One
``make coverage`` avoids this, because every build is remade from the current
sources before its tests run.

Not run: a complete ``make coverage`` in one invocation.
