Mutants
=======

The mutants are deliberate test bugs. ``dv/mutants/table.tsv`` holds 30 of them,
drawn by ``dv/mutants/draw.py`` with shuf from a fixed random source, half on
control lines and half on datapath lines, each with one fault from a fixed
operator list. Lines inside a multi-line assertion are no candidates, because
a fault in a property changes no logic. ``make mutants`` applies each row to a copy of the RTL and runs
the unit test named in its row on the simulator. A row counts as killed only
when its test ran and failed; a copy that does not build or a wall-clock
time-out is never a kill. Rows are only ever added, and a row leaves the table
only if it does not build or its line is gone.

Twelve rows left the table because the RTL they pointed at was rewritten
(M01, M04, M06, M07, M08, M15, M18, M19, M20, M28, M29, M30). They are kept in
``dv/mutants/retired.tsv``, their ids are not reused, and a second draw added
M31 to M42 to bring the table back to 30. A survivor may name another unit
test that kills it: M31, M37 and M39 name ``tlock``, the lock-detector test of
the timing group.

Equivalence proofs
------------------

A survivor that no test can reach is proved equivalent to the RTL instead of
being waived. ``make mutants-equiv`` takes each row of
``dv/mutants/equivalent.tsv``, synthesizes the mutated copy of the module
named there and checks it against the unmutated RTL with the equivalence
checker. The check is sequential and starts from reset: both designs are
taken through one clock with ``rst_ni`` low, and from then on every output
must agree for every input sequence. A module without a reset input is
compared once its pipeline has settled. Only a finished proof counts. A
difference, an undecided search at the end of the time budget (1,200 s by
default) or a run that does not start leaves the row failing. The commands
are in ``tools/equiv.mk``.

Some rows are proved at a smaller ``P`` than the builds use, because the
checker did not finish the full-size module within its budget. The mutated
line does not depend on ``P`` in those rows, but the proof holds for the
parameter named in the row only.

Results
-------

Measured with ``make mutants`` and ``make mutants-equiv``.

.. list-table::
   :header-rows: 1

   * - outcome
     - rows
   * - killed by their test
     - 22, among them M23 and M37 by new tests
   * - proved equivalent (``make mutants-equiv``)
     - M17, M26
   * - waived as equivalent, with the reason in ``dv/mutants/waivers.tsv``
     - M02, M13
   * - surviving, listed in ``dv/known_failures.txt``
     - M31, M38, M40

Six rows survived the earlier runs. Their outcome is as follows.

- M23 sets the reset value of the CD coefficient read-back register to all
  ones. The register is reloaded at every clock, so the value shows only in
  the first cycle after reset, before the first clock edge. The unit
  specification makes the read-back return the zero word of the banks there,
  and ``test_cd.test_readback_after_reset`` now samples that cycle too. It
  kills M23.
- M37 leaves the midpoint sum of the lock detector at all ones after a
  restart instead of zero. On a real signal this is one LSB of a sum far
  above 2^16 and does not move the metric. ``test_tlock.test_restart_in_silence``
  restarts the loop on an input of zeros with 8-block windows. Every window
  after the restart is then empty and must read 65535, and the detector's own
  check that the midpoint sum never exceeds the total fails on the mutant,
  which kills it.
- M17 is proved equivalent on ``svl_pilot_lock`` at P = 32. The window error
  count is reloaded on every entry to lock before anything reads it.
- M31, M38 and M40 were not proved and stay in ``dv/known_failures.txt``.
  Each changes the reset value of a register that is reloaded before it is
  read (``lock_off_q`` in ``svl_tloop``, ``tag_q`` in ``svl_fe_dc``,
  ``err_limit_q`` in ``svl_pilot``), and no port or register shows that value,
  so no test can reach them. The equivalence checker ran out of its budget on
  each: M31 on ``svl_tloop`` at P = 32 and P = 4, M38 on ``svl_fe_dc`` at
  P = 32 and P = 4, the latter also with unreset registers coupled between the
  two designs, and M40 on ``svl_pilot`` at P = 8. It found no difference in
  any of these runs, but an undecided run is no proof. eqy did not finish M31 on ``svl_tloop`` at P = 4
  within 720 s, and an earlier eqy run did not prove M38 or M40.

M26 changes an arithmetic shift into a logical one where the cast that
follows drops every bit in which the two differ. The equivalence checker did
not decide it within 1,200 s on ``svl_foe_rot`` at P = 4, where the
multipliers of the derotation lie on both sides of the mutated line, so
``make mutants-equiv`` proves that row with eqy, which compares the two
designs fragment by fragment. The row names eqy in its last column.

The last ``make mutants`` run was made with ``MUTANT_JOBS=2`` on a shared,
heavily loaded machine. The ``tlock`` runs of M31 and M37 reached the
900 s limit there and count as failures of that run, so M37's kill comes from
a run of ``test_tlock.test_restart_in_silence`` alone
(``COCOTB_TEST_FILTER=test_restart_in_silence``), which fails on the mutant
through the detector's assertion. On the source of that run the timing
loop's configuration word in the package had gained ``acq_timeout`` and the
loop model had not yet, so the older tests of ``timing`` and ``tlock`` failed
before any mutant was applied. The kills of M03, M16, M39 and M41 in that run
therefore say nothing. The present loop model carries ``acq_timeout``, but
``make mutants`` has not been run again on the present source. Rows drawn before the change of the draw
are kept, so M10 still mutates a continuation line of an assertion.
