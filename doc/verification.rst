Verification
============

The top level is tested by a C++ testbench around the Verilated ``mk_emb``.
It holds a transaction-level reference model written from the interface
specification, an AXI memory model behind the three managers, an APB4 driver, a
Q-Channel driver and monitors on every port. Expected values always come from
the model. The harness is built by ``make tb``, and every line of
``dv/tb/tests.txt`` and of the other ``dv/tb/tests_*.txt`` lists is one run of
it, started by ``make test`` with random initial state
(``+verilator+rand+reset+2``) and assertions on.

Environment
-----------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Part
     - Function
   * - Reference model (``dv/model``)
     - Predicts, for each posted descriptor, the completion record, every
       output vector, the error log entries and the row traffic. It covers
       every row format, pooling mode, output format, index width, error rule
       and descriptor check of the specification.
   * - FP32 arithmetic (``dv/model/fp.cpp``)
     - Fused multiply-add, dequantization, FP16 and BF16 widening and
       narrowing, IEEE 754-2019 maximum and division, written with integer
       arithmetic. It does not use the host's floating-point unit, so it is
       independent of compiler flags and of the x87 unit.
   * - Memory model (``dv/tb/axi.cpp``, ``dv/tb/memory.cpp``)
     - Sparse memory whose unwritten bytes read as a hash of their address.
       Two 512-bit read subordinates and one 256-bit read and write
       subordinate, with a random latency per burst, out-of-order return
       across IDs, interleaved beats across IDs, random ``arready``,
       ``awready`` and ``wready``, gaps in ``rvalid`` and ``bvalid``, and
       SLVERR or DECERR by address range. It counts the data cycles of each
       row port.
   * - APB4 driver
     - Setup and access phases, wait states from ``pready``, ``pslverr``
       capture, and transfers that complete in the background.
   * - Q-Channel driver
     - ``qreqn`` low in reset and raised after it, quiescence requests with
       accept or deny, and release.
   * - Environment (``dv/tb/env.cpp``)
     - Programs the block, lays out tables, arrays and outputs, posts
       descriptors, consumes completion records, drains the error log and
       compares everything with the model.

Latency profiles are chosen with ``+latency=NAME``.

.. list-table::
   :header-rows: 1

   * - Profile
     - Latency (cycles)
     - Ready and valid
   * - ``zero``
     - 0
     - always
   * - ``fast``
     - 0 to 4
     - always
   * - ``short`` (default)
     - 1 to 20
     - ready 70%, valid 80%
   * - ``long``
     - 200 to 264
     - ready 80%, valid 90%
   * - ``perf``
     - 200 to 264
     - always
   * - ``lat200``, ``lat264``
     - 200 or 264
     - always

``+verbose`` prints the programming, the jobs and the records, ``+show_bags``
prints the indices of every bag, and ``+ready=P`` and ``+valid=P`` override the
percentages, ``+target=P`` replaces
the pass limit of a throughput test (0 only reports), and ``+watchdog=N``
sets the number of cycles without an AXI transfer, while a job is pending,
after which a test fails as a hang (default 20,000). In a build with
``--trace``, ``+vcd=FILE`` writes a waveform of the idle stretch of ``idle``
and of 2,000 busy cycles of a gather or scatter-add throughput test, for
activity-based power, and ``+half_period=N`` sets the waveform time of half a
clock cycle (default 1).

Checks
------

Every test runs these checks in every cycle. A failure ends the test with a
message and a nonzero exit.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Port
     - Check
   * - Row managers
     - INCR, ``arsize`` 6, 64-byte aligned address, at most 64 beats, no 4 KB
       crossing, ``arcache`` 0b0011, ``arprot`` 0, at most 256 bursts
       outstanding and 16 per ID, ``arvalid`` held with a stable payload until
       ``arready``. Until ``CACHE_ENABLE`` is first written to 1 after a
       reset, ``rready`` is never low while ``rvalid`` is high, because no
       fill or hit can exist. After that, ``rready`` is never low with
       ``rvalid`` high for more than 2,048 consecutive cycles. The 2,048 is a
       liveness bound of the testbench, not a figure of the specification,
       which only says that ``rready`` always rises again. The cycles with
       ``rvalid`` high and ``rready`` low are counted and printed by the
       throughput tests, with the longest run.
   * - Control manager reads
     - As above with ``arsize`` 5 and 32-byte beats, at most 16 beats, IDs 0
       to 3, descriptor reads inside the submission ring, and no read of the
       arrays of a job aborted before its fetch.
   * - Control manager writes
     - INCR, ``awsize`` 5, at most 16 beats, no 4 KB crossing, ``awid`` 0 or
       1, ``wlast`` on the last beat only, no strobe below an unaligned start
       address, ``awvalid`` and ``wvalid`` held stable until ready. Every
       strobed byte lies in an output vector or the next completion slot, and
       no output byte is written twice.
   * - Completion records
     - One full 32-byte beat at the next slot, in sequence order, never over
       an unconsumed record, and only after every output write of the job has
       its response. No output write of an aborted job is issued after the
       abort is taken.
   * - Reset
     - While ``rst_n`` is low, no AXI ``valid``, no ``rready`` or ``bready``
       and no ``pready``. After the first reset edge ``qacceptn`` and
       ``qdeny`` are low. The first cycle of the power-on reset is exempt,
       because it still shows the random initial state.
   * - Q-Channel
     - ``qacceptn`` falls only on a request and rises only after ``qreqn``
       rises, ``qdeny`` rises only on a request and falls only after ``qreqn``
       rises, and the two are never active together.
   * - Design assertions
     - A failing assertion of a bound checker ends the test.

At the end of each phase the environment matches every completion record
against the model's prediction, compares every output vector bit for bit,
drains the error log and compares it as a multiset, and checks
``IRQ_STATUS``, the ``irq`` pin, ``STATUS``, ``SQ_HEAD`` and ``CQ_TAIL``.

Outcomes the specification leaves free
--------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Freedom
     - What the check accepts
   * - Output vectors of a job that ends in an abort status
     - Anything inside the job's own output vectors, each byte at most once.
   * - ``BAGS_WRITTEN`` and ``FLAGGED_ROWS`` of an aborted job
     - Zero up to the model's count for the whole job. After an offset error
       at bag *b*, at most *b* bags.
   * - Status of a job with several abort causes
     - Any of the causes the job contains, never WRITE_ERROR, whichever
       comes first of a write error response and the abort. A software abort
       leaves only the abort statuses allowed.
   * - ``BAGS_WRITTEN`` of a job with output write errors
     - From the bag count less the failing vectors up to the bag count.
   * - Log entries of an aborted job
     - Exactly one code 7 entry with the status, at least one entry of the
       code of its status, and any number of entries of flagged rows and of
       its other causes. At most one code 4 entry, 32-byte aligned inside one
       of the job's arrays.
   * - Log source of a row read error in a gather job
     - Either port whose row manager answered a beat of the row with an
       error, because the block chooses the port of each bag.
   * - Output write error log entries
     - At least one, each with an address inside a failing vector or less
       than one beat before it.
   * - Abort racing a completion
     - Taken (record ABORTED) or ignored (normal record and
       ``ABORT_IGNORED``), as ``ABORT_STATUS`` reports.
   * - Queue abort
     - Each job up to the sampled ``SQ_TAIL`` completes normally, aborted
       with its tag, or aborted unread with tag 0, in any mix, because jobs
       commit out of sequence order.
   * - Records after a descriptor fetch error
     - Any prefix of the records of the jobs before the failing descriptor.

The log source expected for each code is the unit that detects the event:
the index streamer for codes 1, 3 and 4, the port for code 2, the output
writer for code 6 and the job engine for codes 5, 7 and 8. A code 2 entry
must also name a port whose row manager answered a beat of the row or
gradient vector with SLVERR or DECERR since the last reset. In a scatter-add
job the model names that port exactly: the parity of the row index for a row,
and each port that read the vector for a gradient.

Accuracy bound
--------------

``dv/check/check_arith.py`` builds the model's arithmetic into a shared library
and compares it bit for bit with Berkeley SoftFloat (``softfloatpy``) on about
40,000 generated vectors per operation (fused multiply-add, dequantization,
narrowing to FP16 and BF16, maximum and division, with specials and
cancellation cases) and on all 65,536 FP16 and BF16 values for widening.

``dv/check/check_pooling.py`` pools 2,400 bags through the model over every
row format, pooling mode and output format and checks each element against
float64 arithmetic (NumPy with ``ml_dtypes``). For *n* terms
*t_i* = *w_i* x *v_i* the bound is the one of the specification's arithmetic
section:

.. list-table::
   :header-rows: 1

   * - Result
     - Bound on the error against float64
   * - Sum and weighted sum
     - (*n* + 1) x 2^-24 x Σ|*t_i*| + *n* x 2^-149
   * - Quantized rows
     - plus 2^-24 x Σ|*t_i*|
   * - Mean
     - the sum bound divided by *n*, plus 2^-24 of the result and 2^-150
   * - Max
     - 0, or 2^-24 x max|*v_i*| for quantized rows
   * - FP16 and BF16 output
     - plus half a unit in the last place of the output format

The specification states the dequantization term as 2^-24 x abs(*w* x *v*),
the bound that holds for any weight, and the check uses it. A result that overflows to infinity is accepted when
the exact value plus the bound reaches the largest finite value of the output
format. Where a running FP32 sum comes within the bound of the largest FP32
value, an infinity, or NaN against an infinite term, is accepted even when the
exact result is finite, because the sum can overflow in the middle of a bag.
NaN and infinite terms must give NaN or the matching infinity. With ``--rtl
FILE`` the same check is applied to the bags that ``pooling_float64`` dumps
from an RTL run.

Tests
-----

Each line of ``dv/tb/tests.txt`` and of the other ``dv/tb/tests_*.txt`` lists
is a test name and its arguments (``+test=NAME +seed=N`` and optionally a
latency profile).

