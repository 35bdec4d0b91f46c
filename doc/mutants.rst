Mutation testing
================

A mutant is a deliberate test bug, one RTL line with one operator changed. It
is applied to a copy of ``rtl/`` and ``dv/`` under the build folder, never to
the product and never through a switch in the RTL, and the unit test of the
line's unit is run against the copy. A mutant that the test notices is killed.
A mutant that passes shows a fault that the test cannot see.

``make mutants`` runs every row of ``dv/mutants/mutants.tsv`` and is part of
``make ci``.

Drawing the lines
-----------------

``dv/mutants/draw.py`` reads the unit RTL files in ``rtl/port``, ``rtl/ctrl``,
``rtl/fp``, ``rtl/lib``, ``rtl/cache`` and ``rtl/top``, leaving out the bound
checkers, the packages and the interfaces. A candidate line is a statement
inside an ``always`` block or a continuous assignment that holds an operator
from the list below. Comments, declarations, port lists, instance connections,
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
synchronizer has no row. ``mk_fifo`` maps to the ``fifo`` unit test and
``mk_power_ctrl`` to ``power_ctrl``. The glue in ``mk_port`` and ``mk_emb`` has
no unit test, so its rows name a top-level test. The draw runs once.
``draw.py --append N`` adds rows from a later draw and never changes the
existing ones.

