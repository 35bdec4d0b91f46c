Malacky-EMB architecture
========================

Malacky-EMB runs on one clock around two identical ports. The job engine walks
the descriptor ring and hands jobs to the index streamer, which turns the
offset, index and weight arrays into bags and gives each bag whole to one port.
A port turns the bag's indices into row reads, puts the returned rows back into
issue order in its reorder buffer, dequantizes them and accumulates them into
its accumulator SRAM. The output writer drains closed bags from both ports,
divides, rounds, packs and writes them, and the job engine writes the job's
completion record once every output write of the job has its response. A
scatter-add job runs the same arrays backwards. Each port reads the rows that
its indices name, adds the scaled gradient of each bag into them in index
order and writes them back in place over the write channels of its row
manager.

.. code-block:: text

                    APB4                         Q-Channel
                     |                               |
                 +---v----+                   +------v------+
                 | mk_regs|<----------------->|mk_power_ctrl|
                 +---+----+                   +-------------+
                     | ring, aborts, tables
                 +---v-----------+   descriptors, completions
                 | mk_job_engine |<------------------+
                 +---+-----------+                   |
                     | job slots                +----+-------+
             +-------v----------+   arrays     | mk_ctl_axi |<==> mc_* (256-bit AXI4)
             | mk_index_streamer|<------------>+----+-------+
             +---+----------+---+                   ^
          bags   |          |   bags                | outputs
       +---------v--+    +--v---------+      +------+--------+
       | mk_port 0  |    | mk_port 1  |----->| mk_out_writer |
       +--+------+--+    +--+------+--+----->+---------------+
          |      |          |      |
          |   +--+----------+--+   |
          |   |  mk_row_cache  |   |
          |   +----------------+   |
          |                        |
        m0_*                     m1_*   (512-bit AXI4 read and write)

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Modules
     - Instances
     - Job
   * - Register block
     - ``mk_regs``, ``mk_regs_table``, ``mk_regs_log``, ``mk_regs_counter``
     - 1
     - APB4, control and status, ring registers and doorbells, aborts,
       interrupts, cache and power control. ``mk_regs_table`` holds the table
       descriptor RAM and serves the job engine's snapshots, ``mk_regs_log``
       is the 32-entry error log fed by seven sources, and each of the five
       64-bit event counters is an ``mk_regs_counter``.
   * - Job engine
     - ``mk_job_engine``, ``mk_job_engine_check``, ``mk_job_engine_slot``,
       ``mk_job_engine_completion``
     - 1
     - Descriptor fetch in ring order, four job slots, aborts, and the start
       of a scatter-add job alone with its cache invalidate.
       ``mk_job_engine_check`` checks a descriptor and takes its table
       snapshot,
       ``mk_job_engine_slot`` keeps one slot's accounting and status, and
       ``mk_job_engine_completion`` writes the completion records in ring
       order.
   * - Control manager
     - ``mk_ctl_axi``
     - 1
     - Arbitration of the descriptor, array, completion and output streams onto
       the 256-bit manager.
   * - Index streamer
     - ``mk_index_streamer``, ``mk_index_streamer_read``,
       ``mk_index_streamer_fetch``, ``mk_index_streamer_scan``,
       ``mk_index_streamer_queue``, ``mk_index_streamer_paths``,
       ``mk_index_streamer_former``, ``mk_index_streamer_scatter``,
       ``mk_index_streamer_adagrad``, ``mk_index_streamer_range``
     - 1
     - Array fetch, bag forming at two indices a cycle, bounds check, port
       choice. One ``mk_index_streamer_fetch`` per array issues its bursts,
       ``mk_index_streamer_scan`` turns offsets into bag counts and finds
       offset errors, and three ``mk_index_streamer_queue`` buffers hold the
       bag counts, indices and weights. ``mk_index_streamer_former`` forms
       gather bags and chooses their port, ``mk_index_streamer_scatter``
       routes scatter-add records by row parity and computes the mean
       reciprocal, and ``mk_index_streamer_adagrad`` forms Adagrad runs and
       their gradient addresses. Each of the three holds an
       ``mk_index_streamer_range`` for the bounds check and its log reports.
       ``mk_index_streamer_read`` issues the array reads and counts those in
       flight, and ``mk_index_streamer_paths`` selects the path of the
       running job and multiplexes the ports and range reports.
   * - Row address generator
     - ``mk_row_addr``, ``mk_row_addr_header_queue``,
       ``mk_row_addr_pipeline``, ``mk_row_addr_window``
     - 2
     - Index buffer, issue slots, accumulator claims of gather bags.
       ``mk_row_addr_header_queue`` buffers bag headers,
       ``mk_row_addr_pipeline`` multiplies the row address and queues the
       rows, and ``mk_row_addr_window`` is the coalescing window with the
       allocation stage of gather rows.
   * - Update table
     - ``mk_update_table``, ``mk_update_table_age``
     - 2
     - Scatter-add and Adagrad (run mode). Open destinations and closing
       rows keyed by row address, parking slots of Adagrad runs, gradient-buffer claims, joins, opens, closes and the end of
       the job at the port. ``mk_update_table_age`` keeps the order in which
       destinations were last opened or joined and picks the oldest idle one
       to close.
   * - Read tracker and reorder buffer
     - ``mk_rob``, ``mk_rob_lookup``, ``mk_rob_tracker``
     - 2
     - Entry and beat allocation, beat buffer with its write port shared by R
       beats and hit data, tail capture, in-order release, error marking.
       ``mk_rob_lookup`` queues cache lookups and turns runs of missed beats
       into reads, and ``mk_rob_tracker`` forms bursts on 16 AXI IDs, takes
       the R beats to the beat buffer's write port and sends fills to the
       cache.
   * - Unpack and dequantize
     - ``mk_unpack``
     - 2
     - Row alignment, format unpack, 64 dequantize lanes, scatter-add entry
       kinds passed on with each step.
   * - Reduction datapath
     - ``mk_reduce``, ``mk_reduce_group``, ``mk_reduce_bags``,
       ``mk_reduce_rows``, ``mk_optimizer``, ``mk_opt_fold``,
       ``mk_opt_scalar``
     - 2
     - 64 FMA lanes, hazard scoreboard, drains. Each ``mk_reduce_group`` is
       one lane group of eight lanes with its accumulator tile and its
       gradient-buffer tile, ``mk_reduce_bags`` keeps the bag regions and the
       drain order of gather bags, and ``mk_reduce_rows`` queues closed
       destinations and drains them to the row writer. ``mk_optimizer`` runs
       the square, fold, scalar and apply stages of Adagrad runs with the fold
       tree ``mk_opt_fold`` and the scalar path ``mk_opt_scalar``.
   * - Row writer
     - ``mk_row_writer``, ``mk_row_writer_pack``, ``mk_row_writer_response``
     - 2
     - Scatter-add and Adagrad write-back of closed rows, and the momentum
       word of an Adagrad run, on the row manager's write channels. ``mk_row_writer_pack`` converts words to the table format and
       shifts them into beats with strobes, and ``mk_row_writer_response``
       assigns write IDs, matches responses to rows and logs write errors.
   * - Hot-row cache
     - ``mk_row_cache``, ``mk_row_cache_state``, ``mk_row_cache_replace``,
       ``mk_row_cache_ways``, ``mk_row_cache_fill_queue``,
       ``mk_row_cache_data``
     - 1
     - 128 KB, 8 ways, 64-byte lines, shared by both ports. The tag banks and
       the lookup pipeline are in ``mk_row_cache``. ``mk_row_cache_state``
       keeps the valid, pending and pseudo-LRU bits, ``mk_row_cache_replace``
       chooses a victim, ``mk_row_cache_ways`` sequences way mask changes,
       ``mk_row_cache_fill_queue`` holds one port's fills, and
       ``mk_row_cache_data`` holds the data macros by way and bank.
   * - Output writer
     - ``mk_out_writer``, ``mk_out_writer_axi``
     - 1
     - Mean division, rounding to 16-bit formats, beat packing.
       ``mk_out_writer_axi`` issues the bursts and counts write responses per
       bag.
   * - Power controller
     - ``mk_power_ctrl``
     - 1
     - Q-Channel, idle detection, unit clock enables.
   * - Arithmetic
     - ``mk_fp_fma``, ``mk_fp_dequant``, ``mk_fp_divide``,
       ``mk_fp_divide_step``, ``mk_fp_max``, ``mk_fp_narrow``,
       ``mk_fp_widen``, ``mk_fp_align``, ``mk_fp_lzc``, ``mk_fp_normalize``,
       ``mk_fp_round``
     - per use
     - The five-stage FP32 FMA, the three-stage dequantize FMA, the
       pipelined divider for mean (output writer) and the mean reciprocal
       (index streamer), the IEEE maximum, narrowing to FP16 or BF16 and exact
       widening, and the shift, leading-zero, normalize and round pieces they
       share.
   * - Library
     - ``mk_ram_1r1w``, ``mk_ram_1rw``, ``mk_clock_gate``, ``mk_fifo``,
       ``mk_sync_2ff``
     - per use
     - RAM and clock-gate wrappers, a flop FIFO, and the two-flop synchronizer
       of ``qreqn``.

