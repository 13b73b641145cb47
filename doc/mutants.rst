Mutants
=======

The mutants are deliberate test bugs, one-line faults of the RTL that the
tests must catch. ``dv/mutants/table.tsv`` holds 30 of them,
drawn by ``dv/mutants/draw.py`` with shuf from a fixed random source, half on
control lines and half on datapath lines, each with one fault from a fixed
operator list. Lines inside a multi-line assertion are no candidates, because
a fault in a property changes no logic. Rows are only ever added, and a row
leaves the table only if it does not build or its line is gone.

Runs
----

``make mutants`` applies each row to a copy of the RTL and runs the unit test
named in its row on the simulator. A row counts as killed only when its test
ran and failed, through a failed check or an assertion. A copy that does not
build or a wall-clock time-out (30 minutes a run) is never a kill. The unit
testbenches have no cycle watchdog, so a hung run ends at that limit and
fails its row.

``dv/mutants/killers.tsv`` names, for each killed row, the tests of its module
that fail on it, and the run selects only those tests. A row without an entry
there runs its whole module, as the two waived rows do. A row proved
equivalent by ``make mutants-equiv`` is not simulated at all, because no test
can kill it and the proof runs again in every CI run. When a change of the RTL
or of a test lets a selected test pass on its mutant, the row fails, and the
entry must then name another test that kills it.

Thirteen rows left the table because the RTL they pointed at was rewritten
(M01, M04, M06, M07, M08, M15, M18, M19, M20, M28, M29, M30 and M39). They
are kept in ``dv/mutants/retired.tsv``, their ids are not reused, and later draws
added M31 to M42 and M43 to bring the table back to 30. Once the tests of
``svl_fdeq`` passed, ``draw.py --unit rtl/fdeq`` added ten rows drawn from
that folder alone (M44 to M53, five of them control lines), and M51 left
again when the engine's product sum was rewritten. A row may name
another unit test than the one of its file. M37 names ``tlock_window``, a
test of the timing group written for it. Rows drawn before the change of the
draw are kept, so M10 still mutates a continuation line of an assertion.

Equivalence proofs
------------------

A survivor that no test can reach is proved equivalent to the RTL instead of
being waived. ``make mutants-equiv`` takes each row of
``dv/mutants/equivalent.tsv`` and proves it with the checker named there. Only
a finished proof counts. A difference, an undecided search, a bounded result
or a run that does not start leaves the row failing.

- The equivalence checker synthesizes the mutated copy of the module and
  checks it against the unmutated RTL, sequentially from reset. Both designs
  are taken through one clock with ``rst_ni`` low, and from then on every
  output must agree for every input sequence. A module without a reset input
  is compared once its pipeline has settled. Its time budget is 1,200 s, and
  its commands are in ``tools/equiv.mk``.
- eqy compares the two designs fragment by fragment. It proves M26, which the
  equivalence checker did not decide within 1,200 s on ``svl_foe_rot`` at
  P = 4, where the multipliers of the derotation lie on both sides of the
  mutated line.
- A miter proves the rows on which both ran out of budget (below).

Miter proofs
~~~~~~~~~~~~

The miter holds the unmutated module as ``u_gold`` and the mutated copy as
``u_mutant``, both driven by the same inputs, and asserts that every output is
equal in every cycle from reset. ``dv/mutants/miter.py`` writes the mutated
copy under the name ``<module>_mutant`` and the miter itself, with the ports
of the module's flattened netlist, and runs SymbiYosys (``smtbmc`` with
bitwuzla) on it. ``make mutants-equiv`` runs them.

Output equality alone is not inductive, because a register inside the module
can differ between the copies for many cycles before an output shows it. The
induction is therefore strengthened by register correspondence. ``miter.py``
reads the flattened netlist of the unmutated module and asserts every
register bit equal in both copies, under the first name that holds it. A
register bit without a name would be neither compared nor assumed equal at
power-up, which can only make the induction fail. The row in
``equivalent.tsv`` names the registers that may differ. They are left
out of that list, and ``formal/mutants/<module>_invariants.svh``, which the
miter includes, states their own invariants instead, each one asserted and so
proved with the rest:

.. list-table::
   :header-rows: 1

   * - row
     - registers that may differ
     - invariant
   * - M31
     - ``lock_off_q`` and the threshold copies in the lock detector's
       pipeline (``power_tag_q``, the adder tree's tags, ``limits_q``)
     - ``lock_off_q`` is equal once ``loop_loaded_q`` is set, and every copy
       is equal wherever its block or window is valid
   * - M38
     - ``tag_q`` and the adder tree behind it (tags and sums)
     - ``tag_q`` is equal wherever ``stat_valid_q`` is set, and every tree
       stage holds the same sum and tag wherever its valid bit is set
   * - M40
     - ``err_limit_q`` and ``err_limit_stage_q``
     - ``err_limit_q`` is equal once ``loaded_q`` is set, and every stage is
       equal wherever its ``valid_q`` bit is set

Both copies start in reset. A register without a reset is not touched by the
mutation, so it powers up with the same value in both copies, and that is
the one assumption on the state. Each miter runs two tasks.

- The run task releases the reset after the first cycle. Its base case covers
  the reset cycle and the first cycle after it.
- The reset task keeps the reset asserted in every cycle. Its base case
  covers the reset cycle.

Both tasks read one elaboration of the miter and tie its ``held_i`` input
low or high.
A cycle in reset shows every reset register at its reset value, whatever
came before, so any trace that mixes reset and run cycles passes only through
states and steps that one of the tasks checks, provided that each induction
closes with one earlier cycle. ``miter.py`` counts a task as passed only then.
Keeping the reset input constant across the induction step lets the solver
substitute the asserted equalities. With the reset left free, the induction of
M31 had not finished when it was stopped after 12 minutes.

Each miter is proved at the smallest size that its module accepts. The lock
and Gardner detectors of ``svl_tloop`` check their adder-tree depth, which
holds for P = 32 and for P from 33 to 127 only, and the block statistics of
``svl_fe_dc`` need P = 32 or more, so both are proved at P = 32.
``svl_pilot`` is proved at P = 4. A proof holds for the size named in its row
only, although none of the mutated lines depends on ``P``.

As a check of the flow, a fault that does reach an output (the offset of
``svl_fe_dc`` forced to all ones while ``en_i`` is low) was run through the
same miter. The run task failed its base case on the output assertion, one
cycle after reset.

Results
-------

Measured with ``make mutants`` and ``make mutants-equiv``.

.. list-table::
   :header-rows: 1

   * - outcome
     - rows
   * - killed by their test
     - 29, among them M23, M37, M44 and M50 by tests written for them
   * - proved equivalent (``make mutants-equiv``)
     - M17, M26, M31, M38, M40, M45, M52
   * - waived as equivalent, with the reason in ``dv/mutants/waivers.tsv``
     - M02, M13
   * - surviving, listed in the known issues
     - M48

Eleven rows survived their unit tests when first run. Their outcome is as
follows.

.. list-table::
   :header-rows: 1

   * - row
     - fault
     - result
   * - M17
     - window error count of ``svl_pilot_lock`` reset to all ones
     - proved equivalent by the equivalence checker at P = 32
   * - M23
     - reset value of the CD coefficient read-back register set to all ones
     - killed by ``test_cd.test_readback_after_reset``
   * - M31
     - reset value of ``lock_off_q`` in ``svl_tloop`` set to all ones
     - proved equivalent by the miter at P = 32, induction of depth 1 in both
       tasks
   * - M37
     - midpoint sum of the lock detector left at all ones by a restart
     - killed by ``test_tlock_window.test_window_after_restart``
   * - M38
     - reset value of the step tag ``tag_q`` in ``svl_fe_dc`` set to all ones
     - proved equivalent by the miter at P = 32, induction of depth 1 in both
       tasks
   * - M40
     - reset value of ``err_limit_q`` in ``svl_pilot`` set to all ones
     - proved equivalent by the miter at P = 8, induction of depth 1 in both
       tasks. The unit no longer elaborates at P = 4, because the block must
       hold the realignment reach of 7 symbols
   * - M44
     - count of the correlation decisions of ``svl_fdeq_stat`` starting at
       all ones
     - killed by ``test_fdeq.test_correlation_threshold``, whose guard
       closes exactly at its limit and one step above it
   * - M45
     - reset value of the epoch copy of ``svl_fdeq_stat`` set to one
     - proved equivalent by the miter at P = 32, with the epoch left free
   * - M48
     - empty flag of the statistics FIFO always low
     - survives: the flag feeds only the engine's underflow assertion
   * - M50
     - an update epoch change of its own update taken as another one
     - killed by ``test_fdeq.test_tap_write_on_seed``
   * - M52
     - top bit of a dispersion term set to one
     - proved equivalent by the miter at P = 32, because the 21-bit sum of
       32 lanes wraps the extra bits away

- M23 shows only in the first cycle after reset, because the read-back
  register is reloaded at every clock. The unit specification makes the
  read-back return the zero word of the banks there, and the test samples
  that cycle.
- M37 makes the first lock window after a restart one short in ``MID``. On a
  real signal this is one LSB of a sum far above 2^16 and does not move the
  metric. ``test_tlock.test_restart_in_silence`` restarts the loop on an
  input of zeros, where no window ends after the restart before the run does,
  and an empty window reads 65535 with either sum. The new test tracks without
  acquisition on an input of a few LSB with 4-block windows, so ``TOT`` stays
  below 2^16 and one unit of ``MID`` moves the metric by about 16. It checks
  every window before and after a restart against the metric formula of the
  specification on ``stat_o.lock_metric``, and then against the loop model.
  On M37 the first window after the restart reads 31969 instead of 31986.
- M31, M38 and M40 each change the reset value of a register that is
  reloaded before any block reads it, and no port or register shows that
  value. The equivalence checker ran out of its budget on each (M31 on
  ``svl_tloop`` at P = 32 and P = 4, M38 on ``svl_fe_dc`` at P = 32 and
  P = 4, M40 on ``svl_pilot`` at P = 8), and eqy did not finish M31 on
  ``svl_tloop`` at P = 4 within 720 s. The miters prove all three.

CPU time
--------

Measured with ``/usr/bin/time -v`` on the make targets, on a machine shared
with other jobs, ``make mutants`` took 111 s and ``make mutants-equiv`` 576 s
of CPU time. ``make mutants-equiv`` prints the CPU time of each row. The
miters take 12 s (M38), 71 s (M31) and 266 s (M40), elaboration included
(351 s in all). In M40 about 100 s of it is the
elaboration of ``svl_pilot`` and the miter and the rest is the solver.
These figures predate the move of M40 from P = 4 to P = 8, after which its
row alone took 304 s (``dv/mutants/equiv.py --ids M40``, the script of
``make mutants-equiv``).
