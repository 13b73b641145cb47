Formal proofs
=============

We prove three properties of the design that simulation covers poorly: the
elastic buffer neither loses nor duplicates samples and keeps its idle
pattern, a register commit is atomic, and pilot lock is never taken early.
Each proof reads one unit at a small size with a harness that drives its
inputs under stated assumptions. The properties sit in checker modules that
are bound into the unit, so the same checkers also run in simulation.

``make formal`` runs every proof and the simulations below, and fails when any
proof fails or stays undecided or when a cover statement is not reached. Each
proof has a prove task (k-induction) and a cover task. A cover task shows that
the checked situation is reachable under the harness assumptions, to avoid a
proof that passes because the assumptions exclude the behaviour.

Checkers and proofs
-------------------

.. list-table::
   :header-rows: 1

   * - unit
     - checker
     - harness
     - size
     - engine
     - induction depth
     - cover depth
   * - ``svl_ebuf``
     - ``formal/svl_ebuf_check.sv``
     - ``formal/svl_ebuf_formal.sv``
     - P = 4
     - smtbmc, Bitwuzla
     - 12
     - 30
   * - ``svl_regs``
     - ``formal/svl_regs_check.sv``
     - ``formal/svl_regs_formal.sv``
     - P = 4
     - smtbmc, Bitwuzla
     - 4
     - 16
   * - ``svl_pilot_lock``
     - ``formal/svl_pilot_lock_check.sv``
     - ``formal/svl_pilot_lock_formal.sv``
     - P = 4
     - smtbmc, Bitwuzla
     - 8
     - 24

P = 4 is the smallest size that we tried, and all three units elaborate there.
Every prove task ends in a successful k-induction, so the properties hold in
every reachable state and not only up to the depth. The depth is the
induction length that sufficed.

Every property is written once as an immediate assertion under ``FORMAL``
(Yosys takes no concurrent SVA) and once as a concurrent assertion through the
``SVL_ASSERT`` macro, from the same expression.

Elastic buffer
~~~~~~~~~~~~~~

The checker keeps its own count of samples written (2P per valid block, 2P-1
with ``skip_i``) and of samples read (2P per output block). It also follows
one input sample at a time by its stream index and checks that it leaves in
the right output block, at the right lane, with its value on both
polarizations. The proof picks the lane of each followed sample freely, and
simulation takes it from the low bits of the counters.

.. list-table::
   :header-rows: 1

   * - name
     - property
   * - ``order``
     - a followed sample leaves at stream index ``rd_count - 2P + lane`` with its input value
   * - ``slot``, ``pending``
     - induction lemmas that place a followed sample, until it is emitted, in buffer slot index minus ``rd_count``
   * - ``conserve``
     - ``stat_o.wr_count - stat_o.rd_count`` equals ``stat_o.fill``
   * - ``written``
     - ``stat_o.wr_count`` equals the checker's count of written samples
   * - ``read``
     - ``stat_o.rd_count`` equals the checker's count of output blocks times 2P
   * - ``fill_bound``
     - ``stat_o.fill < 4P``
   * - ``no_double_idle``
     - no two adjacent idle output cycles
   * - ``idle_spacing``
     - two idle output cycles are at least 2P cycles apart
   * - covers
     - a followed sample leaves at a lane other than 0, a second idle is judged

The idle rules are judged only from the first emission on and while every
input block is valid, because the unit specification gives them only then. An
idle output cycle is judged when the input was valid in the two cycles before
it. The harness asserts reset in the first cycle and allows ``skip_i`` only
with a valid input block. Valid and skip are otherwise free, so every skip
pattern at up to one skip per block is covered, which includes the
interpolator's. The proof also uses the unit's own immediate assertions
(``f_armed_fill``, ``f_idle_fill``) as induction lemmas.

Register commit
~~~~~~~~~~~~~~~

The checker decodes an accepted commit from the bus (a completed write to
``CTRL`` with byte 0 enabled, ``COMMIT`` set and ``pslverr_o`` low) and keeps
its own commit-pending flag, set by an accepted commit and cleared when
``out_epoch_i`` equals ``epoch_o``.

.. list-table::
   :header-rows: 1

   * - name
     - property
   * - ``hold``
     - ``cfg_o`` changes only in the cycle after an accepted commit
   * - ``load``
     - after a commit, ``cfg_o`` equals the shadow of the commit cycle, bank select aside
   * - ``bank``
     - after a commit, the bank select toggles exactly when ``SWAP`` was written
   * - ``epoch``
     - ``epoch_o`` toggles exactly in the cycle after an accepted commit
   * - ``refuse``
     - a commit while pending completes with ``pslverr_o``
   * - ``accept``
     - a commit while not pending completes without ``pslverr_o``
   * - ``pending``
     - the unit's pending flag equals the checker's
   * - ``coef_bank``
     - a coefficient write never goes to the bank in use by the CD unit or to the active bank
   * - ``snapshot``, ``tap_snapshot``
     - ``snapshot_o`` and ``tap_snap_o`` are high exactly in the access cycle of an accepted
       ``CTRL`` write with ``SNAPSHOT`` or ``TAP_SNAPSHOT`` set
   * - covers
     - a second accepted commit, a refused commit, a coefficient write after a swap, a
       snapshot while a commit is pending

