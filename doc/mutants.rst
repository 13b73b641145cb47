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

Thirteen rows left the table because the RTL they pointed at was rewritten
(M01, M04, M06, M07, M08, M15, M18, M19, M20, M28, M29, M30 and M39, the last
when the acquisition time-out reworked the restart of ``svl_tloop``). They are
kept in ``dv/mutants/retired.tsv``, their ids are not reused, and later draws
added M31 to M42 and M43 to bring the table back to 30. A survivor may name
another unit test that kills it: M31 and M37 name ``tlock``, the
lock-detector test of the timing group.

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
     - 22, among them M23 by a new test and M43 from the latest draw
   * - proved equivalent (``make mutants-equiv``)
     - M17, M26
   * - waived as equivalent, with the reason in ``dv/mutants/waivers.tsv``
     - M02, M13
   * - surviving, listed in ``dv/known_failures.txt``
     - M31, M37, M38, M40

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
  restarts the loop on an input of zeros with 8-block windows, where every
  window after the restart must read 65535, but it does not catch the mutant,
  neither in its module nor run alone (``make mutants``), so M37 still
  survives.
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

On the present source M03 and M43 were run and killed, and M31 and M37
survived (``make mutants``, with a wall-clock guard of 30 minutes a run,
because the lock tests now include starts that time out). The other rows keep
the outcome of the earlier runs and run again with every CI run. Rows drawn before the change of the draw
are kept, so M10 still mutates a continuation line of an assertion.