.. list-table::
   :header-rows: 1
   :widths: 20 58 22

   * - Test
     - Covers
     - Review case
   * - ``fp32_sum_one_bag`` and its ``zero`` run
     - One FP32 bag of five rows with a repeated index.
     -
   * - ``fp32_sum_many_bags``, ``fp32_wsum_many_bags``
     - Two jobs of 120 bags, sum and weighted sum, rows on both ports.
     -
   * - ``dims``
     - Dimensions 8, 9, 16, 33, 64, 100, 127, 128, 255, 513, 1,023 and 1,024
       in FP32, FP16, INT8 and INT4, every pooling mode and output format.
     -
   * - ``pitch``
     - Pitches above the row size and table bases that are not 64-byte
       aligned, so rows start inside a beat and span extra beats.
     -
   * - ``index_widths``
     - 32- and 64-bit indices, a first offset above zero, 64-bit indices
       beyond 2^32 flagged.
     -
   * - ``bag_sizes``, ``empty_bags``
     - Bags of 0, 1 and 300 indices, jobs of only empty bags in every mode and
       output format, and a job of zero bags.
     - DR4
   * - ``queue``
     - Twelve jobs of mixed formats through rings of four entries that wrap
       three times, with the doorbell rung in pieces.
     -
   * - ``formats`` and its ``long`` run
     - Every row format, pooling mode and output format (60 jobs).
     -
   * - ``specials`` and its ``zero`` run
     - NaN, infinities, subnormals and signed zeros in elements, weights,
       scales and biases, in every mode including max.
     -
   * - ``range_zero``, ``range_abort``
     - An out-of-range index mid-bag under the zero rule in each mode, and
       under the abort rule with a second job queued behind.
     - DR4
   * - ``range_abort_empty_first``
     - The abort rule case with an empty first bag and the out-of-range index
       in the second bag, FP32 dimension 128, no memory latency.
     - DR4
   * - ``slverr_zero``, ``slverr_abort``, ``slverr_abort_zero``,
       ``slverr_abort_long``
     - SLVERR and DECERR on two rows of the middle of three jobs, under both
       rules, while the other jobs continue, at three latency profiles.
     - DR4
   * - ``array_error``
     - Error responses on the offset, index and weight arrays.
     -
   * - ``offset_error``
     - Decreasing offsets and a bag of more than 2^24 indices.
     -
   * - ``invalid``
     - Every descriptor check: dimension, format, each alignment rule,
       address bits and table end, output format and reserved control bits,
       and a weight base that only matters in weighted-sum mode.
     -
   * - ``write_error``
     - SLVERR on one output vector.
     -
   * - ``descriptor_error``
     - A descriptor read error halts the queue, then the ring is disabled and
       enabled again and a job runs.
     -
   * - ``cq_full``
     - A completion ring of two records that software does not consume:
       fetching stops two descriptors beyond four held slots, ``HELD_FULL``
       stays clear because no abort is held, one record per consumed slot.
     -
   * - ``abort_running``
     - Abort of a running job with a job behind it.
     - DR4, DR5
   * - ``abort_inflight``
     - Abort with 250 or more row reads in flight on one port at 264 cycles of
       latency. The record must come after the last read of the job has
       returned.
     - DR4, DR2
   * - ``abort_small_bags`` and its ``short`` run
     - 24 rounds of a job of 600 bags of zero to three FP32 rows, each aborted
       at more row reads in flight on both ports, with a job behind it that
       must complete OK. Some port must discard two bags of the aborted job in
       one cycle.
     -
   * - ``abort_unfetched``, ``abort_held_four``
     - Aborts of posted jobs held behind four long jobs, four held and a
       rejected fifth, and the aborted jobs' arrays never read.
     - DR5, SR5
   * - ``abort_race``
     - A sweep of the abort write across the commit point of a job. Both
       outcomes must occur and each must be consistent.
     - DR5
   * - ``abort_completed``
     - Abort of a completed job and of a job never posted.
     - DR5
   * - ``abort_queue``
     - Queue abort with eight jobs in flight, then new jobs posted after it.
     - DR5
   * - ``coalesce``
     - The same row many times in one bag and rows repeated in alternation,
       with FP32 dimension 1,024 rows filling the beat buffer, and INT8 rows
       that share a beat.
     - DR1, DR2, DR3
   * - ``cache_tails``
     - INT8 dimension 8 pitch 16 bag [0, 1], INT8 dimension 60 with the tail
       across two lines, INT4 dimension 32, cache on, three rounds.
     - DR3
   * - ``cache_results``
     - Hot rows with the cache on, a way mask change and an invalidate under
       traffic.
     - DR8, SR2
   * - ``long_rows``
     - FP32 dimension 1,024 rows with cache hits, short latency and a repeated
       row far behind its first read.
     - DR1
   * - ``invalidate_rewrite``
     - A row rewritten after its read returned, while its leaders wait
       unreleased behind rows that the memory model answers 5,000 cycles late,
       then an invalidate and a job that reads the row on both ports. It runs
       with ``CACHE_ENABLE`` clear, with the cache on, and with the table not
       cacheable.
     - SR1, M2
   * - ``cache_pending_repeat``
     - A row repeated in one bag and across bags and jobs, and rows that share
       its line, while its first fill is pending at 200 to 264 cycles. Each
       row read once more afterwards must hit: no row burst, ``COUNT_HITS``
       equal to the rows and ``COUNT_COALESCED`` zero.
     -
   * - ``cache_two_port_way``, ``cache_two_port_way_fast``
     - Only way 0 enabled and 224 lines filled, then three jobs whose bags mix
       seven of those rows with one row that misses, so that both ports hit
       way 0 on lines of different banks. Each job has exactly 224 hits, no
       coalesced row, rows read on both ports and no hot row read.
     - SR2
   * - ``cache_miss_error``, ``cache_miss_error_long``
     - SLVERR and DECERR on the first, the second or both lines of rows that
       miss, under both rules, with rows shared by jobs of either rule. A later
       job reads every failed line from memory again, and once memory answers
       without error the rows pool their contents.
     -
   * - ``abort_leader_followers``, ``abort_leader_followers_long``
     - Abort of a job whose leaders, answered 3,000 cycles late, have
       followers in a job that keeps running, with the cache off and on. With
       the cache off the test fails if no row of the running job followed. The
       running job completes with exact results.
     - DR2
   * - ``cache_way_change``
     - Twelve writes of ``WAY_ENABLE`` under traffic, down to 0x00 and back,
       with writes that only turn ways on and writes of the mask in force.
       Each write is checked as described below. With no way enabled nothing
       hits, ways turned on again come back invalid, and a second reading of
       the same rows hits.
     -
   * - ``cache_invalidate_traffic``
     - Thirty invalidates under traffic on FP16 and INT4 tables, then an
       invalidate after which every row is read from memory, and a second
       reading that hits.
     -
   * - ``m1_fill_cancel``
     - A missed row answered 3,000 cycles late with the contents it had when
       it was requested, while the row is rewritten and the cache invalidated
       300 times. The next job must read the row from memory and pool the new
       contents.
     - M1, MC1
   * - ``m3_same_set_misses``
     - Eight rows 16 KB apart in one set and sixteen INT8 rows in four lines,
       missing on consecutive cycles on one port and on both. All 24 rows hit
       when read again.
     - M3, MC2
   * - ``m4_way_off_hit``, ``m4_way_off_hit_short``
     - Way 0, holding every line, turned off at six points of a job that hits
       it from both ports.
     - M4, MC3
   * - ``cache_way_enable``
     - 128 rows filled with only way 0 enabled. Turning way 1 on keeps them
       (128 hits), turning way 0 off and on again with no lookup in between
       leaves none, and a second reading hits again. A mask rewritten with
       ``CACHE_ENABLE`` toggled starts no way change, and every way turned off
       and on with the cache disabled comes back invalid.
     -
   * - ``dr2_window_recheck``
     - A row and 254 followers so that the reorder buffer is full when the row
       comes again, rows repeated in alternation at 264 cycles, and FP32
       dimension 1,024 rows repeated behind a full beat buffer at two latency
       profiles.
     - DR2, M5
   * - ``dr3_tails``
     - INT8 and INT4 rows whose scale and bias span two lines, read after a
       neighbour row filled either the first or the second line, then whole
       tails from the cache and followers of hits, and INT8 dimension 8 pitch
       16 rows that share a beat.
     - DR3
   * - ``dr8_miss_bandwidth``
     - The throughput case with the cache on and one million cacheable rows,
       so that both ports miss on almost every lookup. Fails below 85% data
       cycles on either port, the figure of the throughput target.
     - DR8
   * - ``reset_running``, ``reset_stopped``
     - Reset with traffic in flight and in the stopped state with an APB
       access waiting, output levels during reset, an APB access in the first
       cycle after reset, register reset values, then a job.
     - DR6
   * - ``qchannel``
     - Accept when idle, APB read and doorbell while stopped (``pready`` held,
       ``qactive`` high), deny while busy, accept again when idle.
     - SR3
   * - ``counters``
     - ``COUNT_BYTES`` against the model's row beats with the cache off and
       distinct rows, no hits, no coalesced rows, ``COUNT_CLEAR``.
     -
   * - ``counter_stalls``
     - FP32 dimension 1,024 rows of one 64-beat burst each at 264 cycles, so
       that a port holds eight rows and then waits for beat space. One bag on
       one port, then two bags on both, where each port must wait. The bound
       is given below.
     -
   * - ``counter_hits``
     - Exact ``COUNT_HITS`` on rows whose lines are all valid: 32 hits with
       zeroed rows and empty bags in the job, hits and coalesced rows adding
       up to the rows when rows repeat, 4 hits among ten rows of which six
       have one line missing, and none for a table that is not cacheable or
       with ``CACHE_ENABLE`` clear.
     -
   * - ``counter_clear_qchannel``
     - A row twice in a row (coalesced), the row again after its fill (hit)
       and long rows (stalls), so that every counter is above zero. The four
       counters keep their values across a Q-Channel stop with a counter read
       waiting, and ``COUNT_CLEAR`` clears all four.
     -
   * - ``error_log``
     - Forty flagged rows: the 32 oldest entries kept in order, eight
       dropped, ``OVERFLOW``, pops and clear.
     -
   * - ``interrupts``
     - Enables, the ``irq`` level, ``COMPLETION``, ``JOB_ERROR`` and ``LOG``.
     -
   * - ``random_1`` to ``random_16``, ``random_32``, ``random_48``
     - Random tables, jobs, formats, modes, shapes, index widths, rules,
       strides, out-of-range indices and specials, with a latency profile and
       cache setting chosen by the seed.
     -
   * - ``random_errors_1`` to ``random_errors_4``
     - The random case with a byte of one or two rows of some tables answered
       with SLVERR or DECERR, so that row read errors are logged by both
       ports under both rules. The third runs with the cache on.
     -
   * - ``random_cache_1`` to ``random_cache_8``
     - The random case with the cache on, every table cacheable and at most 48
       rows a table, so that rows repeat within bags and across both ports.
       The last four also invalidate the cache and change the way mask between
       jobs.
     -
   * - ``perf_fp16_d128``
     - Throughput target: FP16 dimension 128, pooling factor 40, random rows,
       cache off, 200 to 264 cycles. Fails below 85% on either port.
     - DR7
   * - ``perf_fp16_d128_lat200``, ``perf_fp16_d128_lat264``
     - The same case at a fixed latency of 200 and of 264 cycles, reported.
     - DR7
   * - ``perf_fp32_d64``
     - FP32 dimension 64 under the same conditions, reported.
     -
   * - ``perf_single_beat`` and its ``lat200`` and ``lat264`` runs
     - FP32 dimension 16 rows (one beat) with 64-bit indices and weights,
       reported.
     - DR9, DR10
   * - ``idle``
     - A job, then 2,000 idle cycles, then a job. The idle stretch is the
       activity window of the idle-power case.
     -
   * - ``traffic_zipf``
     - Traffic target: Zipf (s = 1.05) rows of a one-million-row INT8 table of
       dimension 64, cache on. Fails below 40% of rows served by the cache or
       by coalescing.
     -
   * - ``perf_empty_bags``, ``perf_empty_bags_fast``
     - 4,000 empty bags of dimension 64 with FP16 output, at 200 to 264 and at
       0 to 4 cycles of latency. Counted from the cycle before the doorbell
       write to the write response of the completion record, the job must take
       at most 1.25 times its output write beats plus 600 cycles.
     - CR5
   * - ``perf_empty_bags_mixed``
     - 1,500 empty bags shuffled among 699 bags of 1 to 7 rows (2,900 rows of
       an FP16 dimension 128 table) at 200 to 264 cycles. At most 1.25 times
       the larger of the row beats per port and the output write beats, plus
       600 cycles.
     - CR5
   * - ``long_miss_rows``
     - 384 distinct FP32 dimension 1,024 rows of 65 beats with the cache on and
       every lookup missing, ``arready`` always high. Every row burst must be
       at most 16 beats and the bursts of one row at most 24 cycles apart.
     - CR6
   * - ``perf_fp16_d128_cache``
     - The throughput case with the cache on and a Zipf (s = 1.05) trace over
       a one-million-row table. Counts the beats each reorder buffer releases
       to unpack (read, hit or follower) from the port's first row request to
       its last released beat, through a testbench probe. Fails below 85% on
       either port.
     -
   * - ``clock_gating_off``, ``clock_gating_idle``
     - Eight mixed jobs with ``CLOCK_GATING`` clear, every unit enable bit of
       ``POWER_STATUS`` set in every read, then set again. With it set, the
       unit enable bits read 0 within 24 cycles (16 of hold and 8 of
       testbench margin) of the last work and rise for the next job.
     - CR8
   * - ``window_overwrite``
     - Row 0 answers late, so 256 single-beat rows fill a port's reorder
       buffer. The 257th row waits in allocation and a repeat of the leader in
       the oldest window slot waits in the select stage. When the 257th row
       allocates it overwrites that slot, so the repeat loses its match and is
       read again (``COUNT_COALESCED`` 0). The same repeat next to a held
       leader coalesces.
     - CR7
   * - ``repeat_pending_fill``
     - A row repeated in one bag while its first fill is pending, with 70 rows
       between the repeats so that it has left the window. Read four times,
       then hits.
     -
   * - ``abort_256_inflight``
     - An abort written when both ports show 256 row reads outstanding at the
       pins (single-beat rows held 6,000 cycles). No row read of the job may
       follow the abort.
     -
   * - ``specials_directed``, ``specials_directed_long``
     - NaN, both infinities and subnormals in each of weights, scales, biases
       and rows, in every pooling mode and output format.
     -
   * - ``follower_failed_leader``, ``follower_failed_leader_long``
     - Seven uses of a row whose read gets an error response, with the cache
       off and on, under both error rules. The row is read twice and seven
       rows coalesce, each applying its own job's rule.
     -
   * - ``hit_fill_one_bank``, ``fill_starvation``
     - Hits of both ports on one way and bank against misses that fill that
       way and bank, so that a fill meets a hit read and waits behind the
       guard. Results exact, no hang, and the last line fills and hits.
     - CR7
   * - ``way_off_fill_pending`` and its ``long`` run
     - A way turned off while reads of lines reserved in it are outstanding.
       ``WAY_CHANGE_BUSY`` stays high in every read until they return.
     -
   * - ``qchannel_apb_meet`` and its ``long`` run
     - ``qreqn`` falling at a sweep of offsets around an APB access, and
       back-to-back reads that keep ``psel`` high, which must be denied.
     -
   * - ``table_rewrite``
     - A table descriptor rewritten while posted jobs name it. Any mix of old
       and new words is accepted for a job not yet fetched, and only the old
       words once the job's rows are at the pins.
     -
   * - ``completion_write_error`` and its ``long`` run
     - An error response on a completion record write. The queue must halt,
       and no record write may start after the error.
     -
   * - ``reset_completion_write`` and its ``long`` run
     - Eight resets of the block, each while a completion record write is in
       flight, followed by an access in the first cycle after reset.
     -
   * - ``overlapping_outputs`` and its ``long`` run
     - Two jobs whose output vectors overlap. Each shared byte must end as the
       byte of one of the two jobs.
     -
   * - ``pooling_float64``
     - 900 bags of an RTL run dumped and checked against float64 with the
       bound above by ``check_pooling.py --rtl``.
     -
   * - ``range_behind_error`` and its ``fast``, ``short`` and ``same``
       runs, ``scatter_range_behind_error`` and its ``short`` run
     - Jobs that stop at a decreasing offset, an oversized bag, or an error
       response on an offset, index or weight beat, under both rules and both
       index widths, with more out-of-range indices past the stop. In one
       case a run of out-of-range indices ends where the job stops (8 to 20
       under the zero rule, one or two under the abort rule). In the other,
       gather only, a job logs such a run (16 to 28 indices, in a row or every
       other one, or one under the abort rule) while the job posted with it
       stops early, its stopping array held back by 0 to 120 cycles. A job's
       code 1 entries must be the model's in index order, all of them for a
       job that is not aborted, and none may name an index read past the
       stop. The ``same`` run has the first case only, as have the
       scatter-add runs, because a scatter-add job runs alone.
     -
   * - ``burst_error_middle`` and its ``short`` run
     - SLVERR or DECERR on the first, a middle or the last beat of FP32
       dimension 1,024 rows, on a middle beat of BF16 rows and on either beat
       of INT8 and INT4 tails that span two beats, under both rules, with
       repeats of the failing rows and good rows around them, with the cache
       off and on.
     -
   * - ``abort_beat_reuse`` and its ``zero`` run
     - Ten aborts of a job of uncached FP16 dimension 512 rows, each at more
       row reads in flight, with jobs of cached rows, repeats and INT8 rows
       that share beats right behind it.
     -
   * - ``beat_stress_1`` to ``beat_stress_6``
     - Random traffic on both ports with the cache on, in twelve batches of
       two to four jobs: cached rows, repeats, quantized tails across two
       beats, error responses on single beats inside bursts and, in about
       half the batches, an abort while rows are in flight. The memory latency
       (0 up to at most 24 cycles), the ``rvalid`` and ``arready`` rates and
       the interleaving are drawn from the seed. The run must have hits and
       coalesced rows.
     -
   * - ``dr3_tails_zero``, ``cache_miss_error_zero``,
       ``follower_failed_leader_zero``, ``abort_leader_followers_fast``,
       ``random_errors_cache_zero``, ``random_errors_cache_fast``,
       ``scatter_random_zero``, ``scatter_random_errors_zero``
     - The same tests with no memory latency, or 0 to 4 cycles, so that R
       beats and hit data meet at each beat buffer's write port back to back.
       The random ones run with row errors, and the gather ones with the cache
       on and few rows a table.
     -

The data-cycle fraction of a port is the number of cycles with ``rvalid`` and
``rready`` high divided by the cycles from its first AR handshake to its last
R handshake.

Every test of the cache, the windows and the counters, the row error tests,
the random tests and the throughput tests compare ``COUNT_BYTES`` exactly
with 64 bytes for each R beat seen on both row managers since the counters
were cleared, error beats included. Hits and coalesced rows are counted
exactly where the specification and the architecture make them certain. A
row read in a job after every line it touches was filled, with no invalidate,
no way change and no more lines in a set than ways, is either a follower or a
hit, so hits and coalesced rows add up to the rows read, and rows read once
each in such a job all hit. Zeroed rows, empty bags and rows with a line
missing never count as hits.