``mk_port`` groups the six per-port units and merges their job events and
counter pulses. The top is ``mk_emb``. Units talk through the interfaces in
``rtl/if`` with modports, the package ``mk_pkg`` holds every width, record
layout and register offset, and ``mk_fp_pkg`` holds the floating-point
format constants and the arithmetic latencies.

Job flow
--------

The job engine fetches descriptors in ring order while the Q-Channel is
running, checks them, copies the named table descriptor from the table RAM
into a free job slot and starts the job at the index streamer. The slot table
(``mk_job_if``) is visible to every unit, so records between units carry only
the two-bit slot number. A slot stays active until its completion record is
queued, and ``aborted`` marks a slot whose remaining work must be discarded.

Job accounting runs on per-slot event counts (``mk_job_event_if``) from four
sources. The streamer counts bag headers sent and signals the end of its
stream. Each port counts bags discarded, and the writer counts bags whose
writes have all been acknowledged. A gather job is finished when its stream
has ended and the bags sent equal the bags discarded plus the bags written. A
scatter-add job counts no bags, and it is finished when its stream has ended
and both ports have reported it done. The completion record is then queued,
which is the commit point for aborts, and records are written in ring order.

Index streamer
--------------

The streamer reads the offset, index and weight arrays as three in-order
streams on their own AXI IDs, with about 8 KB of reads in flight so that 264
cycles of latency are covered at two indices a cycle. It forms bags from
consecutive offsets, checks two indices a cycle against the table's row count
and sends each bag whole to the port with fewer queued rows. The gather bag
former and the scatter-add path each take their indices through an instance
of the range unit (``mk_index_streamer_range``). It reports at most one
out-of-range index a cycle to the error log, and none while an array or offset
error waits for the log, so a flagged index that cannot be reported is held
for a later cycle.
Under the abort rule it ends the bag ahead of the flagged index. A bag header
carries the slot, bag number, index count and output address, computed by
adding the stride once per bag. An empty bag needs no row, so its header goes
to the output writer on a bag interface of its own and never waits in a port
behind bags that wait on memory.

