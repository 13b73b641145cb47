Coverage
========

We measure line and branch coverage of the RTL on Verilator, running the same
cocotb testbenches as the simulator of record. A test built for Verilator gets
coverage counters from ``dv/run_verilator.py --coverage`` and leaves a
``coverage.dat`` in its test folder. ``verilator_coverage`` merges the data
and writes two lcov files, one holding only line points and one holding only
branch points. ``dv/coverage/report.py`` reads them, removes the excluded lines
and prints the rates per unit. The cover points come from cocotb-coverage,
through the ``coverage_<test>.xml`` files beside each results file, and are
read from the runs on both simulators.

In CI only the tests in ``COV_TESTS`` (set in the ``Makefile``) run on
Verilator. They are small-build tests, picked from the coverage data of a run
of every test on Verilator so that together they reach every line and branch
arm that the small-build runs of all tests reached. For the FD builds the set
adds the whole ``svl_fdeq`` (``fdeq``), the FD registers (``regs_fd``) and the
FD pilot realignment (``pilot_fd``). The FD error return of ``svl_cpr``
(``cpr_fd``) and the determinant form (``tloop_det``) are not in the set,
for their CPU time. On the data of one run of
every test, ``make coverage-report`` gave 98.9% of lines and 97.9% of branch
arms for the set, against 99.3% and 98.6% for all tests. The difference is the code that only the large-build runs
reach. ``make test-verilator`` runs every test in ``TESTS`` on Verilator,
outside CI. The top's model is compiled without C++ optimization (see the
``Makefile``).

Running it
----------

.. code-block:: sh

   make sim-verilator-fe sim-verilator-demap BUILD=build_c1
   make coverage-report BUILD=build_c1 COV_TESTS="fe demap"

The first line runs tests on Verilator with coverage. The second merges the
data of the named tests and reports, without running anything, for example
after an edit to the exclusion list. ``make test`` runs every test of
``COV_TESTS`` on Verilator, and ``make ci`` reports on them. The coverage data
stays in the Verilator test folders under ``$(BUILD)/verilator``, and the
report is also written to ``$(BUILD)/verilator/report.txt`` with every missed
line and branch arm.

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
arms. Files without procedural code (``svl_top``, ``svl_fft``,
``svl_fft_twiddle_pkg``) therefore have no points, and the datapath built from
``assign`` statements is measured only through its ``?:`` arms. Toggle and
expression coverage are not measured.

Exclusions
----------

Exclusions are listed in ``dv/coverage/exclusions.txt``, one per line, as a file
glob, a regular expression for the first line, an optional one for the last
line, and the reason. An exclusion that no longer matches any line is reported.
The list holds four kinds:

- Constant functions. Functions called only with parameters (``frame_len``,
  ``lat_pilot``, ``lat_total``, the CD twiddle and bit-reversal helpers,
  ``delay_coef``, ``initial_taps`` and the level counts of the CPR
  carry-save tree) are evaluated at elaboration, so their
  lines never run in simulation.
- Arms whose statement is a ``return``. Verilator 5.052 never increments the
  counter of a case item or ``if`` arm that consists of a ``return``. On a
  small function called 20 times every such arm read 0. The exclusion hides
  real holes as well, so these arms are not measured: the saturation arms of
  ``round_sat`` and ``sat`` in ``svl_cpr_pkg`` and of ``sat`` in
  ``svl_foe_rot``, and the 257 entries of ``cos_entry`` in ``svl_foe_pkg``.
- The flop branch of ``svl_ram_1r1w``. Every RAM of both builds holds more
  than 4,096 bits and maps to the register-file macros, so that branch is never
  elaborated.
- The clamp of the slip rewrite in ``svl_pilot_lock``. Pilots at one offset
  are at most 256 symbols apart, so a confirmed slip never reaches further
  back than the records. Only the formal harness drives pilots off the grid.

Assertions add no line or branch points, so no exclusion is needed for them.

Results
-------

In the CI run of ``93f6210`` (``make ci``), ``make coverage-report`` gave
98.8% of lines and 97.0% of branch arms over the runs of ``COV_TESTS``
(97.8% of branch arms on the release tree, before the FD equalizer joined the
set), both above the 90% target, and every bin of every cover point of the test plan was
hit. The tests that fail today ran in the coverage build as well, and their
data is included.

The missed points are listed in ``report.txt``. Most are of these kinds:

- Saturation arms written as ``if (...) begin return ...; end`` over several
  lines (``svl_eq_fir``, ``svl_eq_adapt``, ``svl_tloop_est``). The exclusion
  pattern matches only one-line arms, so these stay counted although they hit
  the same limit of Verilator and may well be covered.
- Clamp arms of ``svl_fe_dc`` and ``svl_fe_agc`` and the saturation of the
  demapper's noise estimate.
- Corners of the pilot lock (check counter at full scale, an all-zero PRBS
  state) and the arm of ``svl_pilot`` where neither polarization's pattern
  follows the other's.
- ``default`` items of the register decode, which the address checks ahead of
  them should make unreachable.

Note that the line rates cover procedural code only, so they say little about
the datapath built from continuous assignments.
