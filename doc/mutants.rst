Mutation testing
================

A mutant is a deliberate test bug: one RTL line with one operator changed. It
is applied to a copy of ``rtl/`` and ``dv/`` under the build folder, never to
the product and never through a switch in the RTL, and the unit test of the
line's unit is run against the copy. A mutant that the test notices is killed.
A mutant that passes shows a fault that the test cannot see.

``make mutants`` runs every row of ``dv/mutants/mutants.tsv`` and is part of
``make ci``.

Drawing the lines
-----------------

``dv/mutants/draw.py`` reads the unit RTL files in ``rtl/port``, ``rtl/ctrl``,
``rtl/fp``, ``rtl/lib`` and ``rtl/cache``, leaving out the bound checkers, the
packages and the interfaces. A candidate line is a statement inside an
``always`` block or a continuous assignment that holds an operator from the
list below. Comments, declarations, port lists, instance connections,
functions, ``for`` headers and reset conditions are skipped, and so are
operators inside bit selects, cast widths and system function arguments.

A line is control if it lies in an ``always_ff`` block with a reset, in an
``always_comb`` block that assigns a state, valid, ready, count, pointer or
other one-bit signal, or in a continuous assignment to a one-bit signal or to
a signal named as a handshake or flag. Every other line, and every line in
``rtl/fp``, is datapath.

The candidate list is shuffled once with ``shuf`` and the fixed random source
``dv/mutants/random_source``. The first line of each unit that has a unit test
is taken in shuffle order, and the rest follow in that order until there are 15
control and 15 datapath lines. ``mk_sync_2ff`` holds no candidate line, so the
synchronizer has no row. The top-level glue in ``mk_port`` and the power
controller have no unit test, so their rows name a top-level test. The draw
runs once. ``draw.py --append N`` adds rows from a later draw and never changes
the existing ones.