Gather port
-----------

Front end
~~~~~~~~~

The port buffers 512 index records, written two a cycle, and has eight issue
slots. A bag enters an issue slot once it has claimed ceil(dim / 64)
accumulator words (``mk_open_if``) and leaves it when its last row issues, so
the next bag starts while older rows are still in flight. The scheduler issues
one row a cycle, round-robin across the slots, and never reorders rows within a
bag. A bag's rows issue at least seven cycles apart, the distance at which the
reduction datapath may read a word again, so a bag with few neighbours in the
slots does not fill the reorder buffer with rows that would only wait there.
The row address, base + index x pitch, comes from a three-stage 48 x 16
multiply. Rows then wait in an 8-entry request queue and pass the window's
compare and select stages and the allocation stage, which takes a
reorder-buffer entry and beat space for the row and stalls when either is
short. The three stages after the queue stall together with allocation, so a
row is compared against the window as it stands next to its allocation.

Coalescing window
~~~~~~~~~~~~~~~~~

The window holds the 64 most recent leaders keyed by the exact row address,
length and format, because a follower uses the tail captured for its leader,
with each leader's reorder-buffer entry. A leader enters the window in its
allocation cycle, overwriting the oldest slot, and leaves it when it is
released to unpack. The compare covers the stored leaders, the row allocated
in the same cycle and the row that allocates next. A match is dropped in any
stage when its slot loses its leader by release, overwrite or invalidate, and
an invalidate wins over an insert in the same cycle. In the allocation cycle
the reorder buffer checks the match once more, and it stands only if the
leader is still allocated and not released in that cycle. A follower's entry reads the leader's beats and tail, and
the leader's beat space is freed only after its youngest follower is consumed.
Invalidate-all clears both windows and cancels matches in the compare and
allocation stages, so a job posted after a table update never follows a leader
that returned the old contents.

Reorder buffer
~~~~~~~~~~~~~~

Each port has 256 entries and a 512-beat (32 KB) beat buffer. An entry is
allocated, then complete once every beat has arrived, then released to unpack
in issue order, and consumed once unpack has taken its last beat. Each entry
counts the beats still to arrive, whether they come from memory or from the
cache. Entries and beat space are freed in issue order after consumption.
Rows that are not read (out of range under the zero rule, and the marker rows
that close a bag after an abort) take an entry with no beats.

A row offered with a window match is accepted as a follower only if its leader
is allocated, is not released (also not in that cycle) and has the same tail
kind (INT8, INT4 or none). A follower takes an entry but no beat space and no
read. It copies its leader's beat count and base slot, is complete when its
leader is, and reads its leader's beats, tail and error at release. The leader
records its youngest follower, and its entry and beats are freed only after
that follower is consumed. A leader of an aborted job still takes its
responses, so its data stays in the beat buffer for a follower of another job.

A row of a cacheable table, while the cache is enabled, goes into a 16-row
lookup queue and is looked up one beat a cycle in allocation order. A lookup is
raised only while fewer than eight are unanswered, so the eight-entry result
queue always has room. Results come back in order. A hit's line is written into
the beat buffer at its slot. Runs of consecutive missed beats of one row are
pushed to the tracker as reads when a hit ends them, when they reach 16 beats
or when the row's last result arrives, so that with one result a cycle and
``arready`` high a missed beat's read issues within about 18 cycles of its
result. A missed beat that reserved a way keeps the way and line in a
512-entry reservation table indexed by beat slot. Rows that are not looked up
go to the tracker directly.

The tracker splits reads into bursts at 4 KB boundaries and sends each burst on
one of 16 AXI IDs, at most 16 outstanding per ID, with a FIFO of bursts per ID
because AXI keeps order within an ID. R beats enter a two-beat buffer whose
registered count alone drives ``rready``. The beat buffer has one write port,
shared round-robin by R beats and hit data. An R beat is written at its burst's
base slot plus the beats received so far, and waits for room in a four-entry
fill queue. One cycle after a reserved beat is written, its fill (line, way,
data and error) is pushed towards the cache. The scale and bias of a quantized
row are captured at the write port from either source into a per-entry side
table, so unpack has them with the first beat. An error response marks the
entry's row as failed.

Unpack and reduction
~~~~~~~~~~~~~~~~~~~~

Unpack reads a released row beat by beat, funnel-shifts at 4-byte granularity
to the row start and forms steps of at most 64 data bytes. Element *e* goes to
lane *e* mod 64 of accumulator word *e* / 64, so an FP32 step uses two of the
eight lane groups and an FP16 step four. Lane groups with no element in a step
are clock-gated and their operands held.

The reduction datapath has 64 FMA lanes of five stages with the 24 x 24
significand multiply across the first two. A step reads its accumulator word,
computes ``fma(w, v, acc)`` (or the product and IEEE maximum for max pooling)
and writes the word back under a lane-group mask. The first row of a bag uses
+0.0 instead of a read. A scoreboard holds a step whose word and lane groups
overlap a write in flight. A max step reads its word five cycles after it is accepted, so
the old value meets the product at the write stage without a delay line for
the read data. A sum step that would read the same tile in that cycle waits.
Drain reads take a tile's read port when the drain output register is empty,
holding steps for at most five cycles.

The accumulator of each port is 128 words of 64 FP32 lanes, tiled by lane group
into eight 128 x 256-bit 1R1W memories, each with its own enables. Steps on
different lane groups of one word touch different tiles, so no tile ever sees a
read and a write of the same address in one cycle, which a 1R1W macro does not
define. Words are claimed in bag order as a circular region and freed in that
order. A bag that closes early is marked done and freed when the older regions
are.

