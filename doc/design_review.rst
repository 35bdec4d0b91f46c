Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. The DR rows come from that review and the SR rows
from a later reading of the plan and the requirements. The MC rows are
counterexamples of the Murphi models, and the plan was fixed before the
affected RTL was written. The CR rows come from a review of the built design,
its tests and its measured figures, and were fixed in the RTL, the tests or
the flow. Every finding was worked through a concrete case. The table keeps
each finding with its failing case, its severity, the fix and the test or run
that covers it.

.. list-table::
   :header-rows: 1
   :widths: 6 34 12 26 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR1
     - Beat space counted free once an entry was complete. While a 64-beat FP32
       row was still being unpacked, or a coalesced follower was far behind,
       its slots went to a new row whose cache-hit data overwrote them.
     - Data corruption
     - Entries go allocated, complete, released, consumed. Beat space is freed
       in order after consumption, and a leader's only after its youngest
       follower is consumed.
     - ``long_rows``, ``coalesce``, ``abort_leader_followers``, and the
       reorder-buffer checkers that no beat slot is written while its entry is
       unconsumed and that no leader is freed before its youngest follower, in
       every simulation.
   * - DR2
     - A window match resolved two stages before allocation was used after the
       leader had been released and its entry reused, with allocation stalled
       on a full beat buffer. An abort could also drop a matched leader.
     - Data corruption, hang
     - Leaders enter the window at allocation, and the match is checked again
       in the allocation cycle against the leader's state (allocated, not
       released). Otherwise the row is an ordinary read.
     - ``coalesce``, ``dr2_window_recheck``, ``abort_leader_followers``, the
       row address unit test with the window assertions of its checker, and the
       pipeline Murphi model (``make model``).
   * - DR3
     - Quantized rows that share a beat got another row's scale and bias (INT8
       dim 8, pitch 16, bag [0, 1] coalesced row 1 onto row 0 with a beat key).
       Tails from the cache, or split across a hit and a missed line, were
       never captured.
     - Wrong result
     - The window key is the exact row address, length and format. Scale and
       bias are captured at the beat-buffer write port from either source by
       byte offset, and a follower uses its leader's tail.
     - ``dr3_tails``, ``cache_tails``, tails straddling beats in the
       reorder-buffer unit test and the INT8 and INT4 rows of ``formats``.
   * - DR4
     - An aborted or empty bag never closed, so the in-order accumulator ring
       stopped freeing and every later job on the port hung.
     - Hang
     - A bag closes on its last row, and an aborted bag is ended by a marker
       row. Empty bags claim no words. Discarded bags free their words in
       order without a drain.
     - ``range_abort``, ``slverr_abort``, ``empty_bags``, ``abort_running``,
       ``abort_inflight``, ``range_abort_empty_first`` and
       ``abort_small_bags``, which aborts jobs of many empty and small bags on
       both ports at once.
   * - DR5
     - Abort had no commit point: an abort in the completion cycle wrote a
       second completion, an abort of a posted job was lost, and a queue abort
       against a doorbell had no outcome.
     - Double completion, lost abort
     - Abort by 32-bit sequence number. A job commits when its completion is
       queued, later aborts are ignored and reported. An abort of an unfetched
       job is held (four at most). A queue abort samples the producer count.
     - ``abort_unfetched``, ``abort_held_four``, ``abort_completed``,
       ``abort_queue`` and the job engine unit test, which sweeps an abort
       across the commit cycle. ``abort_race`` checks both outcomes of an abort
       that meets the job's end.
   * - DR6
     - No reset value of ``qacceptn`` was legal both when reset hit a running
       and a stopped block, and a synchronizer reset low saw a request that was
       never made.
     - Protocol violation
     - ``qreqn`` is low during reset, ``qacceptn``, ``qdeny`` and the
       synchronizer reset low, and the block leaves reset stopped.
     - ``reset_running``, ``reset_stopped``, ``qchannel`` and the Q-Channel
       assertions of the power controller's checker.
   * - DR7
     - Issue slots held until a bag closed left an idle gap of about one memory
       latency after every eight bags: 83% data cycles at 264 cycles against
       the 85% target.
     - Missed target
     - A bag leaves its issue slot when its last row issues, and open bags are
       tracked by their accumulator regions.
     - ``perf_fp16_d128`` at 200 to 264, 200 and 264 cycles.
   * - DR8
     - The cache tag RAM was oversubscribed: a fill read and then wrote the
       single-port tags, so two missing lookups a cycle needed 1.5 tag
       operations per bank and cycle.
     - Missed bandwidth
     - 1R1W tag banks, reservation of the victim with a pending bit at lookup
       time, a fill writes only data, and no fill is dropped.
     - ``dr8_miss_bandwidth`` (every lookup misses and reserves, at least 85%
       data cycles), ``traffic_zipf``, ``cache_results``, the cache unit test
       and the pipeline Murphi model.
   * - DR9
     - About 2 KB of array reads in flight covered only 0.65 indices a cycle
       with 64-bit indices and weights, and the port index buffer took one
       record a cycle.
     - Missed bandwidth (no target)
     - About 8 KB of array reads in flight and two records a cycle into the
       port index buffers.
     - ``perf_single_beat`` runs, figures reported in the README.
   * - DR10
     - The budget claimed 512 cycles of latency cover, but single-beat rows
       are covered for about 93% of 264 cycles by 256 entries.
     - Wrong budget (no target)
     - Budget corrected. The requirement of covering 200 cycles holds.
     - ``perf_single_beat`` at 200 and 264 cycles, figures reported in the
       README.
   * - SR1
     - A row that returned old data but waited behind a delayed read at the
       reorder-buffer head stayed in the coalescing window while software
       rewrote the row and invalidated the cache. A job posted after that
       became its follower and pooled the old data, with the cache enabled or
       not.
     - Wrong result
     - Invalidate-all also clears both windows and cancels matches in the
       compare and allocation stages. Software must invalidate after a table
       change even with the cache disabled.
     - ``invalidate_rewrite``, whose leaders are held unreleased by slow reads
       while the row is rewritten, the invalidate case of the row address unit
       test, and the read-protocol Murphi model.
   * - SR2
     - Two hits in different tag banks could hit the same way in one cycle, but
       each way was one single-port memory, and a hit's data read never waits.
     - Wrong result
     - Each way's data is split into four banks selected by line address bits
       [7:6], as the tags are, so the tag-bank arbitration also separates the
       data reads.
     - ``cache_two_port_way``, the SR2 case of the cache unit test, and the
       cache checker's assertion that no data bank sees two accesses in a
       cycle.
   * - SR3
     - With the clock stopped after an accepted quiescence request, an APB
       doorbell either completed without being captured or hung, because
       ``qactive`` came from clocked logic.
     - Lost access, hang
     - ``qactive`` includes ``psel`` through combinational logic, ``pready`` is
       held low while stopped, and a request is denied while ``psel`` is high.
     - ``qchannel`` and ``reset_stopped``.
   * - SR4
     - FP32 steps on different lane groups of one accumulator word read and
       wrote the same 1R1W address in one cycle, which a macro does not
       define even for masked bits.
     - Wrong result on silicon
     - The accumulator is tiled by lane group, each tile with its own enables,
       and a checker asserts that no tile sees a same-address read and write.
     - The reduction checker's assertion in every simulation and the reduction
       unit test. No top-level test can see it, because the behavioral RAM
       returns X on such a read.
   * - SR5
     - The number of aborts held for unfetched jobs was not defined, so a
       second held abort could replace the first and its job ran.
     - Lost abort
     - Four held aborts. A fifth is rejected with ``pslverr`` and changes
       nothing. Aborts of running jobs and of the queue are always taken.
     - ``abort_held_four`` and the register and job engine unit tests.
   * - MC1
     - A fill waited in the fill queue while the row was rewritten and the
       cache invalidated as often as the fill epoch wraps, so the stale fill
       carried the current epoch and turned its line valid with old data.
     - Wrong result
     - Invalidate-all marks every pending way as cancelled, and a fill into a
       cancelled way leaves the line invalid. No epoch is carried by fills.
     - ``m1_fill_cancel``, the M1 case of the cache unit test and the pipeline
       Murphi model (``make model``).
   * - MC2
     - Two missing lookups of one set on consecutive cycles: a stall keyed
       only on the compare stage let the second tag read meet the first
       reservation write on the same 1R1W address.
     - Wrong result
     - A lookup enters the tag read only when no lookup of the same set is in
       that stage or later, and there is no tag bypass.
     - ``m3_same_set_misses``, the M3 case of the cache unit test and the
       pipeline Murphi model.
   * - MC3
     - A hit to a way was in the bank pipeline when software turned the way
       off, and the change read a powered-down way.
     - Wrong result
     - Reservations into the way stop at once, hits continue, and the way is
       cleared and powered down only once it has no pending line and the
       bank's tag read, compare and data read stages are empty.
     - ``m4_way_off_hit``, the M4 case of the cache unit test and the pipeline
       Murphi model.
   * - CR1
     - The reorder-buffer proof assumed that no row follows a leader and tied
       the cache lookups off, so followers, hits, miss runs and fills, the
       parts that changed most, were outside it.
     - Verification gap
     - The proof takes followers, a free cache answering four cycles after
       each lookup, free fills, aborts and error responses, with a checker of
       the lookup stage. The pending and rows groups were left undecided by
       this change and are proved since CR10.
     - ``make formal`` (``formal_<group>`` entries of ``make test``), the
       checkers in the rob unit test and every top-level test.
   * - CR2
     - The idle-power ratio was not measured: OpenSTA ran out of memory on
       the full netlist with the throughput waveform, and the idle figure was
       dominated by the register block's table RAM, whose macro draws clock
       power on every edge.
     - Missed target
     - ``make power`` analyses the netlist one part at a time with the
       activity of each instance from SAIF. The table RAM's clock is gated
       by its access enable.
     - ``make power``
   * - CR3
     - The 16 pipelined dividers of the output writer were clocked in every
       cycle of the writer's clock in every pooling mode, so a sum job paid
       for fifteen stages of 16 dividers.
     - Power
     - Only chunks of mean bags enter the dividers, whose clock is gated
       while no mean chunk is in them. Other chunks skip to the last stage
       and wait until no mean chunk is ahead, so order is kept.
     - ``out_writer`` unit test (edge counts) and ``mk_out_writer_chk``.
   * - CR4
     - A drain enabled all eight accumulator tiles of each word, so a bag of
       dimension 8 read eight tiles for one of data.
     - Power
     - The datapath keeps the lane groups written since each word was
       claimed, and a drain reads only those tiles.
     - ``lanes`` unit test (dimensions 8, 40 and 100) and the ``drain_tiles``
       assertion of ``mk_reduce_chk``.
   * - CR5
     - A job of about 1,500 empty bags and 2,900 rows took about 47,000
       cycles at 200 to 264 cycles of latency, because a port queued at most
       four empty bags and drained them in order behind bags that wait on
       memory.
     - Throughput
     - Empty bags go from the index streamer to the output writer on a bag
       interface of their own. The writer takes bags back to back and keeps
       128 bursts awaiting responses.
     - ``perf_empty_bags``, ``perf_empty_bags_fast``,
       ``perf_empty_bags_mixed``
   * - CR6
     - A run of missed beats was pushed to the read tracker only when a hit
       ended it or the row's last lookup result arrived, so a 65-beat row
       that missed entirely was read about 65 cycles late.
     - Throughput
     - A run is also pushed when it reaches 16 beats.
     - ``long_miss_rows``, the long-row phase of the rob unit test and
       ``dr8_miss_bandwidth``.
   * - CR7
     - No test reached the cache's fill-starvation guard, and the window's
       select-stage term that drops a match whose slot is overwritten in the
       same cycle might have been dead.
     - Verification gap
     - The term is reachable: a row whose match is the oldest slot waits in
       the select stage while the row ahead of it allocates into that slot.
       It stays.
     - ``window_overwrite`` (the repeat is read again), ``fill_starvation``
       and ``hit_fill_one_bank`` with their cover points.
   * - CR8
     - No top-level test cleared ``CLOCK_GATING`` or checked the unit enable
       bits of ``POWER_STATUS`` while idle.
     - Verification gap
     - Tests added.
     - ``clock_gating_off``, ``clock_gating_idle``
   * - CR9
     - The test plan's list of cases not covered held cases that a test at
       the ports can reach.
     - Verification gap
     - A test for each case that the ports can reach. The cases that cannot
       be seen at the ports stay listed with their reason.
     - ``overlapping_outputs``, ``table_rewrite``,
       ``completion_write_error``, ``reset_completion_write``,
       ``qchannel_apb_meet``, ``pooling_float64`` and the cover points of
       ``make test``.
   * - CR10
     - The bounded run that stands beside the undecided groups of the
       reorder-buffer proof stopped at 7 cycles, fewer than the harness needs
       to fill all 8 entries and reuse a slot, so it never reached the states
       where a beat slot could be held twice.
     - Verification gap
     - A cover point of a full buffer of reads followed by a reused beat slot
       (first reached at step 12 with the registered beat write port), the
       bounded run of the rows group raised to 13 cycles, and both undecided groups reformulated so that they prove
       unbounded: a ghost holder of the chosen beat slot, and per-entry counts
       of unwritten beats by where they wait.
     - ``formal_reuse``, ``formal_bounded``, the ``holders_*`` and
       ``entry_*`` tasks, ``formal_pending`` and ``formal_rows`` in
       ``make formal``.
   * - CR11
     - The index streamer's gather former and scatter-add path carried the same
       range arbitration (one log entry a cycle, the abort cut, the stop), so a
       fix to one could miss the other.
     - Maintenance risk
     - Both take their range arbitration from one unit,
       ``mk_index_streamer_range``, with its own bound checker. An equivalence
       check of the old and new former and scatter-add path (Yosys, every
       register and output proved) showed no change in behaviour.
     - The ``index_streamer`` unit test, the range, error and abort tests of
       both job kinds, the range unit's cover points for each holder, and
       mutant rows M02, M03, M51 and M62 (M62 in the range unit).