``COUNT_STALLS`` is checked against the row requests of each port. For a port
whose consecutive AR handshakes come at cycles *t_1* to *t_n*, the port's
share must lie between the sum of (*t_k+1* - *t_k* - 16) over the gaps longer
than 16 cycles and (*t_n* - *t_1*) - (*n* - 1) + 16. The 16 cycles cover the
front-end stages between a row's allocation and its request and any bubble
before the next row reaches allocation. Both ports are counted, so with both
ports busy the count must lie between the sum of the lower bounds and the sum
of the upper bounds.

Every write of ``WAY_ENABLE`` in the cache tests is checked the same way. A
write that changes the mask must show ``WAY_CHANGE_BUSY`` in the
``CACHE_STATUS`` read that follows it, or have ended already with
``WAY_CHANGE`` set, because busy lasts at least one cycle. Once busy falls,
``WAY_CHANGE`` must be set, also when ways are only turned on. A write of the
mask in force must show neither busy nor ``WAY_CHANGE`` 50 cycles later.

Cover points
------------

.. list-table::
   :header-rows: 1

   * - Cover point
     - Where it is required
   * - Rows read on both ports
     - ``fp32_sum_many_bags``, ``fp32_wsum_many_bags``
   * - Abort taken and abort ignored near the commit point
     - ``abort_race``
   * - Four held aborts and a rejected fifth
     - ``abort_held_four``
   * - 250 row reads in flight on one port
     - ``abort_inflight``
   * - Completion ring full with four slots held
     - ``cq_full``
   * - Log overflow
     - ``error_log``
   * - Q-Channel accept, deny, access while stopped
     - ``qchannel``
   * - Rows coalesced (``COUNT_COALESCED`` above zero)
     - ``coalesce``
   * - Cache hits (``COUNT_HITS`` above zero)
     - ``cache_tails``, ``cache_results``
   * - Rows of a running job that follow a leader of an aborted job
     - ``abort_leader_followers``
   * - Every counter above zero before a Q-Channel stop
     - ``counter_clear_qchannel``
   * - An out-of-range index with indices of its own bag before and after it,
       under the zero rule and under the abort rule, at the bag former
       (``mk_index_streamer_range_cov.former.c_range_zero_mid_bag`` and
       ``c_range_abort_mid_bag``)
     - ``range_zero``, ``range_abort``

Scatter-add
-----------

A scatter-add job is checked at the row managers' write channels while it
runs and through the table it leaves behind. The model predicts, for every
row the job names, the row after each prefix of its updates in index order,
and the environment compares the final table byte for byte once the record is
in.

Row writes in the memory model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each row manager has a write subordinate beside its read subordinate. It
takes AW and W with random ``awready`` and ``wready`` at the profile's ready
percentage and answers every burst after a random latency from the profile,
in any order across IDs and in request order within an ID. An error range
marked for writes gives SLVERR or DECERR when it covers a strobed byte, and
such a burst leaves memory unchanged. Row writes draw their random choices
from a stream of their own, so gather tests keep the timing they had before
the write channels existed.

The strobed bytes of a W beat are held in a table of outstanding writes until
the burst's write response. A read beat returns 0xDE for every byte in that
table (poison), so a row read before its own write is answered shows in the
final table.

With ``+shared``, and in the scatter-add throughput tests other than
``perf_scatter_fp16_d128_separate``, each row manager moves at most one data
beat a cycle, read or write. An R beat already
presented keeps ``wready`` low, and a new R beat and a burst waiting for W
data take turns. The data-cycle figure of a port counts the cycles with an R
or W handshake, from its first AR or AW handshake to its last data beat.

Checks
~~~~~~

These checks run in every test in addition to those above.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Port
     - Check
   * - Row manager writes
     - INCR, ``awsize`` 6, 64-byte aligned address, at most 64 beats, no 4 KB
       crossing, ``awcache`` 0b0011, ``awprot`` 0, ``awvalid`` and ``wvalid``
       held with a stable payload until ready, no W beat before the cycle of
       its burst's AW handshake, ``wlast`` on the last beat only, and
       ``bready`` high whenever ``rst_n`` is high. In reset no ``awvalid``,
       ``wvalid`` or ``bready``.
   * - Row shape
     - The strobes of a burst cover one run of bytes, which is one whole row
       of the running job or its part on one side of a 4 KB boundary, in
       exactly the beats that hold it. The row is named by the job, hashes
       to the manager's port and has at least one update that is not
       dropped. Both bursts of a row use one ID, the second after the
       first. At most 64 rows of a port have writes outstanding.
   * - Overlap
     - No strobed byte of a W beat is already under an outstanding write.
   * - Row reads
     - While a scatter-add job runs, every row read is exactly the beats of a
       row of the port or of a gradient vector of a bag with an index in the
       port, and a port reads each gradient vector once. A read whose own row
       has a write outstanding fails. When several rows of the port share the
       read's beats, the read fails only if all of them have a write
       outstanding, and poison covers the rest.
   * - Completion
     - The completion address is issued with no row read or write
       outstanding, no row with only its first burst written, and not before
       the cycle after the last write response.
   * - Abort
     - No first burst of a row has ``awvalid`` rise after its job is aborted.
       A burst already presented may be accepted later, and the second burst
       of a row across 4 KB follows its first. A software or queue abort is
       taken in the cycle its APB write completes. An abort by the error rule
       (an out-of-range index or a row or gradient read error under the abort
       rule, an offset error or an array read error) is taken at the latest in
       the cycle of an APB read that shows its log entry, because the
       specification aborts the job and logs the event at the same point. A
       row write error does not abort the job.

While a scatter-add job that the model expects to end by the error rule
runs, the environment reads and pops the oldest error log entry every eight
cycles in which the APB port is free, and adds the entries to those it
drains at the end of the phase. Bursts seen before an abort is known are
checked once it is.

At the end of each phase every row named by a scatter-add job must hold its
final value, or, when the job ended by an abort, the value after some prefix
of its own updates. Rows with a write error response are not compared. The
rows written and the R beats of the job must lie within the model's bounds,
``COUNT_ROWS_WRITTEN`` must equal the rows whose last write response the
memory model has sent, and ``COUNT_BYTES`` must equal 64 bytes for each R
beat. Row read error entries (code 2) must number between the model's minimum
and maximum, because how often a row is read depends on timing. Row write
error entries (code 6) of a row must number exactly the writes of that row
that the memory model answered with an error on either burst, so a row split
at 4 KB logs one entry for a write whose two bursts both fail. This holds for
an aborted job as well, because its writes already issued complete.

The environment follows every R beat of both row managers and keeps, for each
burst of a scatter-add job answered with an error, the cycle of its first
error beat. A job that ends in an abort status has its abort in effect by the
end of the APB write to ``ABORT_JOB`` or ``ABORT_QUEUE``, or by the end of the
abort watch's ``LOG_ENTRY0`` read that returned the aborting entry, whichever
comes first. The job's code 2 entries for a row or gradient vector from one
port must then be no more than that port's bursts of the row or vector whose
first error beat came in or before that cycle, so a burst answered later adds
no entry. The two bursts of a row split at 4 KB count as two here, which
lets such a read log twice without being caught. Responses before the abort
are not required to be logged.

``COUNT_STALLS`` is read at the end of every phase with a scatter-add job and
compared with its value at the last such read, a reset or a ``COUNT_CLEAR``
write. A port waits for a scatter-add job only between the first read of the
job's offsets and its completion address, so each port adds at most one in
each cycle of those spans, merged over the jobs. A port that none of the
job's indices reach adds nothing, unless the job has an out-of-range index or
ends in an abort status, when either port may have had an index to allocate.
The check is skipped when a gather job ran since the last read or a job has
no record, because gather jobs are bounded only by ``counter_stalls``. No
lower bound is checked, since the specification does not say when a port
must wait.

Accuracy
~~~~~~~~

``check_arith.py`` also compares the model's update, ``narrow(fma(c, g,
x))`` for every table and gradient format, and its coefficients with
SoftFloat. ``dv/check/check_scatter.py`` runs 162 random jobs through the
model over every table format, pooling mode and gradient format, with rows
that recur, out-of-range indices, error responses, tiny, huge and special
values, and checks every element of every row against float64 with the bound
of the specification, in which *k* is the number of updates of the row. With
``--rtl FILE`` it checks the rows that ``scatter_float64`` dumps from an RTL
run: for each row of each table, its value before the round, the coefficient
and gradient vector of each update in index order (an out-of-range index has
none), and its value after the round. The coefficients of the dump are the
model's, and a row named by no index must be unchanged.

Tests
~~~~~

The tests are listed in ``dv/tb/tests_scatter.txt``. Unless a test says
otherwise it runs with the ``short`` profile and clock gating on.