Hot-row cache
-------------

The cache is shared by both ports and has a pipeline of five stages:
arbitration, tag read, compare, data read and output. Results return to the
port exactly four cycles after the lookup is accepted, in lookup order, so a
port raises a lookup only while it has room for four results in flight, and a
hit's data read never waits. The arbitration stage takes at most one lookup a
cycle from each port. When both want the same tag bank (address bits [7:6],
the low two bits of the line address), the winner alternates on every
conflict. A lookup is also held while a lookup of the same set is in the tag
read stage (the set-conflict stall), and while a fill that a hit blocked in the
previous cycle waits for its data bank, so that a stream of hits from one port
cannot starve a fill.

The compare stage checks the eight tags of the set against the line. A valid
match is a hit and updates the tree pseudo-LRU bits. A miss with no matching
line reserves a victim among the enabled ways that are not pending: the
lowest-numbered invalid way first, otherwise the way the tree points to (seven
bits a set, a set bit pointing at the upper half), steering away from a half
with no eligible way. The reservation writes the new tag into the tag bank
with a per-way bit mask and sets the pending bit in the same cycle. A miss
that matches a pending line, or finds every way pending, reserves nothing.

Each port has a two-entry fill queue, and the port holds R while it is full. A
fill writes its way and bank unless a hit reads the same way and bank in that
cycle, at most one fill writes a bank in a cycle and the two queues take
turns. A fill with an error response or into a cancelled way writes no data,
never waits and leaves the line invalid. An invalidate in the same cycle as a
reservation marks the new reservation cancelled, and an invalidate in the
same cycle as a fill leaves the line invalid.

A way change stops reservations into the ways being turned off at once, waits
for their pending fills, holds lookups until every bank pipeline is empty,
clears the ways' valid bits and then removes them from the enabled set. Ways
turned on take reservations from the second cycle after the mask write. Each
way's four data banks sit behind one clock gate that is open only while the
way is enabled or still draining.

Each way of the cache data is split into four banks selected by address bits
[7:6], like the tags, so the tag-bank arbitration between the ports also keeps
two hits on one way in one cycle apart.

The Murphi models fixed three cache rules. Invalidate-all clears every valid
bit and marks every pending way as cancelled, and a fill into a cancelled way
leaves its line invalid, so no epoch travels with a fill. A lookup enters the
tag read only when no lookup of the same set is in the tag read stage. A way
change stops reservations into the way at once, lets hits continue, and clears
and powers down the way once it has no pending line and the bank pipeline is
empty. The window rule that the models fixed is that the compare also checks
the row in the select stage, and that a match is dropped in every stage when
its leader is released, so it never names a freed entry.

Output writer
-------------

The writer takes closed bags from both ports and empty bags from the streamer,
round-robin, into a one-bag stage. The staged bag becomes current in the cycle
in which the current bag issues its last chunk, and its first word is taken
then, so chunks issue one a cycle across bags. It divides for mean with a
pipelined digit-recurrence divider, rounds to the output format, packs 32-byte
beats with byte strobes and writes them in bursts that never cross 4 KB. The
token that writes the spill of an unaligned vector is issued only when the
vector spills. The address side offers the next burst's address straight
from the current bag and decides the burst when the address is accepted, so an
offer whose job has just been aborted is withdrawn. The control manager accepts
an output address only when its address slice is empty or the held address is
accepted at the pins in that cycle, so no address of an aborted job waits
there after the abort and addresses still go out one a cycle. The address side keeps up to 128
bursts awaiting their responses. Each burst's address is held in a 128 x 43-bit RAM, read only
to log an error response. The writer counts write responses per bag and
reports a bag once all its writes are acknowledged. An empty bag is written as
zeros without an accumulator read, and one of an aborted job is dropped at the
address side and counted as discarded. Only mean bags pass through the
divider, whose clock is gated while no mean chunk is in it. Other chunks skip
to the last stage of the conversion pipeline and issue only when no mean chunk
is ahead, so chunks leave in order.

Scatter-add
-----------

A scatter-add job uses the same arrays, the same bag forming and the same port
pipeline as a gather job, with the accumulator holding table rows instead of
bags. Each port gains an update table between its address pipeline and its
reorder buffer, a gradient buffer in its reduction datapath and a row writer
on the write channels of its row manager. The job engine starts a scatter-add
job only when every other job has left its slot, invalidates the cache and the
windows in that cycle, and completes the job once the streamer has ended its
stream and both ports report that their last row write is answered.

Data flow
~~~~~~~~~

An index of a scatter-add job is called an occurrence once it reaches a port.
The streamer sends it to the port that owns its row, with its coefficient in
the weight field. The address generator computes the row address and passes
the occurrences of one bag at a time, in index order, to the update table. The
table sends a gradient load for the bag's first occurrence in the port, and
then turns each occurrence into a row open, which reads the row into a free
destination, or a join, which reads nothing. The reorder buffer releases these
entries in issue order, and unpack turns each into steps. The reduction
datapath writes the gradient-load steps into the gradient buffer and applies
``fma(c, g, x)`` for opens and joins to the destination's accumulator words.
When the table needs a destination's words, or at the end of the job, it
closes the destination. The datapath then drains the row's words to the row
writer, which writes the row back, and the last write response of the row
frees its closing entry in the update table. A port reports the job done once
its table has closed every destination and every closed row is written.

Streamer
~~~~~~~~