The harness is a legal APB4 master (setup then access, address and data held
until ``pready_o``) and a CD unit whose bank in use only ever moves to the
active bank select. ``out_epoch_i``, the snapshot, tap, LOS and interrupt
inputs are free.

Pilot lock
~~~~~~~~~~

The proof covers one lock state machine (``svl_pilot_lock``) with its slip
path. The checker finds the pilots at the tracked offset from ``pos_i``,
``spacing_i`` and the offset, and counts them from the block that moves the
machine from SEARCH to VERIFY.

.. list-table::
   :header-rows: 1

   * - name
     - property
   * - ``lock_count``
     - lock is taken only after at least ``5 + max(L, 6)`` pilots in VERIFY
   * - ``lock_on_block``
     - lock is taken only on a valid block without restart
   * - ``restart_drops``
     - lock is low in the cycle after a restart
   * - ``prbs_nonzero``
     - the PRBS window is never all-zero while locked
   * - ``count_match``, ``fill_first``
     - induction lemmas relating the count to the unit's fill and check counters
   * - ``off_hot``
     - induction lemma: the one-hot copy of the offset that selects the pilots
       equals the offset
   * - ``pend_locked``, ``pend_new``
     - a pilot rotation is pending only while locked, and it differs from the
       rotation in force
   * - ``slip_pending``
     - a slip on a valid block needs a rotation that was pending, in lock,
       before that block
   * - ``slip_reach``
     - a slip reaches back at least one block and at most ``ceil(256/P)``
       blocks
   * - ``rotation_by_slip``
     - in lock the rotation changes only with a slip or a change inside the
       block
   * - ``slip_count``
     - the slip count rises by one for each slip and each change inside a
       block, and saturates at 65535
   * - ``lock``, ``slip`` (covers)
     - lock is taken, and a slip is made in lock

The harness holds spacing, lock count and error limit constant after reset
(they change only together with a restart in ``svl_pilot``), keeps spacing
within 32 to 256, and keeps ``pos_i`` and ``found_off_i`` inside the grid. The
quadrants, ``valid_i``, ``restart_i`` and ``found_i`` are free. The proof
reads the unit's own source, unchanged.

Simulation of the checkers
--------------------------

``make formal-sva`` binds the three checkers into existing tests and runs them
in the simulator of record. We checked that each binding is active by
breaking one property per checker in a scratch copy, which made the run fail.

.. list-table::
   :header-rows: 1

   * - target
     - test reused
     - checkers active
   * - ``sim-sva_timing``
     - ``timing`` (timing loop, interpolator and elastic buffer, P = 32)
     - elastic buffer
   * - ``sim-sva_regs``
     - ``regs`` (top level, P = 32)
     - all three
   * - ``sim-sva_pilot``
     - ``pilot_sync`` (P = 32)
     - pilot lock

Results
-------

.. list-table::
   :header-rows: 1

   * - target
     - result
   * - ``make formal-ebuf``
     - k-induction passes at depth 12, both covers reached (step 14 at most)
   * - ``make formal-regs``
     - k-induction passes at depth 4, all four covers reached (step 5)
   * - ``make formal-pilot``
     - k-induction passes at depth 8, lock reached (step 13) and a slip in
       lock (step 15)
   * - ``make formal-sva``
     - the three tests pass with the checkers bound

Each proof was also run against a scratch copy of the unit with one line
broken (the buffer shift, the pending clear, the lock threshold), and each
such run failed.

What is left out
----------------

- In the elastic buffer proof the lane of a followed sample is taken from the
  low bits of the last input sample, so a followed sample in the last lane has
  those bits fixed. The epoch bit of each slot is not followed.
- Whether a pilot matches the PRBS recurrence is not checked by the pilot
  proof. It counts pilots in VERIFY, but the alive mask is the unit's own.
- Stage one of the pilot search, the X/Y assignment and the pilot flags of
  ``svl_pilot`` are not in a proof. A lock needs at least 11 pilots, which
  takes more than 88 blocks at P = 4 with the real grid position, too deep for
  the whole unit.
- The register proof treats the CD bank in use as an input, and the swap
  timing inside the CD unit is left to simulation.
- No proof runs at P = 32 or P = 96.