.. list-table::
   :header-rows: 1
   :widths: 24 58 18

   * - Test
     - Covers
     - Review case
   * - ``scatter_formats`` (``_long``, ``_shared``)
     - Every table format with every gradient format, each with sum,
       weighted sum and mean, 32- and 64-bit indices, specials in rows,
       weights and gradients, rows repeated within and across bags.
     -
   * - ``scatter_repeat_pending``
     - Row 7 repeated in one bag while its first read is held 600 cycles. It
       must be read fewer times than its five occurrences, so at least one
       joined it.
     - SA1
   * - ``scatter_across_bags``
     - One row in every bag of a job, with empty bags.
     - SA1
   * - ``scatter_alternating`` (``_zero``)
     - Two rows of one port alternating 64 times, and two rows of different
       ports.
     - SA1
   * - ``scatter_same_row`` (``_zero``)
     - Every index of the job names one row, which must be read fewer times
       than it occurs.
     - SA1
   * - ``scatter_close_recur`` (``_long``)
     - FP32 rows of dimension 1,024, so 8 destinations fill a port. Each new
       row is followed after 1, 2 and 3 occurrences by the row it closes,
       while AW is held low two thirds of the time. At least one recurring
       row must be read again. The test also covers P1 of the update
       protocol model.
     - SA1
   * - ``scatter_victim_busy``
     - P4 of the update protocol model. One bag names eight FP32 rows of
       dimension 1,024 on each port and then a ninth row per port, with the
       ``long`` profile and the eight opening reads held 1,000 cycles more.
       All eight opening reads of a port must be in flight at once, and the
       ninth row must not be read before one of them is answered. The ninth
       row is likely to reach the port while all eight reads are in flight,
       but this is not checked, and the choice of the closed row is checked
       only through the final table.
     - SA1
   * - ``scatter_small_rows`` (``_long``)
     - Rows of 16 and 32 bytes packed at their own pitch, so beats hold rows
       of both ports. A read must meet a beat shared with a row under write.
     - SA4
   * - ``scatter_shared_beat`` (``_long``)
     - FP32 rows of dimension 8 at a pitch of 32 bytes, so rows 2k and 2k+1
       share a beat and belong to different ports. The two rows of a beat
       are named in turn, by 512 indices in one job and 400 in another. A W
       beat must meet a beat under the other port's outstanding write.
     - SA4
   * - ``scatter_rows_4k``
     - FP32 rows of 4 KB at a pitch of 4,160 bytes and FP16 rows of 2 KB,
       written in two bursts across 4 KB.
     - SA5
   * - ``scatter_odd_rows`` (``_long``, ``_3``)
     - FP32 rows of dimension 23 at a pitch of 92 bytes and BF16 rows of
       dimension 61 at a pitch of 124 bytes, which start and end inside
       beats.
     - SA4
   * - ``scatter_range``
     - Out-of-range indices mid-bag under the zero rule, and under the abort
       rule followed by a job that reads the rows the aborted one left.
     -
   * - ``scatter_row_error_zero``, ``scatter_row_error_abort``
     - SLVERR on a row read and DECERR on a row write of repeated rows under
       the zero rule. Under the abort rule the read answers DECERR and ends
       the job with READ_ERROR. The row given SLVERR on its write is then
       normally dropped with the open destinations before it closes, so no
       SLVERR write response is expected here.
     -
   * - ``scatter_write_slverr``
     - SLVERR on the writes of an FP16 row of each port under the zero rule,
       then SLVERR and DECERR on the writes of two FP32 rows under the abort
       rule, with a job queued behind each. Both jobs must end WRITE_ERROR,
       with a log entry (code 6) from the port of each failed row and every
       other row updated, and the memory model must have given at least one
       SLVERR (and one DECERR) write response. The failed rows are refilled
       and read again by a gather and a scatter-add job, which must end OK.
     -
   * - ``scatter_reuse_read_error``
     - P2 of the update protocol model. One bag names eight FP32 rows of
       dimension 1,024 on port 0, a ninth row C with SLVERR on its read and
       the first row A again, while AW is held until the read of C is
       answered. The read of C must be answered before the write response of
       A. Under the zero rule the job must end OK_FLAGGED with
       ``FLAGGED_ROWS`` 1 and a single log entry, the row read of C, and
       under the abort rule it must end READ_ERROR. C is likely to open in
       the destination that A left, but the ports cannot show it.
     - SA1
   * - ``scatter_gradient_error``
     - DECERR on a gradient read under the zero rule and SLVERR under the
       abort rule, on a bag with indices in both ports.
     -
   * - ``scatter_array_error``
     - Error responses on the offset, index and weight arrays and a decreasing
       offset, each in the middle of a scatter-add job.
     -
   * - ``scatter_invalid``
     - Max pooling and INT8 and INT4 tables complete INVALID with the mode
       and format causes.
     -
   * - ``scatter_abort_inflight``
     - A software abort at 264 cycles of latency once the reads in flight
       stop growing and writes are outstanding, checked by the prefix rule,
       and a job after it on the rows left. A port holds at most 64 rows in
       a scatter-add job, so the abort meets about 60 row reads and 60 write
       bursts per port rather than the 256 reads of ``abort_inflight``.
     -
   * - ``scatter_abort_split``
     - AW held after the first burst of a row across 4 KB and the job
       aborted while the second waits. The row must be written whole.
     - SA5
   * - ``scatter_abort_queue``
     - A queue abort with a scatter-add job writing and a gather and a
       scatter-add job queued behind it.
     -
   * - ``scatter_abort_then_scatter``
     - P3 of the update protocol model. Four jobs whose first bag names 20
       FP32 rows of dimension 1,024 on port 0, with row reads held 2,000
       cycles, are aborted by software 100 cycles after the bag's gradient
       read and before its last row is read. Each must complete ABORTED under
       the prefix rule, and a job of 24 bags on the same port must then
       complete OK. A bag of this dimension claims 16 of the port's 64
       gradient words, so claims kept by the aborted bags would stop the last
       job. The later occurrences of the bag are likely to be in the port at
       the abort, but this is not checked.
     - SA1
   * - ``scatter_gather_order`` (``_8``)
     - Gather, scatter-add, gather, two scatter-add jobs and a gather on one
       table, each predicted from the rows the jobs before it left.
     -
   * - ``scatter_cache_stale``
     - Gathers fill the cache, a scatter-add job runs with the cache off, and
       a gather with the cache on reads the updated rows.
     - SA2
   * - ``scatter_cache_toggle``
     - ``CACHE_ENABLE`` and the way mask changed during a scatter-add job on
       a cacheable table, no hit counted during it, and a gather after it.
     - SA2
   * - ``scatter_qchannel``
     - A quiescence request with row writes outstanding is denied, and one
       after the job is accepted.
     -
   * - ``scatter_reset``
     - Two resets, each once a write address waits for ``awready``, a burst
       waits for write data and a burst waits for its response. The first is
       followed by an APB read in the first cycle after reset and the second
       by a doorbell, which must wait until ``qreqn`` rises and then complete
       with ``pslverr`` without a descriptor read, because reset cleared
       ``RING_ENABLE``. Each is followed by a job on the table as the reset
       left it.
     -
   * - ``scatter_clock_gating_off``
     - Scatter-add and gather jobs with ``CLOCK_GATING`` 0, then 1.
     -
   * - ``scatter_clock_gating_idle``
     - No port clock edge while idle after a scatter-add job (see Power).
     -
   * - ``scatter_random`` (``_long``, ``_shared``, ``_21``, ``_shared_40``)
     - Random scatter-add and gather jobs on five shared tables with random
       formats, dimensions up to 1,024, pitches, bases, rules and
       out-of-range indices.
     - SA4
   * - ``scatter_random_errors`` (``_long``)
     - The random case with a byte of one row of each table failing on reads
       and of another on writes, a failing gradient vector in a quarter of
       the scatter-add jobs and the abort rule in 30% of all jobs. A job that
       may end in an abort, or that leaves a row whose write failed, is
       checked before the next is posted, and the failed row is then written
       again by the testbench, because its bytes are undefined.
     -
   * - ``scatter_float64``
     - Nine rounds of a job on each of nine tables (FP32, FP16 and BF16 of
       dimension 8, 33 and 100) with every pooling and gradient format and
       one row named 20 times per job. The rows are dumped and checked
       against float64 by ``check_scatter.py --rtl`` as described under
       Accuracy.
     -
   * - ``perf_scatter_fp16_d128``
     - The throughput case with the shared-bandwidth memory: FP16 rows of
       dimension 128, FP32 gradients, 4,000 unique random rows in bags of
       40, 200 to 264 cycles on reads and write responses, cache off. Both
       ports must reach 80% data cycles.
     - SA3
   * - ``perf_scatter_fp16_d128_separate``
     - The same case with separate read and write bandwidth, reported only.
     - SA3
   * - ``perf_scatter_zipf``
     - Zipf (s = 1.05) over an FP32 table of one million rows of dimension
       64, shared bandwidth. Reports row reads per occurrence, the
       occurrences served without a read, and data cycles.
     -
   * - ``perf_scatter_one_row``
     - Every index names one row, shared bandwidth. Reports cycles and data
       cycles.
     -
   * - ``open_scatter_stalls``
     - ``COUNT_STALLS`` on port 0. 300 joins of one row answered 4,000
       cycles late (301 entries) must count between 2,000 and the job's
       cycles. Waits for room for a row (80 rows answered late), for room in
       the gradient buffer (12 bags of one FP32 row of dimension 1,024, first
       gradient late) and for a row's write-back (AW held 2,000 cycles) must
       each count 0, and each case checks that its wait happened.
     -
   * - ``open_scatter_abort_read_log``
     - A failing row read and a failing gradient read answered 3,000 cycles
       after ``ABORT_JOB``, then after ``ABORT_QUEUE``, log no code 2
       entry. Under the abort rule a failing read on port 1 answered 3,000
       cycles after the aborting entry was read is not logged either.
     -
   * - ``open_write_error_abort``
     - A row write error answered before a software abort, a row write whose
       AW came before the abort and whose error response came after it, and
       an output write error answered before an abort. Each job ends ABORTED
       with the write error logged.
     -
   * - ``open_scatter_abort_before_start``
     - Scatter-add jobs that never start: aborted while a gather job ahead
       runs, aborted while a finished job ahead waits for room in the
       completion ring, held behind six jobs, an invalid job and a job of
       zero bags. None may read an array, row or gradient or write a row,
       and a later gather must hit on all 64 rows. A scatter-add job that
       starts must then leave no hit, which shows that the check sees an
       invalidation.
     -
   * - ``spec_*`` (``dv/tb/tests_spec.txt``, 21 tests)
     - Directed checks of statements of the specification that no other
       top-level test checked: register decode, fields and reserved bits,
       ring write rules, held aborts, unread descriptor bytes and weights,
       arrays that wrap past the top of the address space, the IDs and
       bursts of the control streams, output bursts awaiting responses, log
       saturation and log addresses, way changes while busy, Q-Channel denial
       while a completion write is outstanding, row bursts, scatter-add
       counters and jobs that never start, the ``COMPLETION`` cause per job,
       aborts while a job waits for ring room, and quiescence denied while
       descriptors are posted to a halted queue until ``RING_ENABLE`` is
       cleared.
     -
   * - ``ring_tail_back_*`` and ``ring_head_back_*``
       (``dv/tb/tests_rings.txt``)
     - ``SQ_TAIL`` written back below a descriptor whose read waits for
       ``arready`` or whose data is held back, and below it to exactly
       ``SQ_HEAD``, and ``CQ_HEAD`` written back while four records wait for
       ``awready``, or swept across the cycles before a record's address is
       offered. Every backward write must be refused with its value kept,
       every descriptor read and record offer is checked against the
       ``SQ_TAIL`` or ``CQ_HEAD`` in force when it is made, and a write of the
       value held must be accepted.
     -
   * - ``ring_submit_*`` (``dv/tb/tests_ring_submit.txt``)
     - Requests that meet on the submission ring, in rings of two to 65,536
       descriptors. Doorbells land in the cycle of a descriptor's address
       handshake or last beat and fill the ring with reads in flight, slots
       are rewritten as soon as ``SQ_HEAD`` passes them, job, held and queue
       aborts are swept over the cycles of a fetch held by ``arready`` or by
       its data, reads and record writes fail around the fetch,
       ``RING_ENABLE`` is written around doorbells and halts, and Q-Channel
       requests meet doorbells. A watch checks every descriptor read for ring
       order, once only and never beyond ``SQ_TAIL``, allows after an abort
       or a halt only the reads and records that could be requested before
       it, and checks that ``SQ_HEAD`` passes no descriptor whose read has not
       returned. Sequence numbers near 2^32 are not reached, because the ring
       counts start from zero.
     -
   * - ``ring_complete_*`` (``dv/tb/tests_ring_complete.txt``)
     - Requests that meet on the completion ring, in rings of two to eight
       records. ``CQ_HEAD`` writes are swept across the cycles of a record's
       address handshake, answer and count, and made with partial strobes,
       full rings with every slot waiting meet job and queue aborts, record
       writes fail with records queued behind them, ``RING_ENABLE`` is
       cleared around records in flight, and interrupts are compared with
       ``CQ_TAIL``. A watch checks every record write against the ``CQ_HEAD``
       in force when it is offered, its slot and its fields, and checks that
       after a failing answer only records that could be requested before the
       halt are offered, at most four in flight.
     -
   * - ``hunt_*``, ``beat_stress_abort_output`` and
       ``beat_stress_abort_slice`` (``dv/tb/tests_hunt.txt``)
     - Combinations no other test makes: gather and scatter-add jobs in one
       ring with software, held and queue aborts and a paused completion
       ring (``hunt_abort_mix``), quiescence requests during and between
       jobs, indices at the row-count limit and past 2^48, arrays that wrap,
       refused register writes among running jobs, read errors on either
       side of a 4 KB split, resets at random points, aborts swept across
       the bursts of 4 KB output vectors (``hunt_abort_output``), held aborts
       dropped with the ring, and a queue abort with descriptors behind the
       slots. ``hunt_abort_output``, ``hunt_abort_mix`` and the two
       ``beat_stress`` seeds found output addresses of aborted jobs reaching
       the pins after the abort, once in the control manager's address
       slice and otherwise in the writer.
     -

The rows of a job that a later scatter-add job of the same phase updates
again are checked through that later job, whose prediction starts from the
rows the earlier one leaves.

.. list-table:: Throughput results (seed 1)
   :header-rows: 1

   * - Test
     - Port 0
     - Port 1
   * - ``perf_scatter_fp16_d128`` (target 80%)
     - 97.9% data cycles
     - 97.4% data cycles
   * - ``perf_scatter_fp16_d128_separate``
     - 89.4% data cycles
     - 89.4% data cycles
   * - ``perf_scatter_zipf``
     - 75.6% data cycles, 0.687 row reads an occurrence
     - 68.9% data cycles, 0.652 row reads an occurrence
   * - ``perf_scatter_one_row``
     - no traffic
     - 1,600 occurrences in 14,527 cycles, one row read and one row write

In the separate-bandwidth case a cycle with both an R and a W beat counts
once, so the figure is the share of cycles with any data beat.

Cover points
~~~~~~~~~~~~

Most of what the update table, the close queue and the row writer decide
cannot be seen at the ports, so it is counted by cover points in bound
modules under ``dv/coverage`` (``mk_update_table_cov``,
``mk_reduce_rows_cov``, ``mk_row_writer_cov``,
``mk_index_streamer_scatter_cov`` and ``mk_index_streamer_range_cov``) and by
scatter-add points added to ``mk_rob_cov`` and ``mk_emb_cov``. The counts of
the two ports add up, and the coverage check of ``make test`` fails when any
point is missed. The range unit is shared by the bag former and the
scatter-add path, so its points are counted for each of them and named by the
instance that holds the unit (``former`` or ``scatter``). The update table
and the row writer have no case statement on a state register. The action
stage of the update table and the address side of the row writer keep their
state in valid flags (``action_valid``, ``gradient_sent``, ``header_valid``,
``second_pending``), and Verilator places no line or branch point on their
continuous assignments, so each of their decisions is a cover point.