Each in-range index goes to the port given by the parity of its value, so a
row is always handled by one port. Indices flagged by the range unit go to no
port, and an empty bag sends nothing. The weight field of the record carries
the coefficient: 1.0, the weight, or the reciprocal of the bag length from a
pipelined divider in the streamer. A port gets a bag's header, with the
gradient address in place of the output address, only when the bag has an
index for it, and the last record of the bag for that port is marked last,
which needs that record to be held until the next one for the same port or the
end of the bag. At the end of the job, and after an abort, each port gets a
header with the stream-end flag and a single terminating record.

Front end and update table
~~~~~~~~~~~~~~~~~~~~~~~~~~

In a scatter-add job the address generator issues one bag at a time, so its
rows leave in index order, without the row spacing of gather and without
accumulator claims. The address pipeline computes each row address as for
gather, and the occurrence goes to the update table with the bag's gradient
address and a flag for the bag's first occurrence in the port. The window is
not used.

The update table holds up to 64 open destinations, keyed by the row address,
each owning a fixed block of ``W = ceil(dim / 64)`` accumulator words (so
``min(64, 128 / W)`` of them are usable), a count of its occurrences in flight
and its place in the order of last open or join, and up to 64 closing rows,
all in flops. On a bag's first occurrence it claims ``W`` words of the
gradient buffer, in bag order, and sends a gradient load to the reorder
buffer. A claim never wraps past the last word of the buffer, so the buffer
holds ``floor(64 / W)`` bags. An occurrence of an open row becomes a join, a
reorder-buffer entry without beats. An occurrence of an absent row opens a
destination, closing the idle destination least recently opened or joined
when none is free, and reads the row. A destination is idle when none of its
occurrences is in flight. An occurrence of a closing row waits until that
row's last write response has arrived. A close is sent to the reduction
datapath and accepted there before the request that reuses the destination's
words reaches the reorder buffer. The compare against the table and the action
on it are separate pipeline stages. An occurrence is compared against the
table as it stands in the cycle in which it enters the action stage, and
against the occurrence leaving the action stage in that cycle, whose open or
join the table shows only a cycle later. A close never lets the action stage
move on in its own cycle, so the occurrence behind it always sees the close.
The same row twice in a row therefore joins, and a row just chosen for closing
waits for its write response and reads again. Requests leave the table
through a two-entry queue. The stream-end marker closes the destinations one
at a time as they become idle, and the port reports the job done once no
destination is open, every closing row is written and the rest of the port is
idle.

Datapath
~~~~~~~~

The reorder buffer keeps gradient loads, row opens and joins in issue order.
Gradient and row reads are never looked up in the cache and never coalesce,
and a join travels as a row without beats. Unpack widens gradient and row
elements as for gather and passes the entry kind, the destination and the
bag's gradient words with every step.

The reduction datapath writes gradient-load steps into the gradient buffer,
64 words of 64 FP32 lanes in eight 64 x 256-bit 1R1W tiles by lane group. An
opening step computes ``fma(c, g, x)`` with ``x`` from unpack, and a join
reads ``x`` from the destination's accumulator word. ``g`` is read from the
gradient tile in the same cycle as the accumulator. For FP16 and BF16 tables
the result is rounded to the table's format and widened again in a stage
after the FMA, so the accumulator always holds the value the table would hold.
Every scatter-add step passes this stage, whatever the table format, so it
writes one stage later than a gather step, and the scoreboard covers that
stage too. A read error on a row's opening read marks
its destination failed, and one on a gradient load marks the bag's gradient
failed. The occurrences concerned leave their values unchanged and, under the
zero rule, are flagged. The scoreboard orders steps on one destination word as
it orders steps of one bag. Every occurrence reports its last step's write to
the update table, in issue order, which keeps the counts of occurrences in
flight and frees the gradient words of a bag after its last occurrence in the
port.

Close and write-back
~~~~~~~~~~~~~~~~~~~~

A close removes the destination from the open set and moves its row address
to a free closing entry in the same cycle. The close request carries the slot,
the destination, the closing entry, the word base and count and the row
address. It waits in the update table until the reduction datapath accepts it
into an eight-entry close queue (``mk_reduce_rows``). From then until the
drain has read the destination's last word, steps of that destination are
held, because the occurrence that takes the words next may already be in the
pipeline. Closed rows drain one at a time. The row header goes to the row
writer first, and then the words are read from the accumulator tiles, at most
one every other cycle, sharing the tiles' read ports with steps as gather
drains do. The last word reads only the lane groups that hold elements below
dim.

The row writer issues the row's first write address, and a second one when
the row crosses a 4 KB boundary, on one of 16 AXI IDs chosen round-robin. An
ID holds up to four rows, so up to 64 rows await responses on each port. Rows
go to the packer in the order of their first addresses. The packer forms at
most one 64-byte beat a cycle. It narrows the elements of FP16 and BF16 rows,
which is exact because the datapath has already rounded them, shifts the data
to the row's byte offset with strobes for exactly the row's bytes and puts the
beat into an eight-beat FIFO. A W beat is sent only after the address of its
burst has been accepted. Responses of one ID return in order, so each ID
keeps a ring of its rows, and a split row ends with its second response.

The last response of a row pulses the written status to the update table,
which frees the closing entry, so an occurrence waiting on that row goes on to
read it again. The response also counts the row in ``COUNT_ROWS_WRITTEN``. An
error response on either burst is logged with the row's address, read from a
64-entry RAM kept for that purpose, and makes the job's status WRITE_ERROR
unless the job is aborted.

