svl_ebuf
========

The elastic buffer regroups the interpolator's blocks of 2P or 2P-1 samples
into full blocks of 2P. It is a flop buffer of 4P samples per polarization
that keeps its oldest sample in slot 0. A block is emitted from slots
0 .. 2P-1 whenever the buffer holds at least 2P samples, and the rest moves
down by 2P. Otherwise the cycle is idle. New samples are appended behind the
samples that remain, so the write side is a shifter by at most 2P-1 slots and
the read side needs no rotator.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - width
     - meaning
   * - ``x_i``, ``y_i``
     - ``smp_t [2P]``
     - interpolator block, sample 0 oldest
   * - ``skip_i``
     - 1
     - only samples 0 .. 2P-2 are written
   * - ``side_i``
     - ``side_t``
     - valid and epoch of the input block
   * - ``x_o``, ``y_o``
     - ``smp_t [2P]``
     - output block, don't-care on an idle cycle
   * - ``side_o``
     - ``side_t``
     - valid is low on an idle cycle
   * - ``parity_o``
     - 1
     - bit 0 of the write counter
   * - ``stat_o``
     - ``stat_eb_t``
     - fill, samples written, samples read

Cycle model
-----------

The state is ``buf[0 .. 4P-1]`` (both polarizations and a per-slot epoch bit),
``fill``, the 48-bit counters ``wr`` and ``rd``, and the output registers. In
every cycle the inputs on the ports are applied to the state as follows, and
the new state is visible one cycle later:

.. code-block:: text

   emit = fill >= 2P
   if emit:
       out_data  <- buf[0 .. 2P-1]
       out_valid <- 1
       out_epoch <- epoch of buf[0]
   else:
       out_valid <- 0               (out_epoch and out_data hold)
   rem = fill - (emit ? 2P : 0)
   buf[0 .. rem-1] <- (emit ? old buf[2P ..] : old buf[0 ..])
   n = side_i.valid ? (skip_i ? 2P-1 : 2P) : 0
   buf[rem + j] <- input sample j, epoch side_i.epoch, for j < n
   fill <- rem + n
   wr   <- wr + n
   rd   <- rd + (emit ? 2P : 0)

``x_o``, ``y_o`` and ``side_o`` are the output registers. ``parity_o`` is
``wr[0]``, and ``stat_o`` carries ``fill``, ``wr`` and ``rd`` as registered.
All three reflect every input up to the previous cycle.

A sample on the input port in cycle t is therefore on the output port in cycle
t + 2 + r, where r >= 0 is its residency, the number of cycles it waits behind
an idle. With the buffer aligned (fill of 2P after a write) r is 0, so
``LAT_EB`` = 2 is the minimum.

Reset values are ``fill = 0``, ``wr = rd = 0``, ``out_valid = 0`` and
``out_epoch = 0``. The buffer slots are not reset.

Fill and idle pattern
---------------------

The fill stays in [0, 4P). Once the first block has been emitted, and as long
as every input block is valid, the fill after each cycle is at least 2P-1,
and an idle can only occur at a fill of exactly 2P-1. Consequently:

- no two idles are adjacent,
- two idles are at least 2P cycles apart,
- the long-run idle rate is the skip rate divided by 2P.

Before the first emission, and after an invalid input block, idles can be
adjacent. The front end only drops valid while it fills after reset.

``parity_o`` is the parity of the stream position, within a 2P output block,
of the next sample to be written.

Counters
--------

``wr`` and ``rd`` wrap at 2^48. ``wr - rd = fill`` holds modulo 2^48 in every
cycle, and both are even except across skips.

Assertions
----------

.. list-table::
   :header-rows: 1

   * - name
     - property
   * - ``a_conserve``
     - ``wr - rd == fill`` modulo 2^48
   * - ``a_fill_bound``
     - ``fill < 4P``
   * - ``a_no_double_idle``
     - once armed, an idle output cycle is not followed by another
   * - ``a_idle_spacing``
     - once armed, fewer than 2P cycles between idles never occur
   * - ``a_armed_fill``
     - once armed, ``fill >= 2P-1``
   * - ``a_skip_valid``
     - ``skip_i`` only with a valid input block
   * - ``a_out_known``
     - output data known when ``side_o.valid`` is high

The buffer is armed by an emission with a valid input block in the same cycle
and disarmed by an invalid input block. For the formal tools the conservation
and fill bound are repeated as immediate assertions under ``FORMAL``.

Formal proof
------------

``make formal-ebuf`` proves the immediate assertions under ``FORMAL`` by
k-induction, with reset asserted in the first cycle and ``skip_i`` only on a
valid input block, and its cover task shows the checked situations reachable.
