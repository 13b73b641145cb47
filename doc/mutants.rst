Mutants
=======

The mutants are deliberate test bugs. ``dv/mutants/table.tsv`` holds 30 of them,
drawn by ``dv/mutants/draw.py`` with shuf from a fixed random source, half on
control lines and half on datapath lines, each with one fault from a fixed
operator list. ``make mutants`` applies each row to a copy of the RTL and runs
the unit test named in its row on the simulator. A row counts as killed only
when its test ran and failed; a copy that does not build or a wall-clock
time-out is never a kill. Rows are only ever added, and a row leaves the table
only if it does not build or its line is gone.

Results
-------

Measured with ``make mutants`` and ``make mutants-equiv``.

.. list-table::
   :header-rows: 1

   * - outcome
     - rows
   * - killed by their test
     - 24 (M05 and M15 by tests added for them)
   * - proved equivalent with eqy (``make mutants-equiv``)
     - M26
   * - waived as equivalent, with the reason in ``dv/mutants/waivers.tsv``
     - M02, M13
   * - surviving, listed in ``dv/known_failures.txt``
     - M17, M23, M30

M10 mutates a continuation line of a concurrent assertion in svl_eq rather
than design logic. The draw does not yet skip such lines.