A row is dropped instead of written when its opening read failed, when no
occurrence updated it, or when its job was aborted before its first write
address was issued. Its words are drained and discarded, and it is reported
written at once, in a cycle without a write response. Once the first write
address of a row has been issued the row is written whole, even if the job
is aborted meanwhile.

Abort
~~~~~

After an abort the update table drops the occurrences of the job, and its
stream-end marker drops every open destination without a close. The datapath
writes no accumulator word of the job, and the row writer drops the closed
rows whose first address has not been issued. The port reports the job done
once its closing rows are written or dropped, no occurrence is in flight and
the rest of the port is idle.

Adagrad
-------

An Adagrad job reuses the scatter-add machinery: the write channels, the
update table, the gradient buffer, the row writer, isolation and the abort
rules. The index streamer sends positions instead of bags, the update table
runs in run mode, and each reduction datapath gains an optimizer unit that
turns a run's gradient sum into the row's new value and momentum.

Data flow
~~~~~~~~~

The streamer reads the index, bag-number and weight arrays in position order,
removes out-of-range indices, marks the last position of every run and sends
each run whole to the port of its row. In the port the run's first position
claims a destination and a parking slot and issues the momentum read, then the
row read, and every position issues a read of its bag's gradient vector. The
reorder buffer keeps the three kinds in issue order. Unpack turns the momentum
into one element for the destination's momentum register, the row into steps
that park the widened row in the gradient buffer, and each gradient vector
into steps ``G = fma(c, g, G)`` on the destination's accumulator words. Once
the run's last step is written, the update table sends the close, and the
optimizer squares, folds, computes the scalar step and writes the new row
over ``G``. The existing drain takes the row to the row writer, which writes
the row and then the momentum.

Streamer
~~~~~~~~

The Adagrad path (``mk_index_streamer_adagrad``) takes the index and weight
streams as the other paths do and a bag-number stream on the offset ID,
buffered in a 256-beat queue. Two positions a cycle pass the shared range
unit, which flags an out-of-range index (code 1) before it looks at the bag
number (code 9, detail the position). A four-stage pipeline forms each
gradient address from the bag number and the stride, in 16 x 16 partial
products. The last position of a run is known only when the next in-range
index arrives, so the newest position of each port waits in a look-ahead
register until then or until the arrays end. A run's last record never shares
a transfer with the next record. No bag headers are sent, and the end of the
stream reaches both ports as in scatter-add jobs.

Update table in run mode
~~~~~~~~~~~~~~~~~~~~~~~~

A run's first position claims a free destination (there is no eviction in run
mode) and a parking slot of ``W`` gradient-buffer words, both in run order. It
waits while its row holds a closing entry, and it never joins an open
destination, even when the position ahead of it in the pipeline has just
closed the same row. That close takes its closing entry at the edge where the
last position leaves the action stage, and the entry is forwarded to the
compare stage in the same cycle, so positions (r, s, r) with s on the other
port give this port two runs of r. The table counts the run's gradient entries
in flight and sends the close (with the parking slot and the momentum address)
once the last of them is written. The destination stays claimed until the
row writer reports both writes of the run answered, or the run dropped.

Optimizer
~~~~~~~~~

``mk_optimizer`` sits in the reduction datapath and takes closed runs into a
16-entry table in close order. A run that failed (momentum or row read error)
or has no contributing position goes straight to the drain as failed and
writes nothing. For the others it issues one square step per accumulator word
through the FMA lanes, ``fma(G, G, q)`` with the lane sums ``q`` held in one
of two register sets of its own, so that the next run can square while the
previous one waits for the FMA dependence distance. After the last word the
lane sums enter the fold tree (``mk_opt_fold``, nine pipelined adders, one
fold every eight cycles, faster when only the low lane groups hold elements,
33 cycles of latency), whose sum enters the scalar path (``mk_opt_scalar``:
the divider by ``D``, the adders, the square root and the FP32 divider for
``lr / d``, one run a cycle, 53 cycles of latency). The apply steps then read
``G`` and the parked row and write ``fma(-k, G, row)``, rounded to the table's
format, back over ``G``. Apply steps go before square steps. After the last
apply step the parking slot is released and the run goes to the drain with its
new momentum. The unit has its own clock gate, open only in Adagrad jobs and
while runs are in it.

Write-back and abort
~~~~~~~~~~~~~~~~~~~~

The row writer writes the row as for scatter-add and then, on the same AXI ID,
one beat of the momentum with a 4-byte strobe, so the momentum's response
comes after the row's. Once the row's first burst has been issued both writes
complete, even across an abort, and the closing entry is freed on the last
response of both. A run of an aborted job that has not issued its row write
is drained as failed, so every row keeps a prefix of its runs together with
its momentum.

Power
-----

Clocks are gated for whole units at the top and for lane groups inside unpack
and the reduction datapath, and the RAM wrappers enable their macros only on
an access. Every gate is an ``mk_clock_gate``, which holds a latch-based
integrated clock gate (``ICGx1_ASAP7_75t_R`` with ``MK_ASAP7`` defined).

Unit clocks
~~~~~~~~~~~

``mk_emb`` has one clock gate per unit, each enabled by the power controller.
The register block and the power controller run on ``clk``, so with every
unit idle only they are clocked. The doorbell comparison at the top, which
wakes the job engine, stands in for the job engine's idle logic.