A later draw leaves out the lines already in the table, shuffles the rest with
the same random source and takes the first ``N - N/2`` control and ``N/2``
datapath lines in shuffle order, without the pass that gives each unit a line.
``--files`` limits the pool to the files whose path matches one of its patterns
(``rtl/cache/*``), so that a draw can cover only the RTL added since the last
one. ``--list`` prints the pool and draws nothing.

Draws
-----

The first draw (M01 to M30) was taken before the hot-row cache, the coalescing
window and the lookup stage of the reorder buffer were written, so
``rtl/cache`` was not yet among its folders. The second draw (M31 to M40) covers
only those files:

.. code-block:: sh

   dv/mutants/draw.py --append 10 --files 'rtl/cache/*' \
       rtl/port/mk_row_addr_window.sv rtl/port/mk_rob_lookup.sv

Its pool held 169 lines, 145 control and 24 datapath, and it took 5 of each.
The ``mk_row_cache`` files map to the ``row_cache`` unit test, and the window
and the lookup stage to ``row_addr`` and ``rob`` through their module prefixes.

Operators
---------

Each line gets the first operator of this list that it holds, at its first
place in the line. A ``<=`` that assigns is never taken for a comparison.

.. list-table::
   :header-rows: 1

   * - Order
     - Found
     - Becomes
   * - 1
     - ``==``
     - ``!=``
   * - 2
     - ``!=``
     - ``==``
   * - 3
     - ``&&``
     - ``||``
   * - 4
     - ``||``
     - ``&&``
   * - 5
     - ``<``
     - ``<=``
   * - 6
     - ``<=`` (comparison)
     - ``<``
   * - 7
     - ``>``
     - ``>=``
   * - 8
     - ``>=``
     - ``>``
   * - 9
     - ``+ 1``
     - ``- 1``
   * - 10
     - ``+`` (binary)
     - ``-``
   * - 11
     - ``-`` (binary)
     - ``+``
   * - 12
     - ``&`` (binary)
     - ``|``
   * - 13
     - ``|`` (binary)
     - ``&``
   * - 14
     - ``~`` (unary)
     - removed
   * - 15
     - ``!`` (unary)
     - removed
   * - 16
     - ``1'b1``
     - ``1'b0``
   * - 17
     - ``1'b0``
     - ``1'b1``
   * - 18
     - a number
     - the number plus one

The table
---------

.. list-table::
   :header-rows: 1

   * - Column
     - Meaning
   * - ``id``
     - Row name, ``M01`` upwards.
   * - ``file``, ``line``
     - The drawn line when the table was written.
   * - ``kind``
     - ``control`` or ``datapath``.
   * - ``old``, ``new``
     - The line without its indentation, before and after the change.
   * - ``test``
     - The test that must kill the mutant, as ``dv/run_tests.py --tests``
       knows it.
   * - ``status``
     - ``killed``, ``equivalent: eqy on TOP, output NAME`` naming the
       equivalence run, ``waived:`` with the reason, or ``pending`` while the
       test does not pass yet.

The first line of the file marks the rows as deliberate test bugs. The table
is committed before a row is run. A row leaves it only if its mutant does not
build or its line is gone, and only in a reviewed edit. At most two rows are
waived.

Running
-------

``dv/mutants/run.py`` copies ``rtl/``, ``dv/`` and the ``Makefile`` into
``BUILD/mutants/ID/`` for each row, finds the line (at its number, or else the
nearest line that still holds the old text), applies the change and runs the
row's test through ``dv/run_tests.py`` inside the copy. The variants of a unit
test run one after another, each with both seeds, until one of them kills the
mutant. ``JOBS`` mutants run at once, and ``--ids`` runs only the named rows.
Each result is one of the following.

.. list-table::
   :header-rows: 1

   * - Result
     - Condition
     - Counts as
   * - killed
     - A run stopped on ``$fatal`` (a mismatch or the testbench's cycle
       watchdog) or on an assertion.
     - passed
   * - survived
     - Every run passed.
     - failed
   * - no build
     - The copy did not build.
     - failed
   * - gone
     - No line holds the old text, or two lines that hold it are equally near
       the drawn line.
     - failed
   * - error
     - A run hit the wall-clock limit, crashed, or failed without a check.
     - failed

An equivalent row is not run against its test. Its eqy run is repeated
instead: the original and the mutated RTL are read with ``rtl/mk_emb.f`` and
``TOP`` as the top, every output except the named ones is dropped, and eqy
must prove the two designs equivalent. The named outputs must be the only ones
that the mutated line can reach, so the rest of the design is the same text in
both. A waived row is not run, but its line must still be there. Rows that are
pending, or whose test is listed in ``dv/known_failures.txt``, are reported and
not run. The run prints one line a mutant, ends with ``N passed, N failed`` and
exits with 1 on any failure.

Results
-------

The statuses of M01 to M30 come from a first run of the table, and those of
M31 to M40 from a run of the new rows alone (``run.py --jobs 3 --ids`` with the
ten rows), which took 7 minutes of wall-clock time. Every row of the second
draw was killed by the first variant and seed of its test, so no testbench
needed a new check.

A run of ``make mutants`` on the first 30 rows took 10.5 minutes of wall-clock
time and 38 CPU minutes on 8 cores that were shared with other work (load
average about 20). The Verilator builds take most of it, and the ``reduce`` row
and the eqy proof are the longest single jobs. A later run of all 40 rows with
three jobs took 16 minutes, and M33 was its longest job (about 6 minutes),
because only the testbench watchdog stops it. In that run M13 was reported
gone, because its line had moved by one and its old text stands on three lines
of ``mk_power_ctrl``. The nearest-line rule was added after it, and a rerun of
the waived rows found both lines.

.. list-table::
   :header-rows: 1

   * - Unit
     - Control
     - Datapath
     - Killed
     - Other
   * - ``clock_gate``
     - 1
     - 0
     - 1
     -
   * - ``ctl_axi``
     - 1
     - 0
     - 1
     -
   * - ``fp_fma``
     - 0
     - 1
     - 1
     -
   * - ``fp_misc``
     - 0
     - 2
     - 2
     -
   * - ``index_streamer``
     - 3
     - 3
     - 6
     -
   * - ``job_engine``
     - 2
     - 0
     - 2
     -
   * - ``out_writer``
     - 1
     - 2
     - 3
     -
   * - ``ram``
     - 0
     - 1
     - 1
     -
   * - ``reduce``
     - 1
     - 0
     - 1
     -
   * - ``regs``
     - 1
     - 2
     - 3
     -
   * - ``rob``
     - 3
     - 4
     - 7
     -
   * - ``row_addr``
     - 3
     - 2
     - 5
     -
   * - ``row_cache``
     - 2
     - 1
     - 3
     -
   * - ``unpack``
     - 1
     - 1
     - 1
     - M30 waived
   * - ``mk_port`` (top level)
     - 0
     - 1
     - 0
     - M22 equivalent
   * - ``mk_power_ctrl`` (top level)
     - 1
     - 0
     - 0
     - M13 waived
   * - All
     - 20
     - 20
     - 37
     - 1 equivalent, 2 waived

The rows of the second draw and the check that kills each are listed below.
A bound checker's assertion counts, because the unit tests run with assertions
on.

.. list-table::
   :header-rows: 1

   * - Row
     - Unit
     - Change
     - Killed by
   * - M31
     - ``row_cache``
     - Fill queue head valid only while the queue is empty
     - ``fill_kept`` in ``mk_row_cache_chk``
   * - M32
     - ``row_cache``
     - Every enabled way treated as turning off
     - Testbench check that a lookup is never refused outside a stall
   * - M33
     - ``row_cache``
     - Way change busy inverted
     - Testbench watchdog
   * - M34
     - ``rob``
     - Lookup line of a beat taken below the row
     - Testbench check that every fill is of a pending line
   * - M35
     - ``rob``
     - Beat slot of a lookup taken below the row
     - ``result_matches_row`` in ``mk_rob_chk``
   * - M36
     - ``rob``
     - Reserved line taken below the row
     - Testbench check that every fill is of a pending line
   * - M37
     - ``rob``
     - Row queue write pointer advanced on valid or ready
     - ``ar_legal`` in ``mk_rob_tracker_chk``
   * - M38
     - ``rob``
     - Row queue result pointer counts down
     - ``result_matches_row`` in ``mk_rob_chk``
   * - M39
     - ``row_addr``
     - Select stage matches every window entry that is not killed
     - ``select_within_window`` in ``mk_row_addr_chk``
   * - M40
     - ``row_addr``
     - Select row loaded while the stage holds
     - ``leader_stands`` in ``mk_row_addr_chk``

M30 changes the reset value of the read pointer of the two-entry input buffer
in ``mk_unpack`` from 0 to 1. The entries are not reset, so the change only
swaps their roles and no port can tell the difference. It is waived.

M22 turns one ``+`` into ``-`` in the sum of the three ``bags_sent`` event
counts in ``mk_port``. Every source ties that count to zero, so the sum cannot
change. It survived ``fp32_sum_many_bags`` and eqy proves it equivalent.

M17 was drawn on the infinity result of ``mk_fp_dequant``. That select has
since moved into ``mk_fp_normalize``, the normalize and round stage that
``mk_fp_dequant`` and ``mk_fp_fma`` share, so the row names the same line
there. The mutant now reaches both units, and ``fp_misc`` still kills it.

M13 sets ``qdeny`` in the ``default`` branch of the Q-Channel state machine.
The state register holds three states in two bits, is reset and is only ever
assigned one of them, so the branch is never taken. M13 takes the second and
last waiver. It was not run against ``qchannel``, because the top-level
harness takes about ten minutes to build per mutant.