Scatter-add review
------------------

The scatter-add plan was reviewed before its RTL by a reviewer who had only
the requirements and the plan. Its cases are numbered SA to keep them apart
from the gather cases above.

.. list-table::
   :header-rows: 1
   :widths: 6 34 12 26 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - SA1
     - The update table's compare and action were pipelined with no
       forwarding. The same row twice in a row opened two destinations, both
       read the old row and the second write erased the first update. An
       occurrence compared while its destination was chosen for closing
       joined words that then belonged to another row. A row closed but not
       yet written was neither open nor outstanding, so it was read before its
       own write.
     - Lost updates, wrong row updated
     - An occurrence is compared against the table in the cycle it enters the
       action stage and against the occurrence leaving that stage, a close
       never moves the action stage on in its own cycle, and a row is closing
       from the close decision to its last write response, during which it is
       never read. The cycle-by-cycle Murphi model of the update table fixed
       these rules before the RTL.
     - ``scatter_same_row``, ``scatter_alternating``,
       ``scatter_repeat_pending``,
       ``scatter_close_recur`` (rows recurring 1, 2 and 3 occurrences after
       their close with AW held back), the update table unit test with the
       pipeline model's counterexamples, ``update_pipeline.m`` and
       ``update_protocol.m`` (``make model``), and the ``rows``,
       ``closing_rows`` and ``pipeline`` tasks of the update-table proof
       (``make formal``).
   * - SA2
     - A gather filled row 5's line, software turned the cache off, a scatter
       job wrote row 5 without a lookup, the cache was turned on and a gather
       hit the old line. Within a job, turning the cache on let a reopened row
       hit a line older than its own write.
     - Stale data, lost updates
     - A scatter-add job invalidates the cache and the windows as it starts,
       and its reads are never looked up and never fill.
     - ``scatter_cache_stale``, ``scatter_cache_toggle`` and the job engine
       checker's assertion that the invalidate pulse comes with the start.
   * - SA3
     - The throughput target assumed separate read and write bandwidth, 1.5
       times one HBM3 channel at 80% of read cycles.
     - Target not meaningful
     - The budget counts read plus write beats at one beat a cycle per port,
       the memory model shares that bandwidth in the throughput test, and the
       target counts cycles with a read or a write beat.
     - ``perf_scatter_fp16_d128`` (shared bandwidth) and
       ``perf_scatter_fp16_d128_separate``, figures in the README.
   * - SA4
     - The harness's overlap check fired on correct behaviour, because rows
       are read as whole beats and a beat can hold the other port's row under
       write.
     - False test failure
     - The check covers only the bytes of the read's own row, and bytes under
       an outstanding write read as poison, so a use of them shows in the
       final table.
     - ``scatter_small_rows`` (pitches of 16 and 32 bytes, a read must meet a
       shared beat under write) and ``scatter_odd_rows``.
   * - SA5
     - "Written whole" contradicted the abort rule for a row of 4 KB split
       into two bursts, whose second burst would issue after the abort.
     - Contradiction in the specification
     - Once a row's first burst has been issued its remaining burst is
       written after an abort, stated as the one exception for writes.
     - ``scatter_abort_split`` (abort between the two bursts, whole rows
       checked) and ``scatter_rows_4k``.