.. list-table::
   :header-rows: 1

   * - Gated clock
     - Units
     - Enable
   * - ``engine_clk``
     - ``mk_job_engine``
     - ``unit_enable[UNIT_JOB_ENGINE]``
   * - ``streamer_clk``
     - ``mk_index_streamer``
     - ``unit_enable[UNIT_STREAMER]``
   * - ``port0_clk``, ``port1_clk``
     - ``mk_port`` (address generator, update table, reorder buffer, unpack,
       reduction, row writer)
     - ``unit_enable[UNIT_PORT0]``, ``unit_enable[UNIT_PORT1]``
   * - ``writer_clk``
     - ``mk_out_writer``
     - ``unit_enable[UNIT_WRITER]``
   * - ``cache_clk``
     - ``mk_row_cache``
     - ``unit_enable[UNIT_CACHE]``
   * - ``control_clk``
     - ``mk_ctl_axi``
     - Any of the engine, streamer and writer enables, a transaction
       outstanding or a request waiting on the control manager.

A unit's enable is high while ``CLOCK_GATING`` is 0, while ``rst_n`` is low,
while the unit is busy or woken, and for 16 cycles after that. Reset opens
every gate because every register resets synchronously. Busy covers the unit's
own state, including every AXI transaction it has outstanding, so a response
never arrives at a stopped unit. The hold lets registered pulses and
handshakes of the last busy cycle settle before the clock stops.

The wake-up rule is that a valid input enters the enable of the unit that
takes it in the cycle it is raised, without a register. The gate's latch is
open during the low phase, so the unit is clocked at the edge that completes
the transfer. The wake terms therefore reach the gate enables combinationally,
and the paths from the streamer's bag valids, the engine's ``start_valid`` and
the ports' drain, lookup and fill valids into the clock gates must meet the
clock period. The wake terms are:

.. list-table::
   :header-rows: 1

   * - Unit
     - Woken by
   * - Job engine
     - Its busy flag, which is itself combinational in a posted descriptor,
       a ring enable change and an abort request from the register block.
   * - Index streamer
     - ``start_valid`` of a job from the job engine.
   * - Port
     - A bag header or index record from the streamer, and
       ``CACHE_INVALIDATE``.
   * - Output writer
     - A closed bag from either port, or an empty bag from the streamer.
   * - Hot-row cache
     - A lookup or a fill from either port, and ``CACHE_INVALIDATE``.

A new unit follows the same pattern: a clock gate fed by its
``unit_enable`` bit, its busy flag in ``unit_busy`` and the valid of every
input from another clock in ``unit_wake``.

``mk_emb_power_chk`` asserts the rule at the top. No valid input, no pending
response (counted at the pins, independently of the units) and no event
reaches a unit whose enable is low, and a unit whose enable is low drives no
valid, event, log entry or counter pulse, because a stopped register would
repeat it.

Every transfer between a gated unit and ``clk`` or another gated unit happens
at one edge of the root clock, so the gated clocks must be derived in the
same simulation step as ``clk``. Verilator 5.052 does this for one gate and for
two gates in series (unit gate, then lane-group gate), which the clock-gate
testbench checks, and the top-level tests run with gating on, its reset value.

Lane groups and RAMs
~~~~~~~~~~~~~~~~~~~~

Unpack has two gated clocks per lane group, one for the float path and one for
the dequantize path, and the reduction datapath one per lane group. A clock
ticks only while a step that uses the group is in its pipeline, so an FP32
step clocks two of the eight groups and an INT8 step all eight. Operand
registers of an idle group hold their value.

The RAM wrappers enable a macro only for a read or a write, and only the
macros of the addressed bank. Callers enable a read only for an access (a beat
released to unpack, a tail or row record taken with it, an index record or
bag header popped, an accumulator step or drain, a table snapshot or table
register access) and a write only with a nonzero mask. The accumulator is
tiled by lane group, so a step reads and writes only the tiles of its groups.
The datapath records the lane groups written since each word was claimed, and
a drain reads only those tiles. The register block's table RAM has a clock gate
of its own, opened by its access enable, because the macro draws clock power on
every edge.

Q-Channel
~~~~~~~~~

The power controller runs the Q-Channel handshake and accepts a quiescence
request only with no job in a slot, nothing outstanding on any manager, no
posted descriptor, no unit busy and ``psel`` low. A unit can be busy without a
job, for example the cache during a way change. ``qactive`` is driven from
``psel`` without a register, so an APB access raises it while the clock is
stopped. While the
block is stopped the unit enables are held high, because the clock itself is
stopped by the power controller outside the block.

Budgets
-------