A later draw leaves out the lines already in the table, shuffles the rest with
the same random source and takes the first ``N - N/2`` control and ``N/2``
datapath lines in shuffle order, without the pass that gives each unit a line.
``--control`` sets another number of control lines, for a pool that is short of
one kind. ``--files`` limits the pool to the files whose path matches one of
its patterns (``rtl/cache/*``), so that a draw can cover only the RTL added
since the last one. A pattern followed by a colon and a regular expression
(``rtl/top/mk_emb.sv:^unit_wake$``) takes from that file only the lines of the
statements or blocks that assign a matching name. ``--list`` prints the pool
and draws nothing.

``--weighted`` gives the rows of a draw to the units one at a time. Each row
goes to the unit whose rows in the table, counting those already given in the
draw, fall furthest below its share of the candidate lines of the whole design,
and takes that unit's first line of a kind still wanted in shuffle order. Ties
go to the unit that comes first in the shuffle, so the draw is still fixed by
the random source.

``--since REV`` keeps only the lines that ``git diff REV`` marks as added in
the checked-out file, and every line of a file that ``REV`` does not hold, so
that a draw can cover the lines that a feature added or changed in files that
existed before it. It applies after ``--files``.

New rows are numbered on from the highest id that the table has held in its
git history, so the id of a row that left the table is never given again.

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

The third draw (M41 to M60) has two parts. The first covers the power logic
and the shared FIFO: the power controller, the wake and enable terms of the
unit clock gates in ``mk_emb``, the lane-group enables of the reduction
datapath and unpack, the way enable logic of the cache and ``mk_fifo``. The
enables of the gates themselves are instance connections, which are never
candidates, so the lines that compute them are drawn.

.. code-block:: sh

   dv/mutants/draw.py --append 10 --control 9 \
       --files rtl/ctrl/mk_power_ctrl.sv \
       'rtl/top/mk_emb.sv:^(unit_wake|unit_enable|control_enable)$' \
       'rtl/port/mk_reduce.sv:^lane_enable$' \
       'rtl/port/mk_unpack.sv:^(float_enable|dequant_enable)$' \
       rtl/cache/mk_row_cache_ways.sv rtl/lib/mk_fifo.sv

Its pool held 47 lines, 46 control and 1 datapath, so it took 9 control lines
and the one datapath line. The second part draws from the whole design and
makes up the split.

.. code-block:: sh

   dv/mutants/draw.py --append 10 --control 1 --weighted

Its pool held 1,409 lines, 951 control and 458 datapath, and it took 1 control
and 9 datapath lines. The weighting gave 6 rows to the job engine, 2 to the
index streamer and 1 each to the register block and the reduction datapath,
which had the fewest rows for their candidate lines. The third draw has 10
control and 10 datapath rows, and the table 30 of each.

The fourth draw (M61 to M72) covers gradient scatter-add, which came in with
the commits after ``78c6592``. The update table, the row writer and the scatter
path of the index streamer are new files, so every line of them is in the pool.
Of the address generator, unpack and the reduction datapath, only the lines
that those commits added or changed are.

.. code-block:: sh

   dv/mutants/draw.py --append 12 --since 78c6592 \
       --files 'rtl/port/mk_update_table*' 'rtl/port/mk_row_writer*' \
       rtl/ctrl/mk_index_streamer_scatter.sv 'rtl/port/mk_row_addr*' \
       rtl/port/mk_unpack.sv 'rtl/port/mk_reduce*'

Its pool held 386 lines, 287 control and 99 datapath, and it took 6 of each.
The scatter path of the index streamer holds 117 of the pool's lines and drew 6
rows, the reduction datapath 3, and the address generator, the row writer and
the update table 1 each. The 8 lines that scatter-add added to unpack only copy
fields, so none of them is a candidate. The ``mk_update_table`` files map to the
``update_table`` unit test and the ``mk_row_writer`` files to ``row_writer``.

The draw was taken before the range arbitration of the streamer's scatter path
moved into ``mk_index_streamer_range.sv``. M62 followed its line into that
file (the bag finished by an end of stream or a stop), and M64 to M66 to their
new lines. M63 (``group.valid = 2'b01`` on a range abort of the second index)
left the table, because the staged group now takes its valid bits from one
expression and that line is gone, so the fourth draw keeps 11 rows.

Rows that moved or came back
----------------------------

No row has been redrawn and no fault rewritten. When a unit was split or a
select moved into a shared module, the row followed its line with the same
operator change: M09 and M56 into ``mk_job_engine_completion``, M17 into
``mk_fp_normalize``, M62 into ``mk_index_streamer_range``, and M01 to M04, M09,
M12, M22, M51, M56 and M64 to M66 to new line numbers. With the Adagrad RTL,
M03, M04, M08, M21, M26, M27, M51, M57, M58, M61, M62, M65, M66, M70 and M71
followed their unchanged lines to new numbers. M14 and M59 did the same in ``mk_regs``
when it began to refuse ring counts written back. Two rows left the table because their logic was
removed, M60 with the empty-bag queue of the reduction datapath and M63 with
the single-index valid of the staged group.

M49 also left the table, when the empty-bag valid joined the writer's wake
term, although its line was only extended and the drain terms it mutated are
still in the design. Under the rule above that was wrong, so its fault came
back as M73, an extra row on the line as it now stands. M49 keeps its id and
stays out of the table, so that no id is given twice.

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
       equivalence run, ``equivalent: sby miter SCRIPT, given task TASK of
       PROOF`` naming a miter proof and the proof task that shows its
       assumption, ``waived:`` with the reason, or ``pending`` while the test
       does not pass yet.

The first line of the file marks the rows as deliberate test bugs. The table
is committed before a row is run. A row leaves it only if its mutant does not
build or the logic of its line is removed from the design. A line that is
rewritten but still does the same job is not gone. The row follows it, and the
fault is put on the term of the new line that does what the old one did. At
most two rows are waived.

Running
-------

``dv/mutants/run.py`` copies ``rtl/``, ``dv/``, ``syn/`` and the ``Makefile``
into ``BUILD/mutants/ID/`` for each row, finds the line (at its number, or else
the nearest line that still holds the old text), applies the change and runs
the row's test through ``dv/run_tests.py`` inside the copy. Rows start longest
first by the times in ``dv/times.txt``. A copy builds its unit testbench with
the coverage flags of the test runner and copies from ``BUILD/objects`` the
compiled objects that do not depend on the mutated line, and a row does not
start while a test runner is building one of its unit testbenches there, so no
row waits for another row of its test. Under ``make ci`` the rows start after
the top-level harness build. Coverage counters change no check of a testbench.
A mutant that stalls a testbench is stopped by its cycle watchdog, and with
coverage on a loaded machine that took M33's ``row_cache`` runs more than 600
seconds, so ``--timeout`` is 1,800 seconds. ``--list`` prints the rows in start
order with their expected times, and each run writes the times of its rows to
``BUILD/mutants/times.txt``. The variants of a
unit test run one after another, each with both seeds, until one of them kills
the mutant. ``JOBS`` mutants run at once, and ``--ids`` runs only the named
rows. Each test run has ``--timeout`` seconds, and the build of a row's test or
its eqy proof has ``--build-timeout`` seconds (one hour), because the top-level
harness took up to 31 minutes to build on a shared machine. Each result is one
of the following.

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

An equivalent row is not run against its test. Its proof is repeated instead.
For an eqy row, the original and the mutated RTL are read with ``rtl/mk_emb.f`` and ``TOP`` as
the top, every output except the named ones is dropped, and eqy must prove the
two designs equivalent. The named outputs must be the only ones that the
mutated line can reach, so the rest of the design is the same text in both.
Only the ports are matched, so each output is one partition that holds its
whole cone. Arrays left in the cones are mapped to registers, because sby takes
no memory cells. Every register starts at the value that one clock edge with
``rst_n`` low gives it, which ``yosys sim`` finds from an unknown state with
unknown inputs, and a register that this edge leaves unknown starts at any
value. The ``$sdff`` cells that ``opt_dff`` finds are not used for this,
because ``opt_dff`` also takes a constant load under another condition (a count
cleared while no job is loaded) for a reset. The partitions are proved with
``abc pdr``. The equivalence therefore holds from reset, which is where the
specification starts, and a register that no reset reaches a value of is never
cut into a free input. A cone that holds a clock gate cannot be proved this
way, because eqy's x propagation takes no clock that may be unknown. eqy's
default match points with its ``sat`` strategy are not sound here. A planted
change on a reachable branch of the Q-Channel state machine (``qacceptn`` kept
high on an accept) was reported equivalent, and the run above rejects it.

When eqy cannot decide a unit, a row may name a SymbiYosys miter instead. The
script ``SCRIPT`` reads the original unit from ``rtl/`` and the mutated one
from ``$MUTANT_COPY``, which ``run.py`` sets to the row's copy, and it must
read the row's file from there. It proves the outputs of the two equal from
reset, or from any starting state that the two share, under an assumption about
the unit's inputs if it needs one. The assumption must be a property of the
original design, and task ``TASK`` of the proof ``PROOF`` proves it. The miter
runs first and the task after it, and the row is equivalent only if both
report ``PASS``. A proof with a ``prepare`` task (the update-table proof) is
prepared before the task, and the preparation must pass as well. A row whose
miter needs no assumption names no task, and its miter alone must report
``PASS``. A failed, undecided or timed-out run makes the row an error.

A waived row is not run, but its line must still be there. Rows that are
pending, or whose test is listed in ``dv/known_failures.txt``, are reported and
not run.
The run prints one line a mutant, then the count of its rows by result
(killed, equivalent, waived, pending and any failure), and ends with ``N
passed, N failed``. It exits with 1 on any failure.

Results
-------

The statuses of M01 to M30 come from a first run of the table. Each later
draw was first run alone with ``run.py --ids`` on a shared machine. Every row
of the second draw and ten rows of the fourth were killed by the first variant
and seed of their tests, and no testbench needed a new check for them. In the
third draw M56 survived the ``job_engine`` test until the testbench was given a
check of the job error pulse that the register block turns into the
``JOB_ERROR`` interrupt. The ``power_ctrl`` and ``fifo`` testbenches kill M44,
M45, M47 and M48. The seven equivalent rows are not run
against their tests, and each is proved as described below.

``make ci`` runs the whole table beside the tests. In the quiet clean-clone
``.ci/run`` on 8 cores the 70 rows ended 1,820 s into the run, with 63 killed,
7 equivalent and none waived. The longest rows were M50 (601 s, which builds
the whole top-level harness in its copy), M33 (559 s, whose ``row_cache`` runs
only the testbench watchdog stops) and M22 (347 s, the eqy proof over
``mk_port``). Most unit rows took 2 to 60 s with their objects copied from the
test runner's build. The times of that run are the expected times in
``dv/times.txt``.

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
   * - ``fifo``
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
     - 5
     - 8
     - 12
     - M64 equivalent
   * - ``job_engine``
     - 3
     - 5
     - 8
     -
   * - ``out_writer``
     - 1
     - 2
     - 3
     -
   * - ``power_ctrl``
     - 5
     - 0
     - 3
     - M13 and M46 equivalent
   * - ``ram``
     - 0
     - 1
     - 1
     -
   * - ``reduce``
     - 3
     - 1
     - 4
     -
   * - ``regs``
     - 1
     - 3
     - 4
     -
   * - ``rob``
     - 3
     - 4
     - 7
     -
   * - ``row_addr``
     - 3
     - 3
     - 6
     -
   * - ``row_cache``
     - 4
     - 2
     - 6
     -
   * - ``row_writer``
     - 0
     - 1
     - 1
     -
   * - ``unpack``
     - 1
     - 1
     - 1
     - M30 equivalent
   * - ``update_table``
     - 1
     - 0
     - 0
     - M72 equivalent
   * - ``mk_port`` (top level)
     - 0
     - 1
     - 0
     - M22 equivalent
   * - ``mk_emb`` (top level)
     - 2
     - 0
     - 1
     - M73 equivalent
   * - All
     - 35
     - 35
     - 63
     - 7 equivalent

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

The rows of the third draw and the check that kills each:

.. list-table::
   :header-rows: 1

   * - Row
     - Unit
     - Change
     - Killed by
   * - M41
     - ``row_cache``
     - Way reservable when enabled or in the mask
     - Testbench check of each lookup result
   * - M42
     - ``row_cache``
     - Lookups held outside a way change drain
     - Testbench check that a lookup is never refused outside a stall
   * - M43
     - ``row_cache``
     - Way change started with no way turning off
     - Testbench check that a lookup is never refused outside a stall
   * - M44
     - ``power_ctrl``
     - Pending work needs a job and a transaction at once
     - Testbench check that ``qactive`` follows pending work
   * - M45
     - ``power_ctrl``
     - ``qactive`` needs ``psel`` and pending work at once
     - Testbench check that ``qactive`` follows pending work
   * - M46
     - ``power_ctrl``
     - ``qacceptn`` set in the unreachable ``default`` branch
     - eqy on ``mk_power_ctrl``, output ``qacceptn``
   * - M47
     - ``power_ctrl``
     - Idle count cleared only when active and stopped
     - Testbench model of the unit enables
   * - M48
     - ``fifo``
     - Write pointer wraps everywhere but at the last entry
     - Testbench check of ``pop_data`` against its queue model
   * - M50
     - ``mk_emb``
     - Control manager clocked only with both the job engine and the streamer
     - ``control_clock_on_input`` in ``mk_emb_power_chk`` (``qchannel``)
   * - M51
     - ``index_streamer``
     - Bag hold set while no bag is queued
     - Testbench phase limit
   * - M52
     - ``index_streamer``
     - Index carried on a valid beat or any beat kept
     - Testbench check of the bags sent for each job
   * - M53
     - ``job_engine``
     - Completion ring twice its size
     - Testbench check of each record's address
   * - M54
     - ``job_engine``
     - Held abort removed only on a skip and a read at once
     - Testbench check of held aborts
   * - M55
     - ``job_engine``
     - Job started from an entry that is not ready
     - Testbench check of each record's status
   * - M56
     - ``job_engine``
     - Job error pulse on successful jobs
     - Testbench check of the job error pulse (added)
   * - M57
     - ``job_engine``
     - Descriptor check starts while busy
     - Testbench check of each record's status
   * - M58
     - ``job_engine``
     - Size product overflow set on every new descriptor
     - Testbench check of each record's status
   * - M59
     - ``regs``
     - Submit ring twice its size
     - Testbench check of ``pslverr`` on a ring register write

The rows of the fourth draw and the check that kills each:

.. list-table::
   :header-rows: 1

   * - Row
     - Unit
     - Change
     - Killed by
   * - M61
     - ``index_streamer``
     - Bag ready at once only when it waits for its reciprocal
     - Testbench phase limit
   * - M62
     - ``index_streamer``
     - End of stream or a stop never finishes the bag
     - ``job_done_after_end`` in ``mk_index_streamer_scatter_chk``
   * - M65
     - ``index_streamer``
     - Held record marked last when new records arrive
     - Testbench check of the records sent to each port
   * - M66
     - ``index_streamer``
     - Bag end marks every record but the held one
     - Testbench check of the records sent to each port
   * - M67
     - ``reduce``
     - Gradient load on every step that is not a gradient load
     - ``gradient_write_access`` in ``mk_reduce_chk``
   * - M68
     - ``reduce``
     - Occurrence failed only when its gradient and its own read failed
     - Testbench check of each destination word
   * - M69
     - ``reduce``
     - Accumulator claim ready without free words, and in reset
     - Testbench check that no ready is raised in reset
   * - M70
     - ``row_addr``
     - Bag opens without an entry or a free issue slot
     - ``bag_table_order`` in ``mk_row_addr_chk``
   * - M71
     - ``row_writer``
     - Third quarter of an FP32 word packed from the fourth
     - Testbench check of each written byte

M30 resets the read pointer of the two-entry input buffer in ``mk_unpack`` to 1
instead of 0. The write index is taken from the read pointer and the fill
count, so it follows the read pointer, and the entries have no reset. The
mutant therefore behaves as the original would with its two entries swapped.
It was waived until it was proved with a miter. eqy from reset cannot show it,
because the entries start at independent values in the two designs. The cycle
with ``rst_n`` low still loads the unreset position, remaining byte count and
element count of the schedule from the head entry, and the step fields are
loaded from the head entry in every cycle that the control pipeline advances,
so both carry those values to the ports. A bounded run with the entries free
of each other at power-on finds ``busy`` different three cycles after reset,
on a beat that continues a row straight after reset.

``formal/unpack/unpack_miter.sby`` holds the original and the mutated
``mk_unpack``. In the first cycle it assumes that entry i of the original
equals entry i ^ 1 of the mutant, that the two read pointers differ, and that
every other register and clock gate latch holds the same value in both. It
proves by induction of depth one with smtbmc and bitwuzla that this mapping
holds in every later cycle and that every output is the same in both designs
in every cycle, for any inputs and any reset. No register has a defined value
at power-on, so every power-on state of one design has a partner in the other
that no port can tell apart, and the miter needs no assumption about the
inputs. The lane operands and pipelines run on gated clocks.
``formalff -declockgate`` turns each gate into a clock enable of ``clk`` taken
from the gate latch, and the script stops if a flip-flop or memory is left on
another clock. Nothing is cut.

The proof fails on planted faults, each applied to a copy of the mutant. In
each the induction step fails, and a bounded run of the same miter finds a
port that differs. With a write index that keeps the original order, the
mutant takes its first step after reset from the entry that was not written,
and ``beat.ready`` differs three cycles after reset. With the head read from
the other entry, ``busy`` differs three cycles after reset. With the clock
gates left running while a step waits, the value of a valid step changes while
``step.ready`` is low. Without ``formalff -declockgate`` the script stops at
its clock check. ``run.py --jobs 2 --ids M30`` proved the row in 172 seconds
of wall-clock time at a load average of about 13. Reading the two designs
takes about 90 seconds of it and the induction step about 75 seconds.

M22 turns one ``+`` into ``-`` in the sum of the three ``bags_sent`` event
counts in ``mk_port``. Every source ties that count to zero, so the sum cannot
change. It survived ``fp32_sum_many_bags`` and eqy proves it equivalent.

M17 was drawn on the infinity result of ``mk_fp_dequant``. That select has
since moved into ``mk_fp_normalize``, the normalize and round stage that
``mk_fp_dequant`` and ``mk_fp_fma`` share, so the row names the same line
there. The mutant now reaches both units, and ``fp_misc`` still kills it.

M49 woke the output writer only when both ports offered a closed bag in the
same cycle. The writer's busy flag, which the power controller ORs with the wake
term, already held both drain valids, so the enable could not change and no
test could see the mutant, and the row was waived. When empty bags were given
their own path to the writer, the valid of that path joined the same wake
term, and the row left the table as if its line were gone.

M73 puts the fault of M49 back on the current line, so the output writer is
woken by the empty-bag valid or by both drain valids at once. The wake term
feeds only the power controller, which ORs it with the writer's busy flag. That
flag already holds all three valids, so no unit enable can change. The row was
not run against ``qchannel``, which M49 survived, and is proved with a miter
instead.

``formal/emb/wake_miter.sby`` reads the original and the mutated ``mk_emb``
with their whole hierarchy, each from its own copy of ``rtl/``. In both, yosys
``expose -evert`` cuts out every unit instance except the power controller,
the clock gates included. The inputs of a cut instance become outputs of the
design and its outputs become inputs. The miter gives both designs the same
inputs and compares every output, the top-level ports and the cut ports alike.
A unit that sees the same inputs in both designs gives both the same outputs,
so the cut is sound. What is left is the glue of ``mk_emb`` and the two power
controllers, which start from the state after one simulated reset edge. The
miter assumes that the writer's ``busy`` is high in every cycle in which its
``drain0.bag_valid``, ``drain1.bag_valid`` or ``empty_bags.header_valid`` is,
and under that assumption ``abc pdr`` proves that every output agrees in every
cycle. Slang cannot leave a unit with interface ports as a black box, so the
hierarchy is read with ``--keep-hierarchy``, which its help calls
experimental. If one of the three valids is renamed, yosys stops on the
missing wire and the row is an error.

The leaf modules that have no interface port are read as black boxes
(``--blackboxed-module``): the RAM and FIFO wrappers, the eleven
floating-point modules and 17 others, listed in the script. This halves the
memory of each read. Every instance of them lies inside a unit that is cut, so
the miter is unchanged, and the AIGER model that sby hands to abc
(``model/design_aiger.aig``) is byte for byte the one of a full read. A listed
module that the power controller came to hold would stay a black box there,
and ``sim`` stops on it, so the row would be an error.

The assumption is shown by task ``busy_while_offered`` of
``formal/out_writer/out_writer.sby``. The task cuts every register and latch of
the original ``mk_out_writer`` into a free value, so the property is proved in
every state, reached or not, and the gated clock of the dividers needs no
model.

The proofs fail on planted faults, each applied to a copy. The miter fails 19
cycles after reset, once the idle count has run out, in three cases: the wake
of port 0 needs both its header and its record valid, the control manager is
enabled only with both the job engine and the streamer, or M73 is run without
its assumption. It fails one cycle after reset, on ``qactive``, when the busy
term of the index streamer needs both its busy and its outstanding flag. The
task fails in its first step when the writer's ``busy`` leaves out
``drain1.bag_valid``. These faults were run again on the black-box read and
fail at the same steps.

``python3 dv/mutants/run.py --build build/f --jobs 1 --ids M73`` proved the row
in 42 seconds of wall-clock time at a load average of about 20, and in 94
seconds with ``--ids M72,M73`` beside a formal run, with a peak resident set of
0.97 GB (``/usr/bin/time -v``). The miter's yosys, which reads and cuts the two
designs, used 22 and 23 seconds of CPU time, and the task took 8 and 19
seconds. With every module read in full, the first command took 123 and 198
seconds at load averages of 15 to 21, with a peak of 1.99 GB, and the miter's
yosys used 103 and 115 seconds of CPU time.

M13 and M46 set ``qdeny`` and ``qacceptn`` in the ``default`` branch of the
Q-Channel state machine. The state register holds three states in two bits, is
reset and is only ever assigned one of them, so the branch is never taken. The
proof from reset shows it, and a proof with the state register cut into a free
input cannot.

M64 loads the group stage register ``stage_q`` whenever the stage is free,
instead of only when a group is loaded. In the cycles that differ,
``stage_valid`` falls. Every reader of ``stage_q`` (the port queues, the
headers, ``seen`` and ``job_done``) is qualified by ``stage_valid``, which
rises only in a cycle that loads ``stage_q``, so no port can tell. eqy from
reset did not prove this. The cone holds the gated clock of the reciprocal
divider, and with sby's multiclock model set by hand, ``abc pdr`` ran for over
20 minutes on the first output partition without a result, because the queue
and bag storage that reset leaves unknown starts at independent values in the
two designs. The row was waived until it was proved with a miter.

``formal/index_streamer/stage_miter.sby`` holds the original and the mutated
``mk_index_streamer_scatter`` with the same inputs, and both start in the same
state, including the storage that reset leaves alone. The two units hold the
same registers, so every run of the mutant is a run of the original from the
same starting state. ``rst_n`` is a free input, so the proof covers the cycles
before reset too. By induction of depth one with smtbmc and bitwuzla, the
miter proves that every register other than ``stage_q`` agrees
(``state_agrees``), that ``stage_q`` agrees whenever ``stage_valid`` is set
(``valid_stage_agrees``) and that every output agrees (``outputs_agree``). It
needs no assumption about the unit's inputs, so the row names no task. The
divider result is cut in both units and driven from one free value, because
sby has no model of the gated clock outside its multiclock mode. The cut is
sound because a divider depends only on its starting state, which the two
share, and on its divisor and clock enable, which the miter proves equal
(``divider_inputs_agree``). The storage is mapped to registers for the proof,
without which the induction did not finish in 600 seconds.

The miter fails on planted faults, each applied to a copy. With ``stage_q``
also loaded while the stage is valid, ``valid_stage_agrees`` fails, and a
bounded run from reset finds different outputs seven cycles after reset. A
divided bag that takes the inverted reciprocal breaks ``state_agrees``, and a
header that carries the bag number plus one breaks ``outputs_agree``. With
``holds`` also raised by ``stage_q.bag_end``, a reader not qualified by
``stage_valid``, in both the original and M64's copy, ``outputs_agree`` fails.
Loading ``stage_q`` on ``stage_load`` alone is proved equivalent, because the
range stage takes indices only while the group stage is free. ``run.py --jobs
2 --ids M64`` proved the row in 31 seconds of wall-clock time at a load average
of about 15.

M72 resets the pairwise age bits of the update table to 0 instead of 1. An age
bit orders two destinations by their last open or join. The age order chooses
among the idle open destinations only, and a destination is touched when it
opens, so a bit is read only once one of its two destinations has been touched
since reset, and that touch sets it the same way in both designs. eqy from
reset did not prove this. At full size the cone holds about 2,000 age bits, and
``abc pdr`` reached its second frame on the first output partition after 12
minutes. With four destinations and two closing rows (the
``update_table_small`` sizes) it had not finished the first partition after 7
minutes.

The row is proved with a miter instead. ``formal/update_table/age_miter.sby``
holds the original and the mutated ``mk_update_table_age`` at the full 64
entries, with a bit per entry that records a touch since reset. Under the
assumption that every candidate has been touched, it proves that every pair
with a touched entry holds the same age bit in both designs
(``touched_pairs_agree``) and that ``oldest_valid`` and ``oldest_index`` agree
(``oldest_agrees``), in every cycle after the first reset edge. Both are proved
by induction of depth one with smtbmc and bitwuzla, whose induction step took
under a minute where yices took 2.5 minutes. The assumption is shown by task
``touched`` of the update-table proof. ``mk_update_table_chk`` keeps the same
bit per destination, and the task proves that every open destination, and so
every destination offered to the age order, has been touched since reset
(``open_destinations_touched`` and ``idle_destinations_touched``), in reset
cycles too. That proof runs at four destinations. At full size the two
properties are concurrent assertions of the checker, so they are simulated in
every test that binds it, but not proved.

The proofs fail on planted faults, each applied to a copy. The miter finds a
counterexample one cycle after reset when its assumption is removed (two
candidates that were never touched, on which the two designs choose different
oldest entries), and two cycles after reset when a touch of the second entry of
a pair clears its bit instead of setting it. The ``touched`` task fails when
the table's opens do not count as touches (a counterexample five cycles after
reset in a bounded run), and with the age order given only the joins,
``open_destinations_touched`` stops the ``update_table`` and
``update_table_small`` benches. ``run.py --jobs 2 --ids M72`` proved the row in
93 seconds of wall-clock time at a load average of about 12. The miter took 87
seconds, about half of them in reading the design and building its model, and
the ``touched`` task 3 seconds.