The table gives the tests that hit each point in the run of the scatter-add
tests described below. A count in parentheses is how many of the 43 tests of
that run hit it.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Cover point
     - Shows
     - Hit by
   * - ``mk_update_table_cov.c_open_destination``
     - An occurrence of an absent row opens a destination.
     - every test (43)
   * - ``c_join_open_destination``
     - An occurrence joins a destination found in the table.
     - ``scatter_repeat_pending``, ``scatter_alternating`` (32)
   * - ``c_join_row_in_action_stage``
     - An occurrence joins the row that the occurrence ahead of it opened or
       joined in the cycle before, which the table does not show yet.
     - ``scatter_same_row``, ``scatter_repeat_pending`` (35)
   * - ``c_wait_on_closing_row``
     - An occurrence waits for the last write response of its closing row.
     - ``scatter_close_recur``, ``scatter_small_rows`` (15)
   * - ``c_open_after_wait``
     - That occurrence opens the row again once the write is answered.
     - ``scatter_close_recur``, ``scatter_odd_rows`` (15)
   * - ``c_close_table_full``
     - A close on demand with all 64 destinations open (rows of one or two
       accumulator words).
     - ``perf_scatter_fp16_d128``, ``scatter_small_rows`` (16)
   * - ``c_close_accumulator_full``
     - A close on demand when the accumulator words are taken (rows of three
       words or more).
     - ``scatter_close_recur``, ``scatter_victim_busy`` (10)
   * - ``c_close_end_of_stream``
     - A close at the end-of-stream marker.
     - every test but ``scatter_abort_split`` (42)
   * - ``c_close_oldest_of_several``
     - A close on demand with several idle destinations, where the least
       recently joined one is not the lowest numbered.
     - ``scatter_close_recur``, ``perf_scatter_fp16_d128`` (18)
   * - ``c_close_meets_compare``
     - The row being closed is the row of the occurrence in the compare stage,
       which must then wait.
     - ``scatter_close_recur``, ``scatter_small_rows`` (11)
   * - ``c_demand_without_idle_destination``
     - An occurrence needs a destination while every open one has steps in
       flight, so nothing can close.
     - ``scatter_victim_busy``, ``perf_scatter_fp16_d128`` (22)
   * - ``c_request_queue_full``
     - The queue to the reorder buffer is full and holds the action stage.
     - ``scatter_close_recur``, ``scatter_small_rows`` (30)
   * - ``c_gradient_buffer_full``
     - A bag's gradient load waits for room in the gradient buffer.
     - ``scatter_rows_4k``, ``scatter_abort_then_scatter``, ``scatter_random``
       (6)
   * - ``c_closing_rows_full``
     - A close waits because 64 rows are closing.
     - ``scatter_abort_inflight``, ``scatter_small_rows_long`` (2)
   * - ``c_occurrence_dropped``
     - An occurrence of an aborted job is dropped.
     - ``scatter_abort_inflight``, ``scatter_abort_split``, ``scatter_range``
       (5)
   * - ``c_destinations_dropped``
     - The end-of-stream marker of an aborted job drops the open destinations.
     - ``scatter_abort_inflight``, ``scatter_row_error_abort`` (8)
   * - ``c_end_of_stream_after_abort``
     - The table reports the port done for an aborted job.
     - ``scatter_abort_inflight``, ``scatter_abort_queue`` (8)
   * - ``mk_reduce_rows_cov.c_close_queue_full``
     - A close waits because the datapath's close queue holds eight rows.
     - ``perf_scatter_fp16_d128``, ``scatter_small_rows`` (14)
   * - ``c_close_queue_four_rows``
     - Four or more closed rows wait for their drain.
     - ``perf_scatter_fp16_d128``, ``scatter_close_recur`` (22)
   * - ``c_failed_row_drained``
     - A destination whose opening read failed is drained without a write.
     - ``scatter_row_error_zero``, ``scatter_reuse_read_error``
   * - ``c_row_without_update_drained``
     - A destination whose every update was dropped is drained without a
       write.
     - ``scatter_gradient_error``
   * - ``c_drain_waits_for_writer``
     - A drained row waits for the row writer to take its header.
     - ``scatter_small_rows``, ``scatter_odd_rows_3``
   * - ``mk_row_writer_cov.c_row_written_in_two_bursts``
     - A row across 4 KB is written in two bursts.
     - ``scatter_rows_4k``, ``scatter_abort_split`` (17)
   * - ``c_second_burst_waits``
     - The second burst of such a row waits for ``awready``.
     - ``scatter_rows_4k``, ``scatter_odd_rows`` (14)
   * - ``c_abort_between_two_bursts``
     - A job is aborted after the first burst address of a row across 4 KB is
       presented and before the second is taken.
     - ``scatter_abort_split``
   * - ``c_abort_with_row_writes_in_flight``
     - A job is aborted with row writes awaiting responses.
     - ``scatter_abort_inflight``, ``scatter_abort_queue``,
       ``scatter_abort_split``, ``scatter_reuse_read_error``
   * - ``c_aborted_row_dropped``, ``c_failed_row_dropped``
     - A closed row of an aborted job, or a failed row, leaves without a
       write.
     - ``scatter_abort_inflight``, ``scatter_row_error_zero`` and others (4
       and 3)
   * - ``c_drop_waits_for_response``
     - A dropped row waits for a cycle without a write response.
     - ``scatter_abort_inflight``
   * - ``c_row_queue_full``
     - The queue of rows between the address and data sides is full.
     - ``scatter_random_shared_40`` (``scatter_random_21`` before the reorder
       buffer's write stage)
   * - ``c_beat_waits_for_address``
     - A packed beat waits for the address of its burst.
     - ``scatter_close_recur``, ``scatter_abort_split`` (11)
   * - ``c_beat_buffer_full``
     - Packing stops because eight beats wait for ``wready``.
     - ``perf_scatter_fp16_d128``, ``scatter_rows_4k`` (21)
   * - ``c_write_response_out_of_order``
     - The last response of a row arrives while an older row still waits.
     - ``perf_scatter_fp16_d128``, ``scatter_small_rows`` (28)
   * - ``c_write_decerr``
     - DECERR on a row write.
     - ``scatter_row_error_zero``, ``scatter_write_slverr``
   * - ``c_write_slverr``
     - SLVERR on a row write.
     - ``scatter_write_slverr``, ``scatter_random_errors`` (see below)
   * - ``mk_rob_cov.c_scatter_row_read_slverr``
     - SLVERR on the opening read of a row.
     - ``scatter_row_error_zero``, ``scatter_reuse_read_error``
   * - ``c_scatter_row_read_decerr``
     - DECERR on the opening read of a row.
     - ``scatter_row_error_abort``
   * - ``c_scatter_gradient_read_error``
     - An error response on a gradient read.
     - ``scatter_gradient_error``
   * - ``mk_index_streamer_scatter_cov.c_range_zero``
     - An out-of-range index under the zero rule.
     - ``scatter_range``, ``scatter_random_21``, ``scatter_random_shared``
   * - ``c_range_abort``
     - An out-of-range index under the abort rule.
     - ``scatter_range``
   * - ``mk_index_streamer_range_cov.scatter.c_range_zero_mid_bag``
     - An out-of-range index under the zero rule with indices of its bag
       before and after it.
     - ``scatter_range``, ``scatter_random_21``, ``scatter_random_shared``
   * - ``mk_index_streamer_range_cov.scatter.c_range_abort_mid_bag``
     - The same under the abort rule.
     - ``scatter_range``
   * - ``mk_index_streamer_scatter_cov.c_stop_ends_stream``
     - An abort ends a job's index stream early.
     - ``scatter_abort_inflight``, ``scatter_abort_queue``, ``scatter_range``
   * - ``c_pair_to_both_ports``
     - Two indices taken in one cycle go to different ports.
     - ``perf_scatter_fp16_d128``, ``scatter_alternating`` (36)
   * - ``c_record_queues_full``
     - The port record queues hold the group stage.
     - the four ``perf_scatter`` tests, ``scatter_abort_inflight``
   * - ``c_mean_reciprocal``
     - A mean bag's reciprocal leaves the divider.
     - ``scatter_formats``, ``scatter_across_bags`` (24)
   * - ``mk_emb_cov.c_row_writes_share_beat_across_ports``
     - Both ports have row writes outstanding to the same 64-byte beat.
     - ``scatter_small_rows``, ``scatter_odd_rows`` (16)
   * - ``c_row_writes_share_beat_in_port``
     - Two rows of one port have writes outstanding to the same beat.
     - ``scatter_small_rows``, ``scatter_odd_rows`` (12)

The other scatter-add points of ``mk_emb_cov``, ``mk_job_engine_cov``,
``mk_reduce_cov`` and ``mk_unpack_cov`` (a scatter-add start, row writes on
both ports, a row write error, a reset with row writes in flight, a job
waiting behind a scatter-add job, a scatter-add job waiting for slots, an
aborted scatter-add job, rounding to each 16-bit table format, a kept row
value and a failed join, a step held for a drain, join steps and gradient
loads of each format) are also hit by these tests.
``c_reset_with_row_writes_in_flight`` and ``c_reset_with_reads_in_flight`` are
taken at the edge into a reset, because in the power-on reset the counts they
test still hold random values.

Two conditions are left to the unit testbenches. All 16 write IDs of a port
full (64 rows awaiting responses) needs every closing row in the writer at
once, which no top-level test reaches. The ``row_writer`` testbench reaches
64 rows outstanding in its small-row phase and checks it. A second burst
address issued after the abort, with the first burst address still waiting
for ``awready`` when the abort is taken, is counted by the same testbench
(``second_bursts_after_abort``).

Coverage of the scatter-add RTL
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These figures were measured on the unit testbenches of the units that hold
scatter-add logic and the tests of ``dv/tb/tests_scatter.txt``, both seeds of
each unit testbench and every variant, with coverage on:

.. code-block:: sh

   python3 dv/run_tests.py --build build/cv --jobs 2 --coverage \
     --tests 'update_table row_writer reduce index_streamer row_addr unpack rob scatter_* perf_scatter_*'
   python3 dv/coverage/check.py --data build/cv/coverage --per-file \
     --files 'rtl/port/mk_update_table*' 'rtl/port/mk_row_writer*' \
       'rtl/ctrl/mk_index_streamer_scatter.sv' 'rtl/port/mk_reduce*' \
       'rtl/port/mk_row_addr*' 'rtl/port/mk_unpack.sv' 'rtl/port/mk_rob*' \
     --covers 'mk_update_table_cov.*' 'mk_row_writer_cov.*' 'mk_reduce_rows_cov.*' \
       'mk_index_streamer_scatter_cov.*' 'mk_rob_cov.c_scatter_*' 'mk_emb_cov.c_row_write*' \
       'mk_emb_cov.c_scatter_*' 'mk_reduce_cov.c_scatter_*' 'mk_unpack_cov.c_join_*' \
       'mk_unpack_cov.c_gradient_*' 'mk_job_engine_cov.c_scatter_*' \
       'mk_job_engine_cov.c_job_waits_behind_scatter'

The runs were made in separate invocations of ``dv/run_tests.py`` into the
same folder (unit testbenches, then the top-level tests), and the check was
given their joined run lists with ``--runs``. The whole files are counted,
gather logic included. The files of ``mk_reduce``, ``mk_row_addr``,
``mk_unpack`` and ``mk_rob`` are at 100%, so their scatter-add parts are too.

.. list-table::
   :header-rows: 1

   * - Design file
     - Source lines
     - Branches
   * - ``mk_update_table.sv``
     - 192 of 192
     - 60 of 60
   * - ``mk_update_table_age.sv``
     - 14 of 14
     - 4 of 4
   * - ``mk_row_writer.sv``
     - 41 of 41
     - 18 of 18
   * - ``mk_row_writer_pack.sv``
     - 75 of 75
     - 36 of 36
   * - ``mk_row_writer_response.sv``
     - 70 of 70
     - 24 of 24
   * - ``mk_index_streamer_scatter.sv``
     - 203 of 207 (98.1%)
     - 79 of 82 (96.3%)
   * - ``mk_reduce.sv``, ``mk_reduce_rows.sv``, ``mk_reduce_bags.sv``,
       ``mk_reduce_group.sv``
     - 234 of 234
     - 132 of 132
   * - ``mk_row_addr.sv`` and its three submodules
     - 292 of 292
     - 122 of 122
   * - ``mk_unpack.sv``
     - 151 of 151
     - 68 of 68
   * - ``mk_rob.sv``, ``mk_rob_lookup.sv``, ``mk_rob_tracker.sv``
     - 297 of 297
     - 188 of 188
   * - All of the above
     - 1,569 of 1,573 (99.7%)
     - 731 of 734 (99.6%)

The table comes from a run made before ``scatter_write_slverr`` was written,
and 62 of the 63 points selected were hit. The miss, ``c_write_slverr``, is
hit by ``scatter_write_slverr`` and ``scatter_random_errors``. The two
mid-bag range points were then part of ``mk_index_streamer_scatter_cov``, and
``'mk_index_streamer_range_cov.scatter.*'`` now selects them. The exclusion of
the drain state machine's default arm in ``mk_reduce_bags.sv`` applies, and
the scatter-add RTL needs no exclusion of its own.

The full ``make test`` of the clean-clone ``.ci/run`` reaches 206 of 206 cover
points, both range unit holders included, 3,516 of 3,520 source lines and
1,460 of 1,462 branches of the whole design. The index streamer, the update
table and the row writer are at 100% of lines and branches. Only
``scatter_random_shared_40`` reaches ``c_row_queue_full``, and only
``range_behind_error`` reaches the range unit's wait for a pending array or
offset log entry, with the entry from the job posted behind. No case with the
job's own entry reaches that wait, and a scatter-add job never has a running
job behind it.

Adagrad
-------

An Adagrad job is checked at the row managers while it runs and through the
rows and momenta it leaves. For every row the job names, the model predicts
the row and its momentum after each prefix of the row's runs in position
order, and the environment compares both byte for byte once the record is in.
The model's FP32 square root works on the exact integer square root of the
significand, widened so that a sticky bit lies below the rounding position,
and does not use the host's floating point. A momentum array is placed
beside each table, apart from its rows, arrays and gradient vectors, and the
table descriptor's words 6 and 7 name it.

Checks
~~~~~~

An Adagrad job runs alone, so the row manager traffic from its first array
read to the next job's first array read or its own completion address
belongs to it. These checks add to those of the scatter-add section, which
keep applying to gather and scatter-add jobs.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Port
     - Check
   * - Reads
     - Every read is one beat holding the momentum of a row of the port, the
       beats of a row of the port (split at 4 KB), or the beats of the
       gradient vector of a position whose row is on the port. A momentum or
       row read fails when the bytes of each candidate row or momentum word
       in its beats are under an outstanding write, and poison covers the
       rest. Other reads are allowed only once the job has made all the reads
       it needs, or when it may end in an abort, because a later job can
       start before the completion address is out. The order of a run's
       reads is not checked.
   * - Write shape
     - The strobes of a burst cover one run of bytes, which is either the 4
       bytes of one momentum word in a burst of one beat, or one whole row or
       its part on one side of a 4 KB boundary, in exactly the beats that hold
       it. The row hashes to the manager's port and has a run that writes.
   * - Write order
     - For each row the writes come as first row part, second row part (rows
       across 4 KB) and momentum, run after run, and a row is never written
       more often than it has runs that write.
   * - Write data
     - Each row part and momentum word holds the model's value after the
       row's next run, until a write of the row is answered with an error,
       after which memory no longer holds what the next run reads.
   * - Completion
     - The completion address is issued with no row read or write
       outstanding and no row whose momentum write, or a response, is
       missing.
   * - Abort
     - No first burst of a row has ``awvalid`` rise after the cycle in which
       a software abort of the job is taken. Aborts by the error rule are not
       timed for Adagrad jobs.

At the end of each phase every row and momentum of an Adagrad job must hold
the values after the same prefix of the row's runs, the last one unless the
job ended in an abort status, and rows or momenta with a write error response
are not compared. A row that a later job of the phase changes again is
checked through that job. A job that was not aborted must have read each
run's momentum and row once and each gradient vector of a position on its
port once, and must have written exactly the runs that have a contributing
position and no failed read. ``COUNT_ROWS_WRITTEN`` must count one per run
whose row and momentum writes all have their responses, and ``COUNT_BYTES``
64 bytes for every R beat. Error log entries are exact, because every read
and write of an Adagrad job happens once whatever the timing.

Accuracy
~~~~~~~~

``dv/check/check_adagrad.py`` compares the model with SoftFloat, bit for bit,
on generated vectors with zeros of both signs, subnormals, infinities, NaN and
cancellation: the square root (about 20,000 vectors, with exact squares and
their neighbours), the FP32 add and divider, ``m + s / D`` for dimensions 8
to 1,024, ``k = lr / (sqrt(m') + eps)``, the apply step ``narrow(fma(-k, G,
widen(x)))`` for every table format, and the lane sums and fold by halves
(600 vectors of 8 to 1,024 elements with subnormal squares and sums near
overflow).

It also runs 144 generated jobs through the model, over every table format,
gradient format and both pooling modes, with sorted and unsorted positions,
runs of one row, out-of-range indices, bag numbers at and past ``BAGS``, read
and write errors on rows, momenta and gradient vectors, tiny values and NaN.
The runs, their contributing positions, the flagged count and the status are
recomputed from the specification's rules. Each row and momentum is then
checked against float64 with this bound. Every FP32 result lies within a
relative 2^-24 and an absolute 2^-150 of the exact operation on its operands,
a 16-bit table element within a relative 2^-11 and an absolute 2^-25 (FP16)
or 2^-8 and 2^-134 (BF16) of its FP32 value. The check follows the
specification's operations in order on float64 intervals, starting from the
exact inputs. Each operation is applied to the interval ends (squares and
products of intervals take the extreme products, the square root and the
division by a positive *d* are monotonic), and the result is widened by the
two terms above plus a relative 2^-50 for float64's own rounding. The model's
element and momentum must lie in the resulting intervals, and a row's next
run starts from the intervals of the last one. A run whose intervals reach
the largest finite value of FP32 or of the table format, or whose *d* is not
above zero, is not compared, and neither are later runs of its row. A NaN in
a contributing gradient or in the momentum must give the canonical NaN
momentum, and a NaN row element must stay NaN. Rows without a run that
writes must be unchanged bit for bit, including NaN momenta.

Tests
~~~~~

The tests are listed in ``dv/tb/tests_adagrad.txt``. Unless a test says
otherwise it runs with the ``short`` profile. The review cases are those of
the design review's Adagrad rows.

.. list-table::
   :header-rows: 1
   :widths: 26 56 18

   * - Test
     - Covers
     - Review case
   * - ``adagrad_formats`` (``_long``, ``_shared``)
     - Every table format with every gradient format, sum and weighted sum,
       32- and 64-bit indices, specials in rows, weights and gradients.
     -
   * - ``adagrad_rsr`` (``_zero``)
     - Positions (r, s, r) and (r, r, r, s, r, r) with r and s on different
       ports, on FP32 and FP16 tables. The model must form three runs.
     - AR1
   * - ``adagrad_unsorted`` (``_zero``)
     - 200 unsorted positions over six rows, at least 100 runs.
     - AR1
   * - ``adagrad_same_row`` (``_zero``)
     - Every position of a job names one row: one run of 300 positions.
     -
   * - ``adagrad_wide_rows``
     - FP32 rows of dimension 1,024 across 4 KB, with ``wready`` held low
       for 700 of every 850 cycles.
     - AR2
   * - ``adagrad_abort_apply``
     - A software abort written as soon as the job's first row address is
       seen, while other runs are in their apply steps.
     - AR2
   * - ``adagrad_abort_drain``
     - Write responses 300 to 500 cycles late, and a software abort once six
       momentum addresses are out and a momentum write awaits its response.
     - AR2
   * - ``adagrad_weighted_infinity``
     - An infinite weight on a failed gradient read and on a bag number past
       ``BAGS``. The model must predict no NaN.
     - AR4
   * - ``adagrad_all_dropped``
     - A run whose every gradient read fails, with a signalling NaN momentum,
       and a run whose every bag number is past ``BAGS``, with a quiet NaN
       that is not canonical. Both momenta must be unchanged.
     - AR4
   * - ``adagrad_bag_range``
     - Bag numbers at and past ``BAGS`` (up to 2^32 - 1 and 2^40) under both
       rules, and a job with ``BAGS`` = 0.
     - AR4
   * - ``adagrad_invalid``
     - A momentum base that is not a multiple of 4, a momentum array that
       reaches 2^48 (and one that ends just below it, valid), mean, max, INT8
       and INT4 tables, operation 3, and a job of zero positions.
     - AR5
   * - ``adagrad_range``
     - Out-of-range indices inside runs under both rules, which must not
       split them.
     -
   * - ``adagrad_read_errors`` (``_abort``)
     - SLVERR on a row and DECERR on a momentum word in several runs, and a
       gradient read error, under the zero and the abort rule.
     -
   * - ``adagrad_write_errors``
     - SLVERR and DECERR on a row write and on a momentum write, under both
       rules.
     -
   * - ``adagrad_reset``
     - Two resets with writes in flight on AW, W and B, followed by an APB
       access and by a doorbell in the first cycle after reset.
     -
   * - ``adagrad_mixed_jobs``
     - Gather and scatter-add jobs before and after Adagrad jobs on one
       cacheable table, posted together, with the cache on.
     -
   * - ``adagrad_random`` (``_long``, ``_fast``)
     - Random jobs over four tables with read errors, out-of-range indices
       and bag numbers past ``BAGS``.
     -
   * - ``perf_adagrad_fp16_d128``
     - The throughput case: FP16 table of dimension 128, FP32 gradients, 100
       bags of 40 unique random rows sorted by index, 200 to 264 cycles on
       reads and write responses, cache off, shared bandwidth. Target: at
       least 80% of cycles carry a read or write data beat on both ports.
     - AR3
   * - ``perf_adagrad_fp16_d128_separate``, ``perf_adagrad_zipf``,
       ``perf_adagrad_fp32_d8``, ``perf_adagrad_bf16_d1024``,
       ``perf_adagrad_one_row``
     - Reported without a bound: separate read and write bandwidth, a Zipf
       (s = 1.05) batch over a one-million-row FP32 table of dimension 64
       (positions per run, beats per position, data cycles), FP32 rows of
       dimension 8, BF16 rows of dimension 1,024, and 1,600 positions of one
       row.
     - AR3

The run-order tests of ``dv/tb/tests_adagrad_races.txt`` turn the
counterexamples R1 to R8 of the run-mode protocol model into directed cases.
They hold chosen write responses back through the harness's per-burst latency
and check, for every watched row, that each run reads its momentum before its
row and neither before both write responses of every earlier run of the row.

.. list-table::
   :header-rows: 1
   :widths: 30 52 18

   * - Test
     - Covers
     - Review case
   * - ``adagrad_r1_momentum_response``
     - Two runs of one row, the momentum response of the first held 3,000
       cycles, then its momentum address held past the row's response.
     - R1
   * - ``adagrad_r2_abort_between_writes``
     - A software abort after the row write address and before the momentum
       write, at three points. Both writes must complete.
     - R2
   * - ``adagrad_r3_shared_momentum_beat`` (``_shared_beat_random``,
       ``_long``)
     - Momentum words of the two ports in one beat written while the other
       is outstanding.
     - R3
   * - ``adagrad_r4_no_contribution``
     - Runs with no contributing position on FP32 and BF16 tables with
       signalling NaN rows and momenta, unchanged bit for bit.
     - R4, AR4
   * - ``adagrad_r5_held_responses``
     - Both write responses of a first run held, then only the row's.
     - R5
   * - ``adagrad_r6_run_without_write``
     - A run failed by each cause, followed by the end of the stream or by a
       second run of the row.
     - R6
   * - ``adagrad_r7_consecutive_runs`` (``_zero``),
       ``adagrad_r8_first_run_latency`` (``_zero``)
     - Positions (r, bag 0), (s, bag 1), (r, bag 2) with r and s on different
       ports, with the first run's responses at 3,000 cycles and at 0.
     - R7, R8, AR1
   * - ``adagrad_rsr_long_runs``, ``adagrad_unsorted_rules`` (``_long``,
       ``_fast``), ``adagrad_same_row_only``
     - Runs of several positions around a run of the other port, a row in
       many runs of an unsorted job under both rules, and every position on
       one row.
     - AR1

Every test of both lists ran on the integrated design with a harness built
without coverage. The tests that fail are listed in ``dv/known_failures.txt``
with their reasons. The environment's Adagrad checks were also run once on row
manager traffic made from the model and handed to the environment's hooks
directly, outside the committed tests. Clean traffic
passed, and a momentum written before its row, a wrong byte in a row write, a
row read under its own outstanding write, a missing run and a run on the other
port each failed. ``check_adagrad`` passes: every
SoftFloat vector matches, and 3,735 rows of the 144 jobs lie within the
bound with none left out.

Formal proof
------------

``make formal`` proves the tag bookkeeping of the reorder buffer with
SymbiYosys (``formal/rob/rob_tags.sby``). The harness
``formal/rob/formal_rob.sv`` holds one ``mk_rob`` with the bound checkers
``mk_rob_chk``, ``mk_rob_tracker_chk`` and ``mk_rob_lookup_chk``, and drives
every input of the reorder buffer freely except for the assumptions below.
Rows may be followers, cache lookups may hit or miss and reserve or not, fills
are taken or held at will, and aborts, range rules, SLVERR and DECERR are free.
Each group is proved unbounded by induction of depth one over strengthening
invariants written in the harness. Each task has a limit of 1,500 seconds of
wall time, because the longest tasks take 240 to 270 seconds on a quiet
machine and ran past 840 seconds under a load average of 20. A bounded task checks the rows group from reset to a depth of 13 cycles without
any of these invariants.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Proof
     - Product
   * - ``ENTRIES``
     - 8
     - 256
   * - ``BEAT_SLOTS``
     - 16
     - 512
   * - ``IDS``
     - 2
     - 16
   * - ``READS_PER_ID``
     - 2
     - 16
   * - Lookup queue and result queue
     - 16 rows and 8 results
     - the same

.. list-table::
   :header-rows: 1

   * - Assumption
     - Reason
   * - ``rst_n`` is low in the first cycle.
     - The state before the first reset is undefined.
   * - A row request that waits for ``ready`` keeps every field except
       ``leader_valid`` and ``leader``.
     - This is the handshake of the address generator, whose window may
       withdraw or change a match while the row waits.
   * - A row that is read spans at most 16 beats.
     - The beat buffer of the proof has 16 slots. At full size the largest
       row (65 beats) fits the 512 slots.
   * - R beats arrive only on an ID with a burst outstanding, in burst order
       within the ID, with ``rlast`` on exactly the last beat.
     - AXI4 read ordering.
   * - Every accepted lookup is answered exactly four cycles later with its
       own context. Hit, reservation and way are free.
     - The result timing of the cache port (``mk_cache_if``).
   * - Address bits 12 and up of a row request, its weight, R data and cache
       result data are zero.
     - No property reads them. The page offset stays free, so rows still
       split at 4 KB. The data held most of the state bits of the model.
   * - A request of a scatter entry kind has no leader and is not cacheable,
       and a join is a zero row.
     - The update table's requests to the reorder buffer.
   * - A slot number is chosen freely and held for the whole trace.
     - It names the slot of the per-slot groups.
   * - An entry number is chosen freely and held for the whole trace.
     - It names the entry of the entry groups.

The invariants are grouped, and each group is a task of its own. A group
assumes invariants of the cycle before and the invariants of lower groups in
the same cycle. No group assumes a property of the same cycle that depends on
it, so the argument closes by induction on time. The groups on beat slots are
stated for one slot that is chosen freely in the first cycle and then held,
and each assumes only that slot's invariants of the cycle before. Because the
slot is free, each proof holds for every slot, and the invariants over all
sixteen slots that other groups assume are their conjunction. The entry
groups are stated for one freely chosen entry in the same way. The tracker and
pending groups follow the reorder buffer's storage entry by entry rather than
by queue position, and "at most one place" is written as a chain of gates
rather than a count.

Two groups of invariants are stated over state that the harness keeps beside
the design. The holder of the chosen slot is a register that the harness moves
along the read of the slot (row of the lookup queue, lookup register, cache
stage, result, open run, tracker queue, burst, write stage) and clears when the
slot is written. The write stage is the register in front of the beat buffer
(``buffer_write``), where an R beat or a hit waits one cycle after the write
port has chosen it, and the holder, pending and entry groups count it as a
place of its own. The holders groups prove that the places computed from the
design's own state hold the slot exactly where the register says, one equality
per place, so "held by exactly one place" needs no count over places. The
pending group then follows from them in the same cycle. The harness also counts
the unwritten beats of every entry by where they wait: not yet popped from the
lookup queue, in the open run, in the tracker queue, in bursts and in the write
stage. Each entry group checks one of these counts against the places that hold
the beats, and the entry_total group checks that the five add up to the entry's
remaining beat count. The rows group needs only the totals and lookup counts of
the cycle before, because an entry with a row in the lookup queue can then not
be complete.

The checks group proves every assertion of the three bound checkers with all
invariants of the same cycle assumed. A group that is not proved, or reaches
the timeout, fails. ``make formal`` runs the tasks through the test runner as
entries named ``formal_<task>``, as many at once as the job slots allow, and
``make test`` runs them with every other test.

.. list-table::
   :header-rows: 1

   * - Group
     - Invariants
   * - lookup
     - The rows of the lookup queue, the issue position, the lookup register,
       the four cache stages and the result queue follow each other beat by
       beat, and the open run of missed beats ends at the oldest result.
   * - order
     - Entry pointers, shadow entry states, allocation and release order, and
       the two-beat output buffer.
   * - ids
     - Per-ID burst FIFOs against the bursts on the bus, R beats in the
       two-beat R buffer, ``rlast`` positions, and runs in the tracker queue of
       1 to 16 beats.
   * - regions
     - Beat regions follow each other in allocation order and add up with the
       free space to the buffer size, a follower shares its leader's region
       and beat count, and a leader knows its youngest follower.
   * - slots
     - Slot ownership, unwritten slots per entry against the remaining beat
       count.
   * - pending_lookup
     - At most one lookup place holds the slot: a row not yet fully issued,
       the lookup register, a cache stage or the result queue.
   * - pending_read
     - At most one read place holds the slot: the open run, the tracker queue
       or a burst.
   * - holders_lookup, holders_read, holders_write_stage
     - Every lookup place, every read place and the write stage hold the
       slot exactly when the harness's holder register names them.
   * - holders_written
     - The register names a place exactly while the slot is owned and
       unwritten.
   * - pending
     - The slot is held on at most one side (lookup, read or write stage),
       some place holds it while it is owned and unwritten, and no place holds
       it otherwise.
   * - reservations
     - The slot's reservation bit, line and way match the checker's shadow,
       and a reserved slot is owned, unwritten, in no lookup place and not in
       the write stage.
   * - fills
     - The pending fill and the fill queue match the checker's shadow, and the
       pending fill's slot is in the write stage.
   * - write_stage
     - A beat in the write stage belongs to an allocated entry that owns the
       stage's slot, and the slot is not yet written.
   * - tracker_runs, tracker_bursts
     - Every run in the tracker queue and every burst lies inside its entry's
       region.
   * - entry_lookup, entry_run, entry_queue, entry_bursts, entry_write_stage
     - The harness's count of the entry's beats not yet popped, in the open
       run, in the tracker queue, in bursts and in the write stage matches the
       beats that those places hold.
   * - entry_total
     - The five counts add up to the entry's remaining beat count without
       wrapping.
   * - rows
     - Every row of the lookup queue is a whole allocated region with an
       entry of its own.
   * - bounded
     - The rows group from reset to a depth of 13 cycles (abc bmc3).
   * - checks
     - Every assertion of ``mk_rob_chk``, ``mk_rob_tracker_chk`` and
       ``mk_rob_lookup_chk``.

The properties that the customer asks for map to these checker assertions:

.. list-table::
   :header-rows: 1

   * - Property
     - Assertions
   * - Every entry is allocated once and freed once
     - ``no_entry_allocated_twice``, ``freed_after_consumption``
   * - Rows are released in issue order
     - ``released_in_order``, ``released_once``, ``consumed_after_release``
   * - A leader is freed only after its youngest follower is consumed
     - ``leader_outlives_followers``, ``follower_of_waiting_leader``
   * - No beat slot is owned twice
     - ``no_double_allocation``, ``write_to_owned_slot``, ``slot_written_once``
   * - Every outstanding read's ID FIFO is consistent
     - ``outstanding_matches_fifo``, ``outstanding_within_limit``,
       ``beat_has_burst``
   * - No read outstanding or beat unwritten when an entry drains, aborted
       jobs included
     - ``freed_when_drained``, ``released_complete``, ``read_of_written_slot``
   * - A follower reads only its leader's beats
     - ``follower_reads_leader``, ``read_from_owned_slot``
   * - Cache results, runs, reservations and fills
     - ``result_in_lookup_order``, ``result_taken_in_sequence``,
       ``run_starts_at_first_miss``, ``hit_ends_run``,
       ``row_resolved_at_last_result``, ``reservation_of_popped_miss``,
       ``lookups_in_flight_counted``, ``reserved_once``,
       ``fill_only_when_reserved``, ``fill_for_every_reservation``,
       ``fill_to_reserved_way``

Each of them is also a concurrent assertion that runs in Verilator in the
reorder-buffer testbench and in every top-level test. The cover task reaches a
full reorder buffer, a second burst of a split row, both IDs full, a consumed
row, a consumed follower, a leader freed after its follower, a hit that ends a run of misses,
a reservation, an accepted fill and a row whose every beat hit, so the
environment is not vacuous. The cover task checks every point at step 15
alone, with yices, which each point reaches with the environment idling where
it needs to.

The reuse task searches from reset, step by step, for a full buffer of eight
entries that each read beats, an R beat taken by the write port while an older
entry still waits for one, and then an allocation that takes a beat slot again
after it was freed. It is first reached at step 12, so the bounded run of 13
cycles (steps 0 to 12) reaches the reuse of a beat slot. The pending group is not in the bounded run, because from reset it gets
no deeper than 7 cycles within the limit. It is proved unbounded through the
holders groups.

Every task proves its group on the same prepared design. The task ``prepare``
reads the harness with ``read_slang``, runs ``prep``, ``memory_map`` and
``opt -fast``, and writes the result as RTLIL (``formal_rob.il``) into its
work folder. Each of the other tasks reads that file and then applies only
its own selection of assertions, assumptions and covers. The test runner runs
``prepare`` once per run, before the first proof task, as the build
``rob_tags prepare``, and a failed preparation fails every ``formal_<task>``
entry. A task run by hand must therefore follow ``prepare`` with the same work
folder prefix, for example::

   sby --sequential -f --prefix build/h/formal/rob_tags formal/rob/rob_tags.sby prepare entry_queue

Note that a task run on its own reads whatever design the last ``prepare``
under that prefix left, and fails when there is none.

The test runner starts each task with ``-d`` and the folder that ``--prefix``
would give it (``build/h/formal/rob_tags_entry_queue``), so that every task
keeps its own status database. Under ``--prefix`` the tasks of a proof share
one database, and ``-f`` deletes it, so a task that started at the same moment
as another could fail with an sqlite ``disk I/O error`` before its proof began.

Update table
~~~~~~~~~~~~

``make formal`` also proves the bookkeeping of the scatter-add update table
with SymbiYosys (``formal/update_table/update_table.sby``). The harness
``formal/update_table/formal_update_table.sv`` holds one ``mk_update_table``
with its bound checker ``mk_update_table_chk`` and stands in for the address
generator, the job engine, the reorder buffer, the reduction datapath and the
row writer. Occurrences of new, open and closing rows, bag starts, the
end-of-stream marker, the reorder buffer's acceptance, step writes, taken
closes, write responses in any order, aborts, resets and the idle flag of the
rest of the port are free within the assumptions below. Every group is proved unbounded by induction of depth one
(``mode prove``) with smtbmc and yices, with a limit of 180 seconds per task.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Proof
     - Product
   * - ``DESTINATION_COUNT``
     - 4
     - 64
   * - ``CLOSING_COUNT``
     - 2
     - 64
   * - Row addresses
     - 8
     - 2^48
   * - Occurrence steps taken by the reorder buffer and not yet written
     - at most 4
     - up to 256 entries and the unpack and FMA pipelines
   * - Request queue
     - 2 entries
     - the same

Two closing entries are the fewest at which two rows are under write at once
and their responses can return out of order. Note that with four destinations
the limit of ``min(64, 128 / W)`` usable destinations never binds, so the proof
does not cover it. A step count never exceeds 6, far below the range of the
10-bit counters.

.. list-table::
   :header-rows: 1

   * - Assumption
     - Reason
   * - ``rst_n`` is low in the first cycle.
     - The state before the first reset is undefined.
   * - An occurrence that waits for ``occurrence_ready`` keeps its fields.
     - The handshake of the address generator.
   * - After the end-of-stream marker is taken, no occurrence is offered until
       ``port_done``. The slot and the dimension (8 to 1,024) of the next job
       are chosen freely before its first occurrence and held until its
       ``port_done``.
     - A scatter-add job runs alone, and a job slot is stable while active.
   * - The abort bit of the job's slot rises in any cycle and falls only with
       ``port_done``.
     - The job engine clears it when the job leaves its slot.
   * - Until an abort, an occurrence starts a bag exactly when the one before
       ended a bag, and the marker comes between bags. After an abort any
       subset of the stream may follow.
     - Bag forming in the streamer, which drops records after an abort.
   * - The reorder buffer takes requests at will while fewer than four
       occurrence steps are in flight. Gradient loads are not counted.
     - The size of the proof.
   * - Step writes (``occurrence_valid``) come at will, at most one a cycle, in
       issue order, each with the destination and bag end of the oldest step
       in flight.
     - The status interface of the reduction datapath.
   * - Closes are taken at will. A write response (``written_valid``) comes
       only for a closing entry whose close has been taken and not yet
       answered, in any order.
     - The row writer answers every taken close once.
   * - Row address bits 3 and up, the gradient address, the weight, the byte
       count and the format of an occurrence are zero, and the job descriptor
       holds only the dimension and the scatter bit.
     - No property reads them. Eight rows fill the four destinations and both
       closing entries and still leave a new row to offer.

``mk_fifo_chk`` is not read, because its assertions are implications, which the
SymbiYosys front end does not take. The queue group bounds the request queue
instead.

The checker keeps ghost state at the table's ports, so that each property is an
equality or a membership test. Per destination it counts the open and join
requests taken by the reorder buffer and not yet written, and it adds those
still in the request queue. It records the row of every taken close until its
write response, and the words (base and count) that each taken open claims
until the close of that destination is taken or ``port_done`` ends the job,
which also frees the words of destinations that an abort dropped.

.. list-table::
   :header-rows: 1

   * - Property
     - Assertions
   * - A row is in at most one entry, open or closing
     - ``destination_rows_unique``, ``open_row_not_closing``,
       ``closing_rows_unique``
   * - Every destination's count of steps in flight equals its steps issued
       and not yet written
     - ``counts_match_steps``
   * - A destination is never closed with steps in flight
     - ``close_only_without_steps``
   * - A closing row is never opened or read before its last write response
     - ``open_never_reads_closing_row``, ``closing_row_not_opened``
   * - Accumulator words are owned by at most one destination and freed once
     - ``words_claimed_once``, ``join_uses_owned_words``, ``words_freed_once``
   * - Every open destination, and every destination offered to the age
       order, has been touched since reset
     - ``open_destinations_touched``, ``idle_destinations_touched``

Each of them is also a concurrent assertion that runs in Verilator in both
builds of the update table testbench and in every top-level test. The handshake
and gradient-buffer assertions of the checker run in Verilator only.

Every task assumes all invariants of the cycle before and proves its own
group, so the groups together close by induction on time. A task that fails,
stays undecided or reaches its limit fails its entry ``formal_update_<task>``.

The tasks share one prepared design, as in the reorder-buffer proof. The task
``prepare`` reads the harness with ``read_slang``, runs ``prep``, ``flatten``,
``memory_map`` and ``opt -fast``, and writes ``formal_update_table.il`` into its
work folder, and every other task reads that file. The test runner runs
``prepare`` once per run as the build ``update_table prepare``, and a failed
preparation fails every ``formal_update_<task>`` entry. By hand, ``prepare``
must run first with the same prefix (``build/h/formal/update_table``). The
solver input of every task (``model/design_smt2.smt2``) is byte for byte the
one it wrote when it read the design itself.

The times are the medians of the wall times of the entries in three runs of
``python3 dv/run_tests.py --jobs 2 --tests 'formal_update*'`` on the shared
8-core machine at a load average of 18 to 22. The preparation took 2.4 to 3.1
seconds and the twelve tasks 42 to 56 seconds together. Without the prepare
task, in runs alternating with these, the tasks took 69 to 88 seconds
together, each up to 3 seconds longer.

.. list-table::
   :header-rows: 1

   * - Task
     - Invariants
     - Time (s)
   * - ``rows``
     - A row in at most one entry.
     - 2.6
   * - ``counts``
     - Counts of steps in flight.
     - 3.3
   * - ``closes``
     - No close with steps in flight.
     - 3.6
   * - ``closing_rows``
     - No open or read of a closing row.
     - 3.8
   * - ``words``
     - Accumulator words owned once and freed once.
     - 3.3
   * - ``steps``
     - The checker's count of issued steps of each destination equals the
       steps of that destination in the harness's model of the reorder buffer.
     - 3.9
   * - ``queue``
     - Every queued request belongs to the running job. An open or join names
       a destination below four and its words, and the row that destination
       holds (after an abort, a dropped destination), never a closing row. A
       destination has at most one queued open, and a queued join's
       destination owns its words unless its open is queued ahead of it.
     - 8.1
   * - ``pipeline``
     - The marker is the last occurrence of its job. An occurrence in the
       action stage joins exactly when its row is open, at the destination that
       holds it, and an absent row in a closing entry waits on that entry. A
       held close names an idle, owned destination that has left the table and
       a closing entry with its row and no response. The table is empty
       between jobs and at ``port_done``, except for words that an abort
       dropped. The recency order of
       ``mk_update_table_age`` is a total order.
     - 3.6
   * - ``closing``
     - A closing entry is valid exactly while its close is held or its row is
       under write, and holds that row.
     - 3.6
   * - ``ownership``
     - An open destination whose open has left the queue owns its words, at
       ``W`` times its index. A destination whose open is still queued owns
       none, and one that is neither open nor held for its close owns words
       only after an abort, until ``port_done``.
     - 3.1
   * - ``touched``
     - Every open and every idle destination has been touched since reset,
       also in reset cycles. This is the assumption of the age-order miter
       that proves mutant M72 equivalent.
     - 3.3
   * - ``cover``
     - Reaches all four destinations open and a close on demand at step 8, an
       occurrence waiting on a closing row and freed words claimed again at
       step 11, and a reopen after the last write response at step 13.
     - 7.4

In trials outside ``make formal``, smtbmc with bitwuzla proved every group in
about the same time as with yices, and abc pdr, which needs none of the helper
invariants, proved nine groups in 34 to 371 seconds on the loaded machine and
did not finish ``rows`` in 600 seconds, so yices is used. Each of seven
one-line faults planted in a copy of ``mk_update_table.sv`` fails at least one
task: an open that ignores a closing row, a busy destination taken as
idle, no join of the row the stage ahead just opened, a step write that lowers
the wrong count, a close or an open naming words one off, and a write response
that frees every closing entry.

Run mode
^^^^^^^^

Run mode is proved by a second script (``formal/update_table/update_run.sby``)
on the same harness, prepared with the parameter ``RUN_JOBS`` set, so that
each job is chosen freely to be a scatter-add or an Adagrad job. The size is
that of the scatter-add proof: four destinations, two closing entries, eight
rows and at most four steps in flight. In an Adagrad job the positions of one
run name one row, the momentum of row ``r`` is the word ``8 + r``, and a
parking slot is freed at will while the ring holds one. A row may appear in
two runs of one job. The helper invariants of the scatter-add proof describe
scatter-add jobs only and are not assumed, so every run-mode task starts from
reset.

The checker keeps the run-mode ghost state at the table's request queue. It
records whether a run is open and its destination, whether its row read is
still due, and the row and momentum that each destination's run reads. A
destination is held from its run's last position until the write response of
its closing entry.

.. list-table::
   :header-rows: 1

   * - Task
     - Property
     - Assertions
     - Result
   * - ``kinds``
     - An Adagrad job issues only momentum, row and run-gradient requests, so
       no position joins or opens a destination.
     - ``runs_never_join``
     - proved unbounded
   * - ``start``
     - A run's momentum read is queued only after the previous run's last
       position.
     - ``run_starts_after_last``
     - proved unbounded
   * - ``order``
     - Every position is queued inside an open run, on that run's
       destination, after its momentum and row reads.
     - ``run_row_after_momentum``
     - proved unbounded
   * - ``held``
     - The table's held destinations are those of ended runs whose closing
       entry has not been answered.
     - ``held_matches``
     - proved unbounded
   * - ``claim``
     - A run claims a destination that is neither open nor held.
     - ``run_claims_free_destination``
     - proved unbounded
   * - ``writes``
     - A closing entry leaves only in the cycle after its write response.
     - ``closing_left_by_written``
     - proved unbounded
   * - ``closes``
     - A run's close request names a destination whose run has queued its last
       position.
     - ``run_closes_at_last``
     - 20 cycles from reset
   * - ``reads``
     - The row and the momentum of a closing run, or of a row under write, are
       never read.
     - ``closing_run_not_read``, ``closing_momentum_not_read``
     - 13 cycles from reset
   * - ``cover``
     - Reaches a run closed with the next run of its row in the compare stage
       at step 5, a run waiting on its row's closing entry at step 6, and a row
       in two runs, the second claiming its destination after the first's write
       response, at step 11.
     - ``run_closed_behind_same_row``, ``run_waits_on_closing_row``,
       ``row_in_two_runs``
     - reached

The proved tasks use abc pdr, which needs no helper invariants. The
``claim`` task assumes ``held_matches``, which ``held`` proves without
assumptions, and takes 2 seconds instead of 188. ``closes`` and ``reads``
did not finish under pdr within 300 seconds, nor within 200 seconds with the
six proved groups assumed, so they are bounded model checks with smtbmc and
yices. Their depths keep each task under a minute, and ``reads`` passes step
11, where the cover first reaches a row in two runs. Every task has a limit of
180 seconds. In one run of ``python3 dv/run_tests.py --jobs 3 --tests
'formal_update*'`` at a load average of about 6, the nine run-mode tasks took
87 seconds together, 48 of them in ``closes`` and 27 in ``reads``, and the
other seven 1.3 to 2.9 seconds each.

At the table's ports the written pulse is one input, so the proof shows only
that a run's closing entry, and with it the row and the momentum, stays
closed until that pulse. That the row writer sends the pulse after the last
write response of both the row and the momentum is checked in simulation by
``mk_row_writer_chk``: a row whose first burst is issued gets its momentum
write (``momentum_after_row``, ``momentum_never_dropped``), and each row gets
one pulse (``written_once``). The parking ring, the owned words of a run's
gradient requests (``run_gradient_uses_owned_words``) and the park-slot range
are checked in simulation only.

Each property fails on a one-line fault planted in a copy of
``mk_update_table.sv``, found by a bounded check from reset:

.. list-table::
   :header-rows: 1

   * - Fault
     - Task
     - Step
   * - Every position but a run's last is queued as a join.
     - ``kinds``
     - 6
   * - Every position starts a run.
     - ``start``
     - 6
   * - A run that starts right behind the last position of its row skips its
       claim.
     - ``order``
     - 6
   * - A run's destination is never held.
     - ``held``
     - 6
   * - A held destination counts as free.
     - ``claim``
     - 6
   * - A closing entry is freed when its close is taken.
     - ``writes``
     - 9
   * - The ended-run queue takes every position instead of the last.
     - ``closes``
     - 7
   * - A close is not forwarded to the compare stage.
     - ``reads``
     - 7 (momentum), 8 (row, with the momentum assertion removed)

Coverage
--------

``make test`` builds the top-level harness and every unit testbench with
Verilator line, branch, state-machine and user coverage (``--coverage-user``),
and each run writes its own data file to ``build/ci/coverage``. Toggle
coverage is collected in the testbenches of the control units and the library
only (clock gate, control manager, index streamer, job engine, output writer,
RAM wrappers, register block, hot-row cache and synchronizer), because on the
harness it would almost triple the generated model. The cover points are
``cover property`` statements and covergroups in bound modules under
``dv/coverage``, so the RTL bodies hold none.

The harness writes its data file per instance, so every point keeps its path.
The check adds the counts of every instance of a point, so the two ports and
every run add up. The exception is a cover module bound to a unit that two
units instantiate, listed in ``SHARED_UNITS`` of ``check.py`` with the
instance names of its holders. Its points are named by holder (for example
``mk_index_streamer_range_cov.former.c_range_zero_mid_bag``), and the check
fails when a point is missed for either holder or cannot be told apart by
holder.

Once every run has ended, the entry named ``coverage`` merges the data files
and runs ``dv/coverage/check.py``, which reports the line and branch coverage
per unit and fails when a data file is missing or cannot be parsed, when the
design's lines or branches (bound checkers, probes and testbenches excluded)
are below 90%, when a line or branch inside a case statement of a control
state machine (register block, job engine and its descriptor check, the index
streamer's array fetch, power controller and the cache's way change) is
missed, when a cover point is missed, or when an exclusion matches
nothing. ``make coverage`` runs the same and also writes annotated sources.
For a run of part of the tests, ``--files`` and ``--covers`` limit the
figures and every check to the design files and cover points that match their
glob patterns, and exclusions outside them are not reported as unused.
``--per-file`` adds the source lines and branches of each design file. Without
these options the check counts the whole design.
``dv/coverage/exclusions.txt`` lists each excluded line with its reason:
default arms of state machines, a case the APB protocol forbids, a counter that
saturates only after 2^32 flagged rows, functions that Verilator evaluates at
elaboration, and case items that return from inside a function, which
Verilator 5.052 does not count.

Verilator places coverage points on procedural code only, so about 3,500 lines
of the design carry a point. Its state-machine coverage finds no state machine
behind a synchronous reset, so state machines are checked through their case
statements instead.

Power
-----

Clock gating and memory enables are checked by bound checkers in every
top-level test and by five unit testbenches, all run by ``make test``. The
idle-power ratio comes from ``make power``, which is outside CI.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Check
     - Covers
   * - ``mk_emb_power_chk``
     - In every top-level test, with ``CLOCK_GATING`` at its reset value: no
       valid input, no response due (counted at the pins) and no job event
       reaches a unit whose clock enable is low, and a unit whose enable is
       low drives no valid, event, log entry or counter pulse. Every field
       of each unit's job events counts as an event. While ``qacceptn`` is
       low, nothing is due on any manager (counted at the pins), no AR, AW or
       W valid is raised, no job holds a slot, no posted descriptor waits and
       ``pready`` is low. The same holds, with ``psel`` low, in the cycle that
       decides an acceptance. Covers each unit clock stopping.
   * - ``mk_port_chk``
     - In every top-level test, on the port clock: while the port's busy
       output is low, no gradient buffer tile is enabled for a read or a
       write, the reduction datapath offers no closed row or row word, and
       the row writer holds no row, no second burst, no announced word, no
       burst awaiting data and no write awaiting its response, and drives no
       ``awvalid`` or ``wvalid``. The power controller stops the port clock
       16 cycles after busy falls, so this shows that nothing of scatter-add
       needs the clock then.
   * - ``scatter_clock_gating_idle`` (``dv/tb/tests_scatter.cpp``)
     - With ``+port_clock_probe``, a probe bound in each port counts the
       edges of the port clock, the edges with a gradient buffer tile
       enabled and the edges with the row writer busy. Two rounds each run a
       weighted-sum scatter-add job of 20 bags of 10 to 20 rows of an FP16
       dimension 128 table, which must show all three on both ports, then
       wait 24 cycles (the 16-cycle hold and 8 of margin) and 2,000 idle
       cycles, in which neither port clock may have an edge. ``POWER_STATUS``
       must then read both port enables as 0.
   * - ``lanes`` (``dv/unit/lanes``)
     - Unpack feeding the reduction datapath, one row at a time, counting the
       clock edges of every lane group on the float, dequantize and FMA
       paths. The active groups must be exactly those holding elements:
       2 for FP32 dimension 16, 5 for FP16 dimension 40, 1 for BF16
       dimension 8, 8 for INT8 dimension 64, 3 for INT8 dimension 24, 8 for
       INT4 dimension 128, 5 for INT4 dimension 40 and 8 for FP32 dimension
       100. It fails on a group clocked without a step of the row, a clock on
       the unpack path the format does not use, more edges than a step's
       pipeline depth plus one per step, a group with work that is never
       clocked, and any lane clock while both units are idle. The drain of
       each bag must enable each accumulator tile exactly once per word with
       an element in it (for example 5 reads for dimension 40 and 13 for
       dimension 100). ``mk_reduce_chk`` asserts in every test that a drain
       read enables exactly the tiles that steps wrote since the word was
       claimed.
   * - ``clock_gate``
     - One gate and two in series, with random enables. The gated clocks
       follow the latched enables without glitches, and transfers from
       ``clk`` to each gated clock, between the two gated clocks and back to
       ``clk`` take exactly one edge.
   * - ``ram``, ``ram_asap7`` and the wrapper checkers
     - Behavioral and macro-tiled wrappers against a shadow memory. In every
       test that holds a wrapper, a write has a nonzero mask, and with
       ``MK_ASAP7`` each access enables exactly one bank of macros and no
       macro is enabled without an access.
   * - ``make power``
     - Needs the netlist of ``make synth``. A harness built with
       ``--trace-saif`` records the toggle counts of every signal over the
       idle stretch of ``idle``, over 2,000 steady cycles of
       ``perf_fp16_d128`` and over 2,000 cycles of ``perf_scatter_fp16_d128``
       that start once both ports have written 1,000 beats
       (``+half_period=1250`` puts the SAIF in picoseconds at 400 MHz). The
       netlist is cut into parts of at most 400,000 cells
       along its hierarchy, and OpenSTA runs ``report_power`` at the slow
       corner on one part at a time, once for each instance of the part and
       each case. Every net of a part whose name is a bit of the waveform
       (register outputs, inputs, gated clocks) has its driver annotated with
       that bit's toggles per cycle, and OpenSTA propagates the rest. It
       prints, for every part and case, the dynamic power, the share of pins
       annotated and the number of waveform bits matched, then the three
       totals, the ratio of idle to gather throughput against the target of
       at most 5% and the ratio of idle to scatter-add throughput, which has
       no target. It fails if a part's run or report section is missing or
       unparsed, if a waveform has no signals under a part, if either busy
       case has no dynamic power, or if the gather ratio misses the
       target.
   * - ``lanes_fp32_d64`` (``dv/tb/tests_power.cpp``)
     - FP32 rows of dimension 64, 24 bags of 40 rows, on both ports with
       ``+lane_probe``. The lanes probe bound in each port counts the clock
       edges of every lane group on the FMA, float and dequantize paths and
       the steps of each group. It fails on an FMA lane edge with no step of
       the group in its pipeline, on any dequantize edge, on a group without
       steps or edges, and on more edges than a step's pipeline depth plus
       one per step.
   * - ``out_writer`` (``dv/unit/out_writer``)
     - After the mixed run of four jobs, a sum job and a mean job of 12 bags
       of dimension 100 each run alone. The divider clock must have no edge in
       the sum job, and at least 15 edges per mean chunk in the mean job.
       ``mk_out_writer_chk`` asserts in every test that the divider clock
       enable is high exactly while a mean chunk is in the dividers, and that
       a chunk that skips the dividers issues only with no mean chunk ahead.
       ``mk_out_writer_axi_chk`` asserts that every burst has at most 16
       beats within one 4 KB page, that ``wlast`` comes exactly at beat
       ``awlen`` of the oldest addressed burst and no W beat comes before its
       address, that the writer's count of addressed bursts matches the
       handshakes, and that every bag taken is counted written or discarded
       exactly once, in the order taken, before the writer holds nothing.
   * - ``power_ctrl`` (``dv/unit/power_ctrl``)
     - Q-Channel accept and deny after ``qreqn`` falls, ``qactive``, and the
       unit enables with their 16-cycle hold, checked against the
       specification's rules, with resets in mid-traffic. ``mk_power_ctrl_chk``
       checks every acceptance against the activity inputs themselves, not
       against the controller's own quiescence term.

Gate level
----------

The gate-level checks run outside CI on netlists of the stock flow, with the
ASAP7 cell models of the platform and the project's own models of the RAM
macros. ``syn/gate/gate.py`` runs them.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Target
     - Covers
   * - ``make gate UNIT=name``
     - On the routed netlist of one unit of ``make pnr``: the unit's own
       testbench in Verilator with the netlist in place of the unit and its
       checker left out, and the reset from X below.
   * - ``make gate_synth``
     - The reset from X on the whole netlist of ``make synth``, with an
       address-space limit on each command (``GATE_MEMORY_GIB``, default 14
       GiB) and a wall-clock limit on all of them together (``GATE_SECONDS``,
       default 2,400).

The reset from X builds a testbench from the netlist's ports and runs it in
Icarus. Every register and RAM starts at X. All inputs are held at 0 (so
``qreqn`` is low) while ``rst_n`` is low for 8 cycles and for 32 cycles
after it rises. Every control output (each ``valid`` and ``ready``,
``pready``, ``irq``, ``qacceptn``, ``qdeny`` and ``qactive``) is checked at
the falling edge of the last reset cycle and of each of the 32 cycles after
it, and a single X bit fails the check. A build or run that fails, runs out
of memory or passes its time limit fails the check.

Run time
--------

``make ci`` runs ``lint``, ``elab``, ``model``, ``test`` and ``mutants`` in one
make with ``JOBS`` processes. The test runner (``dv/run_tests.py``) and the
mutant runner take their processes from the jobserver of that make, and so do
the compiles of the Verilator builds below them.

The top-level harness build with coverage is the longest chain of the run,
because every top-level test and the coverage check wait for it. ``make ci``
therefore builds it first (step ``harness``) and starts the two runners only
when it has ended. Its verilation is one process, and lint, elab and the
models run beside it. Its compile then takes every slot that they leave, and
shares none with the proof tasks or the mutant copies. A failed harness build
does not hold back the runners. The test runner builds it again and reports
every top-level test as failed.

The test runner starts the job with the longest expected chain first. A job's
chain is its own expected time plus the longer of the longest chain among the
jobs that wait for it and the total expected time of those jobs divided by
``JOBS``. The longest proof tasks and unit testbench builds therefore start
first, and the short runs fill the slots at the end. Under ``make ci`` the
mutant rows of a unit test wait for the test runner's build of its testbenches,
so the test runner lists the rows (``dv/mutants/run.py --list``) and counts them
among the jobs that wait for that build. The mutant runner starts
its rows longest first, in the same slots. Under ``make ci`` the two runners
bid for every free slot. Each writes the chain of the job it waits to start to
a file of its own in ``BUILD/bids``, and a runner takes a slot from the
jobserver only when no other runner that is still alive waits with a longer
chain. A runner always uses the slot that make gave it. The expected times are
read from ``dv/times.txt``, which gives the seconds of each long entry, each
build (``build`` and the build's name) and each mutant row in an earlier run,
and the time of the ``harness`` step. A build or a mutant row that is not
listed counts as 60 seconds, a proof task as 300 seconds, so that a new task
never starts last, and any other entry as 5 seconds. Every run writes its own
times to ``BUILD/times.txt``, and the mutant runner to
``BUILD/mutants/times.txt``, in the same form. The table is refreshed from a
run in an empty build folder (as in ``.ci/run``), because a build that was up
to date takes no time. The runners print each build (``BUILT``), each entry and
each row with its time.

``dv/run_tests.py --coverage --plan --mutants`` prints the expected course of
``make ci`` from the table without running anything: the harness alone on every
slot, then the entries of the test runner and the rows of the mutant runner,
each runner in its own order, and at each free slot the job with the longer
chain of the two. A row is planned after the builds of its testbenches. Every
job but the harness counts as one slot for its expected time, although a build
takes more slots for its compile. The last
line gives the total job time, the longest path through the jobs that wait
for others, the lower bound of the wall time that follows from these two, and
the planned end.

A mutant's copy of a unit testbench differs from the unmutated one only in the
few generated C++ files that hold the mutated line. The copies therefore build
their unit testbenches with the coverage flags of the test runner, and every run
of ``dv/run_tests.py`` keeps the precompiled headers and objects of its unit
testbenches in ``BUILD/objects``. The mutant runner gives each copy the folder
of its own ``BUILD`` (``--objects``), which is the test runner's folder under
``make ci``. Each file is named by a SHA-256 digest of the compiler and
Verilator versions, every generated header, its compile command and its source,
and a build whose digests match copies it in and compiles only the rest. A file
is kept only when this build compiled it, together with precompiled headers that
it compiled or copied, because make does not track compile commands and may
leave an object of other flags in place. Objects are copied only together with
both precompiled headers, because make rebuilds every object that is older than
its precompiled header. A mutated line that changes a generated header (M28
renumbers the variables of the row address testbench) changes every digest, and
that copy compiles the whole testbench.

A run of ``dv/run_tests.py`` that keeps its own folder marks each unit
testbench it is going to build in ``objects/building`` until that build has
ended. The mutant runner starts a row only when no live run marks a testbench of
the row's test, so under ``make ci`` the rows wait for the test runner's build
and copy from it. When that build failed, or no test runner marks the testbench
(``dv/mutants/run.py --ids`` alone), the copy compiles what it does not find.
The rows of one unit test start together, so a row killed only by the cycle
watchdog (M33) holds back none of the others, and without a test runner's
objects each copy compiles its own.

The top-level harness of a copy is built whole and without coverage. Its compile
commands hold the absolute paths of the copy's ``dv/tb`` and ``dv/model``, so no
digest of a copy would match one of the test runner's build.

Limits of the port checks
-------------------------

* Two hits on one way in one cycle (``cache_two_port_way``), a hit and a fill
  on one way and bank in one cycle (``hit_fill_one_bank``), the fill-starvation
  guard holding lookups (``fill_starvation``) and a hit in the bank pipeline
  when its way is turned off (``m4_way_off_hit``) are made likely by these
  tests and counted by cover points, but cannot be seen at the ports. ``rready``
  also drops for a cycle while hit data uses the beat-buffer write port, so a
  held ``rready`` does not show that a fill waited.
* A fill held in the fill queue across an invalidate, the original form of M1,
  cannot be forced from the ports. ``m1_fill_cancel`` holds the read instead.