.. list-table::
   :header-rows: 1

   * - Item
     - Figure
   * - Row bandwidth
     - 64 bytes a cycle per port, 51.2 GB/s for both at 400 MHz.
   * - Reads in flight
     - 256 entries and 512 beats per port.
   * - Throughput case (FP16, dim 128, 4 beats a row, 200 to 264 cycles)
     - 128 rows in flight per port, limited by beat space, against about 285
       beats needed at 264 cycles.
   * - Single-beat rows
     - 256 entries cover about 256 of the 275 cycles an entry is held at 264
       cycles of latency (about 93%).
   * - FMA dependence
     - A word may be read again 7 cycles after its last read, met by eight
       issue slots at any row size.
   * - Accumulator
     - 128 words per port: 64 open bags at dim 128, 8 at dim 1,024.
   * - Index supply
     - Two indices a cycle, about 8 KB of array reads in flight.
   * - Scatter-add destinations
     - 64 per port, each of ``W = ceil(dim / 64)`` accumulator words, so 64
       usable at dim 128 and 8 at dim 1,024.
   * - Gradient buffer
     - 64 words (16 KB) per port, ``floor(64 / W)`` bags: 32 at dim 128, 4 at
       dim 1,024.
   * - Closing rows and row writes
     - 64 rows per port awaiting write responses, on 16 write IDs of four rows
       each. A row takes one or two bursts of at most 64 beats.
   * - Scatter-add reads in flight
     - At most one row read per open destination and one gradient read per
       bag in the gradient buffer, within the reorder buffer's 256 entries and
       512 beats. A join takes an entry and no beats.
   * - Row write-back
     - At most one 64-byte beat a cycle per port. The drain reads a word at
       most every other cycle, two beats of an FP16 or BF16 row and four of an
       FP32 row.
   * - Scatter-add throughput case (FP16 table, dim 128, FP32 gradients,
       pooling factor 40, one data beat a cycle per port for reads and writes
       together, 200 to 264 cycles)
     - An occurrence reads 4 row beats and writes 4, and a bag's 8 gradient
       beats are shared by about 20 occurrences in each port, so an
       occurrence costs about 8.4 beats and a port runs at most about 0.12
       occurrences a cycle.
   * - Scatter-add occupancy in that case
     - About 32 occurrences in flight at 264 cycles, 4.4 beats each, against
       512 beats and 256 entries. Each destination is busy about 280 cycles
       from its open to its last step, so 64 destinations carry up to about
       0.23 occurrences a cycle. About 33 rows closing at 264 cycles of
       response latency, against 64. About 3 bags in the gradient buffer.
   * - Timing
     - FMA in 5 stages, dequantize in 3, row multiply in 3, window compare in 2,
       tag compare in 1 after the RAM, scatter-add rounding in 1 after the
       FMA, update-table compare and action in 2, at 2.5 ns.

Memories
--------

Every RAM instance of the design is listed here. Other tables (``mk_fifo``
queues, reorder-buffer entry state, window, update table, age order, cache
valid, pending and pseudo-LRU bits, error log) are flops.

.. list-table::
   :header-rows: 1

   * - Memory
     - Module
     - Depth x width (bits)
     - Ports
     - Instances
     - Macros per instance
   * - Table descriptors
     - ``mk_regs_table``
     - 1,024 x 127
     - 1RW
     - 1
     - 4 ``fakeram_256x128``
   * - Bag counts
     - ``mk_index_streamer_queue``
     - 128 x 210
     - 1R1W
     - 1
     - 4 ``fakeregfile_128x64``
   * - Indices
     - ``mk_index_streamer_queue``
     - 256 x 266
     - 1R1W
     - 1
     - 10 ``fakeregfile_128x64``
   * - Weights
     - ``mk_index_streamer_queue``
     - 128 x 266
     - 1R1W
     - 1
     - 5 ``fakeregfile_128x64``
   * - Index buffer, even and odd records
     - ``mk_row_addr``
     - 256 x 83
     - 1R1W
     - 2 per port, 4
     - 4 ``fakeregfile_128x64``
   * - Bag headers
     - ``mk_row_addr_header_queue``
     - 64 x 108
     - 1R1W
     - 1 per port, 2
     - 2 ``fakeregfile_64x64``
   * - Beat buffer
     - ``mk_rob``
     - 512 x 512
     - 1R1W
     - 1 per port, 2
     - 32 ``fakeregfile_128x64``
   * - Entry information
     - ``mk_rob``
     - 256 x 121
     - 1R1W
     - 1 per port, 2
     - 4 ``fakeregfile_128x64``
   * - Tails (scale and bias)
     - ``mk_rob``
     - 256 x 64, byte mask
     - 1R1W
     - 1 per port, 2
     - 2 ``fakeregfile_128x64``
   * - Cache reservations
     - ``mk_rob_tracker``
     - 512 x 45
     - 1R1W
     - 1 per port, 2
     - 4 ``fakeregfile_128x64``
   * - Accumulator tiles
     - ``mk_reduce_group``
     - 128 x 256
     - 1R1W
     - 8 per port, 16
     - 4 ``fakeregfile_128x64``
   * - Gradient buffer tiles
     - ``mk_reduce_group``
     - 64 x 256
     - 1R1W
     - 8 per port, 16
     - 4 ``fakeregfile_64x64``
   * - Bag information
     - ``mk_reduce_bags``
     - 128 x 107
     - 1R1W
     - 1 per port, 2
     - 2 ``fakeregfile_128x64``
   * - Row write addresses
     - ``mk_row_writer_response``
     - 64 x 48
     - 1R1W
     - 1 per port, 2
     - 1 ``fakeregfile_64x64``
   * - Cache tags
     - ``mk_row_cache``
     - 64 x 272 (8 tags of 34 bits), mask per tag
     - 1R1W
     - 4, one a bank
     - 5 ``fakeregfile_64x64``
   * - Cache data
     - ``mk_row_cache_data``
     - 64 x 512
     - 1RW
     - 32, one a way and bank
     - 2 ``fakeram7_64x256``
   * - Output response addresses
     - ``mk_out_writer_axi``
     - 128 x 43
     - 1R1W
     - 1
     - 1 ``fakeregfile_128x64``

RAMs sit behind ``mk_ram_1rw`` and ``mk_ram_1r1w``, which hold a behavioral
model for simulation and tile onto the ASAP7 fakeram and fakeregfile macros
with ``MK_ASAP7`` defined. Each wrapper enables its macros only on an access.
A wrapper takes the macro whose tiling costs the least area, where every macro
costs its LEF footprint with the 2 um placement halo on each side and a further
400 um2 for the buffers at its pin edge and the channel to its neighbours. The
design holds 346 macros, of which the cache takes 64 data and 20 tag macros. A
cache with two ways, the size laid out on its own, has 16 data and 8 tag
macros (two ``fakeregfile_64x64`` per tag bank).