Adagrad review
--------------

The Adagrad plan was reviewed before its RTL by a reviewer who had only the
requirements and the plan. Its cases are numbered AG. The run-mode Murphi
models were written after the review and before the run-mode RTL, and their
counterexamples R1 to R8 are listed with their tests in ``model/README.rst``.

.. list-table::
   :header-rows: 1
   :widths: 6 34 12 26 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - AG1
     - A new run of a row joined the run just closed. Positions (r, bag 0),
       (s, bag 1), (r, bag 2) with r and s on different ports are three runs,
       but port 0 saw r twice in a row and the scatter-add forward joined the
       second to the first, so the row got one step instead of two.
     - Wrong result
     - A position that starts a run never joins. The close made by a run's
       last position takes its closing entry in that cycle and is forwarded
       to the compare stage, and the new run waits for both write responses
       of the old one.
     - ``adagrad_rsr``, ``adagrad_rsr_long_runs``,
       ``adagrad_r7_consecutive_runs``, ``adagrad_r8_first_run_latency``,
       ``adagrad_unsorted``, ``adagrad_unsorted_rules``, ``run_pipeline.m``
       (``make model``), and the update-table proof's run-mode tasks
       ``kinds`` (unbounded) and ``reads`` (13 cycles).
   * - AG2
     - The updated row had nowhere to live between the apply steps and the
       write channel. Freeing the destination at the last apply step lost
       data at FP32 dimension 1,024 with W slower than the steps, ``m'`` in a
       freed register could be overwritten by the next run, and an abort
       during the apply steps left a started row without data.
     - Lost data, hang
     - Apply steps write the narrowed words back over ``G``, the drain takes
       them to the row writer, ``m'`` travels with the drained row, and the
       first row address is issued only after the drain. A run of an aborted
       job drains as failed unless its row has gone to the writer.
     - ``adagrad_wide_rows`` (W held low 700 of every 850 cycles),
       ``adagrad_abort_apply``, ``adagrad_abort_drain``,
       ``adagrad_r2_abort_between_writes``, with the final table and momenta
       checked by the prefix rule.
   * - AG3
     - No unit folded the 64 lane sums, one shared adder made a run take at
       least 65 cycles, one lane-sum register held a dimension-1,024 run for
       about 110 cycles, and the divider for ``s / D`` existed only outside
       the ports.
     - Missed target
     - Per port a fold tree of nine pipelined adders (a fold every 8 cycles,
       fewer for short rows), two lane-sum register sets and a scalar path
       with its own divider by ``D``, square root and FP32 divider.
     - ``perf_adagrad_fp16_d128`` (target met, README), the reported
       ``perf_adagrad_fp32_d8`` and ``perf_adagrad_bf16_d1024``, and the
       ``fp_opt`` unit test. Full-size timing of the new blocks has not been
       run (README known issues).
   * - AG4
     - Dropped contributions reused the gather path's +0 elements, so an
       infinite weight on a failed gradient read gave NaN, and a run with
       every read failed still rewrote a signalling-NaN momentum as the
       canonical NaN.
     - Wrong result
     - A non-contributing position issues no FMA step, the first
       contributing position starts from +0, and a run with none drains as
       failed and writes nothing.
     - ``adagrad_weighted_infinity``, ``adagrad_all_dropped``,
       ``adagrad_bag_range``, ``adagrad_r4_no_contribution``.
   * - AG5
     - The momentum base was not checked, so base 0x1002 put a momentum
       across two beats and base + 4 x rows could pass 2^48.
     - Wrong result
     - The descriptor check requires a momentum base that is a multiple of 4
       and a momentum array below 2^48 (cause bits 3 and 4).
     - ``adagrad_invalid`` and the job engine unit test.
