Malacky-EMB interface specification
===================================

Malacky-EMB computes pooled embedding bags. Software places job descriptors in a
ring in memory and rings a doorbell. For each job the block reads an offset array
that splits an index array into bags, gathers the table row named by every index
over two 512-bit AXI4 read managers, reduces each bag into FP32 and writes one
pooled vector per bag. A completion record is written to a second ring once
every output write of the job has its response. A scatter-add job runs the
same arrays backwards. It adds a scaled gradient vector per bag into every
table row that the bag names and writes the rows back in place over write
channels of the two row managers. An Adagrad job sums, for every row that
it names, the gradients of the bags that read the row and applies one
row-wise Adagrad step to the row and to its momentum, in place.

This document specifies everything that is seen at the ports and registers. It
is the reference for the testbench and the transaction-level model. Where the
model and the RTL disagree, this document decides.

Clock and reset
---------------

The block has one clock, ``clk``, with a target of 400 MHz, and one synchronous
active-low reset, ``rst_n``. Every input except ``qreqn`` is sampled on the
rising edge of ``clk``. ``qreqn`` is asynchronous and passes a two-flop
synchronizer. ``rst_n`` must be held low for at least four rising edges of
``clk`` with ``clk`` running.

While ``rst_n`` is low the block drives ``pready`` low, drives every AXI
``valid`` output and every ``ready`` output (``rready``, ``bready``) low, and
so accepts no transfer on any port. A reset ends every job in flight without a
completion record, so the AXI subordinates must be reset together with the
block. It clears the control state, the registers (to the reset values below),
the cache's valid and pending bits and both coalescing windows. It does not
clear the table descriptor RAM, the accumulators or the data buffers, and
nothing visible depends on their contents. ``qreqn`` must be low while
``rst_n`` is low. The block leaves reset in the Q-Channel stopped state and
starts running when ``qreqn`` rises. An APB access in the first cycle after
reset is held with ``pready`` low until the block is running, and then
completes normally.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 10 60

   * - Signal
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock.
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low.
   * - ``paddr``
     - in
     - 16
     - APB4 address (byte address, bits [1:0] ignored).
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     - APB4 control.
   * - ``pwdata``, ``pstrb``, ``pprot``
     - in
     - 32, 4, 3
     - APB4 write data, byte strobes, protection (ignored).
   * - ``prdata``, ``pready``, ``pslverr``
     - out
     - 32, 1, 1
     - APB4 read data, wait state control and error.
   * - ``m0_ar*``, ``m1_ar*``
     - out/in
     - see below
     - Row managers 0 and 1, AXI4 read address channel: ``arid`` (4),
       ``araddr`` (48), ``arlen`` (8), ``arsize`` (3), ``arburst`` (2),
       ``arcache`` (4), ``arprot`` (3), ``arvalid``, ``arready``.
   * - ``m0_r*``, ``m1_r*``
     - in/out
     - see below
     - Row managers 0 and 1, AXI4 read data channel: ``rid`` (4), ``rdata``
       (512), ``rresp`` (2), ``rlast``, ``rvalid``, ``rready``.
   * - ``m0_aw*``, ``m0_w*``, ``m0_b*``, ``m1_aw*``, ``m1_w*``, ``m1_b*``
     - out/in
     - see below
     - Row managers 0 and 1, AXI4 write channels, used by scatter-add and
       Adagrad jobs only: ``awid`` (4), ``awaddr`` (48), ``awlen`` (8), ``awsize`` (3),
       ``awburst`` (2), ``awcache`` (4), ``awprot`` (3), ``awvalid``,
       ``awready``, ``wdata`` (512), ``wstrb`` (64), ``wlast``, ``wvalid``,
       ``wready``, ``bid`` (4), ``bresp`` (2), ``bvalid``, ``bready``.
   * - ``mc_aw*``, ``mc_w*``, ``mc_b*``
     - out/in
     - see below
     - Control manager, AXI4 write channels: ``awid`` (4), ``awaddr`` (48),
       ``awlen``, ``awsize``, ``awburst``, ``awcache``, ``awprot``,
       ``awvalid``, ``awready``, ``wdata`` (256), ``wstrb`` (32), ``wlast``,
       ``wvalid``, ``wready``, ``bid``, ``bresp``, ``bvalid``, ``bready``.
   * - ``mc_ar*``, ``mc_r*``
     - out/in
     - see below
     - Control manager, AXI4 read channels as for the row managers, with 256-bit
       ``rdata``.
   * - ``irq``
     - out
     - 1
     - Level interrupt, high while any enabled cause is set.
   * - ``qreqn``
     - in
     - 1
     - Q-Channel quiescence request, active low, asynchronous.
   * - ``qacceptn``, ``qdeny``, ``qactive``
     - out
     - 1
     - Q-Channel accept (active low), deny and activity.

AXI managers
------------

Every AXI transaction uses INCR bursts, never crosses a 4 KB boundary and has
``arcache``/``awcache`` = 0b0011 and ``arprot``/``awprot`` = 0. Addresses are
48 bits. The block never issues a transaction while ``rst_n`` is low and
always accepts every response it has asked for.

Row managers
~~~~~~~~~~~~

Each row manager reads table rows for one port. A row is read as the
64-byte beats that hold it (``arsize`` = 6, ``araddr`` 64-byte aligned, at most
65 beats a row), split into bursts at 4 KB boundaries. When the cache serves
the row's table, the row's missed beats are read in bursts of at most 16
consecutive beats, split also where a beat hits. Bytes of those beats outside
the row are ignored. Up to 256 bursts can be outstanding on each
manager, on 16 IDs with at most 16 outstanding bursts per ID. The subordinate
may return bursts of different IDs in any order and may interleave their beats.
Beats of one ID must return in request order, as AXI4 requires. ``rready`` is
high whenever the block is out of reset, except that a port holds it low for a
cycle at a time while its beat buffer write port serves cache hit data, and for
as long as the cache's fill queue of the port is full. Fills yield only to hit
reads, and hits stop once the port's reorder buffer waits on the held
response, so ``rready`` always rises again.

In a scatter-add job a row manager also reads gradient vectors, each as the
beats that hold it, and its reads are never served by the cache, so they
follow the first rule above. It writes rows on its write channels:

* A row is written as the 64-byte beats that hold it (``awsize`` = 6,
  ``awaddr`` 64-byte aligned), with ``wstrb`` set for exactly the row's bytes
  (row address to row address + row size - 1), split into bursts at 4 KB
  boundaries, so a row takes one or two bursts of at most 64 beats.
* Every burst of one row uses one ID (0 to 15). Responses of different IDs
  may return in any order. Responses of one ID return in request order.
* W beats follow the order of their bursts' AW handshakes. The first W beat
  of a burst is never sent before the cycle of that burst's AW handshake.
* Up to 64 rows can have writes outstanding on each manager.
* ``bready`` is high whenever the block is out of reset.
* A row is never written twice at once, and no row is read between the AW
  handshake of its first burst and its last write response. Rows that share a
  beat, of one port or of both, are written with disjoint strobes.

Control manager
~~~~~~~~~~~~~~~

The control manager reads job descriptors and the offset, index and weight
arrays and writes output vectors and completion records.

.. list-table::
   :header-rows: 1

   * - Stream
     - Channel
     - ID
     - Bursts
   * - Job descriptors
     - read
     - 0
     - One burst of two 32-byte beats per descriptor.
   * - Offset array
     - read
     - 1
     - Up to 16 beats, 32-byte aligned.
   * - Index array
     - read
     - 2
     - Up to 16 beats, 32-byte aligned.
   * - Weight array
     - read
     - 3
     - Up to 16 beats, 32-byte aligned.
   * - Completion records
     - write
     - 0
     - One 32-byte beat, all strobes set.
   * - Output vectors
     - write
     - 1
     - Up to 16 beats of 32 bytes, ``wstrb`` covering exactly the output bytes.

Array reads cover only the 32-byte beats that hold entries the job uses: the
offsets 0 to ``BAGS``, and the index and weight entries at the positions from
the first offset to below the largest offset read. No beat past the end of an
array is read, and a job that ends early reads less.

Reads on one ID return in order. Up to 128 output bursts can be awaiting their
write responses. Output writes of different bags may be issued and completed
in any order. Every byte of an output vector is written exactly
once, and no byte outside the output vectors is written.

Q-Channel
---------

The Q-Channel lets a power controller quiesce the block. The block accepts a
request only when no job is in a job slot, no AXI transaction is outstanding on
any manager, no posted descriptor is waiting to be fetched, no cache way change
is in progress and ``psel`` is low. Otherwise it denies. The descriptors posted
to a halted queue count as waiting until ``RING_ENABLE`` is cleared.

.. list-table::
   :header-rows: 1

   * - State
     - ``qreqn``
     - ``qacceptn``
     - ``qdeny``
     - Behaviour
   * - Running
     - 1
     - 1
     - 0
     - Normal operation.
   * - Request
     - 0
     - 1
     - 0
     - Evaluates the quiescence condition. Accepts (Stopped) or denies (Denied)
       three cycles after ``qreqn`` falls.
   * - Stopped
     - 0
     - 0
     - 0
     - No fetch starts and the APB port holds ``pready`` low. Left when
       ``qreqn`` rises: ``qacceptn`` rises and the block runs.
   * - Denied
     - 0
     - 1
     - 1
     - Runs normally. When ``qreqn`` rises, ``qdeny`` falls and the block is
       Running again.

``qactive`` is high while the block has work or wants the clock: a job in a
slot, an outstanding AXI transaction, a posted descriptor not yet fetched, a
cache way change in progress, or ``psel`` high. The ``psel`` term is
combinational, so the request for the clock appears even when ``clk`` is
stopped after the block has accepted. An APB
access while Stopped completes only after the power controller has raised
``qreqn`` again.

``qacceptn``, ``qdeny`` and the synchronizer reset low, so the block leaves
reset Stopped. The power controller must hold ``qreqn`` low while ``rst_n`` is
low.

Programming model
-----------------

Rings and sequence numbers
~~~~~~~~~~~~~~~~~~~~~~~~~~

The submission ring holds 2^``SQ_SIZE`` descriptors of 64 bytes at
``SQ_BASE``. The completion ring holds 2^``CQ_SIZE`` records of 32 bytes at
``CQ_BASE``. Both rings are addressed by free-running 32-bit counts. The ring
index of count *k* is *k* mod ring size.

Every descriptor has a 32-bit sequence number: the count of descriptors posted
before it since the ring was enabled. Writing ``RING_ENABLE`` from 0 to 1 sets
``SQ_TAIL``, ``SQ_HEAD``, ``CQ_HEAD`` and ``CQ_TAIL`` to zero.

Software posts descriptors by writing them to the ring and then writing the new
count to ``SQ_TAIL`` (the doorbell). The block fetches descriptors in ring
order. ``SQ_HEAD`` is the count of descriptors fetched, and a ring slot may be
rewritten once ``SQ_HEAD`` has passed it. The block writes one completion
record per descriptor, in sequence order, at ``CQ_TAIL``. Software consumes
records and writes its count to ``CQ_HEAD``. The block never writes a record
while ``CQ_TAIL - CQ_HEAD`` equals the completion ring size. The finished job
then keeps its job slot until there is room, and the block stops fetching once
all four job slots are held by jobs that wait for room. Jobs that are still
running do not stop fetching (see the limit under Jobs).

Software can only move ``SQ_TAIL`` and ``CQ_HEAD`` forward. A write that would
take back a posted descriptor or return a consumed record is refused (see Write
rules).

Jobs
~~~~

The block holds up to four jobs in job slots. A job's table descriptor is
copied from the table RAM when its descriptor is fetched, so a later write to
the table RAM does not affect it. Software must not write a table descriptor
that a posted job names before that job's completion record is written. If it
does, the job uses the old or the new value of each 32-bit word.

A job commits when it has finished and its own position in the completion
ring has room, that is when (sequence number - ``CQ_HEAD``) mod 2^32 is below
the completion ring size. Its outputs are then all written and acknowledged,
its record is queued and its slot is freed. Jobs can commit out of sequence
order, but records are written in sequence order. An invalid descriptor, a job
of zero bags and a descriptor skipped by an abort commit when they leave the
descriptor check, whether or not the completion ring has room, and their records
then wait for room in sequence order. The block fetches at most two descriptors
beyond the jobs in its slots and the records that wait for room, and at most
eight beyond the last record whose write it has requested.

Register map
------------

Registers are 32 bits wide. Reserved bits, of the registers and of the table
descriptor words, read as zero and are ignored on writes. Write-only registers
read as zero without ``pslverr``. An access to an unmapped address, a write to a read-only register, or
a write that breaks a rule given below completes with ``pslverr`` high and has
no effect. ``pstrb`` selects the bytes written.

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 60

   * - Offset
     - Name
     - Access
     - Description
   * - 0x0000
     - ``ID``
     - RO
     - 0x4D4B0101. Bits [31:16] ``CODE`` (0x4D4B), bits [15:8]
       ``VERSION_MAJOR`` (1) and bits [7:0] ``VERSION_MINOR`` (1), so this
       release reads as version 1.1.
   * - 0x0004
     - ``CONTROL``
     - RW
     - Bit 0 ``RING_ENABLE``. Reset 0.
   * - 0x0008
     - ``STATUS``
     - RO
     - Bit 0 ``BUSY`` (from the request of a descriptor's read, or its skip
       by an abort, until the response to its record's write or its drop
       after a halt, and a posted descriptor that the block has not yet
       reached does not count), bit 1 ``HALTED``, bit 2 ``STOPPED``
       (Q-Channel, never read as 1 because APB is held while stopped), bit 3
       ``HELD_FULL`` (four aborts are held for jobs not yet fetched), bit 4
       ``WAY_CHANGE_BUSY``.
   * - 0x0010
     - ``SQ_BASE_LO``
     - RW
     - Submission ring base [31:6]. Bits [5:0] read as zero.
   * - 0x0014
     - ``SQ_BASE_HI``
     - RW
     - Submission ring base [47:32] in bits [15:0].
   * - 0x0018
     - ``SQ_SIZE``
     - RW
     - Log2 of the number of descriptors, 1 to 16. Reset 1.
   * - 0x001C
     - ``SQ_TAIL``
     - RW
     - Doorbell: the count of descriptors posted.
   * - 0x0020
     - ``SQ_HEAD``
     - RO
     - The count of descriptors fetched.
   * - 0x0030
     - ``CQ_BASE_LO``
     - RW
     - Completion ring base [31:5]. Bits [4:0] read as zero.
   * - 0x0034
     - ``CQ_BASE_HI``
     - RW
     - Completion ring base [47:32] in bits [15:0].
   * - 0x0038
     - ``CQ_SIZE``
     - RW
     - Log2 of the number of records, 1 to 16. Reset 1.
   * - 0x003C
     - ``CQ_HEAD``
     - RW
     - The count of records consumed by software.
   * - 0x0040
     - ``CQ_TAIL``
     - RO
     - The count of records written.
   * - 0x0050
     - ``ABORT_JOB``
     - WO
     - Abort the job whose sequence number is written. Bytes that ``pstrb``
       leaves out are taken as zero.
   * - 0x0054
     - ``ABORT_QUEUE``
     - WO
     - Writing 1 to bit 0 aborts the queue.
   * - 0x0058
     - ``ABORT_STATUS``
     - RO
     - Bits [1:0] result of the last abort (0 taken, 1 held, 2 ignored, 3
       rejected), bits [6:4] number of held aborts. Reset 0.
   * - 0x0060
     - ``IRQ_STATUS``
     - RW1C
     - Interrupt causes, one bit each, cleared by writing 1. A cause that is
       set in the cycle of its clear stays set.
   * - 0x0064
     - ``IRQ_ENABLE``
     - RW
     - Enables per cause. Reset 0.
   * - 0x0070
     - ``LOG_STATUS``
     - RO/W1C
     - Bits [5:0] entries in the error log, bit 8 ``OVERFLOW`` (write 1 to
       clear), bits [31:16] entries dropped (saturating, cleared with
       ``OVERFLOW``).
   * - 0x0074
     - ``LOG_ENTRY0``
     - RO
     - Oldest entry: bits [3:0] code, bits [7:4] source. The entry words read
       as zero while the log is empty.
   * - 0x0078
     - ``LOG_ENTRY1``
     - RO
     - Oldest entry: sequence number.
   * - 0x007C
     - ``LOG_ENTRY2``
     - RO
     - Oldest entry: detail [31:0].
   * - 0x0080
     - ``LOG_ENTRY3``
     - RO
     - Oldest entry: detail [63:32].
   * - 0x0084
     - ``LOG_POP``
     - WO
     - Writing 1 to bit 0 removes the oldest entry.
   * - 0x0090
     - ``COUNT_BYTES_LO``/``HI``
     - RO
     - Row bytes read from memory, 64 for every R beat received on either
       row manager, error responses and gradient reads included (64-bit,
       ``HI`` at 0x0094).
   * - 0x0098
     - ``COUNT_HITS_LO``/``HI``
     - RO
     - Rows looked up in the hot-row cache whose every beat hit. Rows that
       are not read (zeroed rows, markers) and followers are not counted.
   * - 0x00A0
     - ``COUNT_COALESCED_LO``/``HI``
     - RO
     - Rows served by an earlier read of the same row (coalesced followers).
   * - 0x00A8
     - ``COUNT_STALLS_LO``/``HI``
     - RO
     - Cycles in which a port had a row to allocate that its reorder buffer
       did not take (no entry, no beat space or a full burst queue), counted
       per port, so a cycle in which both ports wait adds two. In a
       scatter-add job a port allocates an entry for every gradient read and
       for every index it applies, including an index that joins a row
       already held, and a cycle in which the next of them is not taken is
       counted in the same way. Waiting before the reorder buffer, for a
       row's write-back or for room for another row or gradient vector, is
       not counted.
   * - 0x00B0
     - ``COUNT_CLEAR``
     - WO
     - Writing 1 to bit 0 clears the five counters. An event in the eight
       cycles before the write completes may be counted before or after the
       clear.
   * - 0x00B8
     - ``COUNT_ROWS_WRITTEN_LO``/``HI``
     - RO
     - Row writes of scatter-add jobs on either row manager, one per row
       write whose last write response has arrived, error responses included
       (64-bit, ``HI`` at 0x00BC). A row written back twice in one job counts
       twice, and a row dropped without a write is not counted.
   * - 0x00C0
     - ``CACHE_CONTROL``
     - RW
     - Bit 0 ``CACHE_ENABLE`` (reset 0), bits [15:8] ``WAY_ENABLE`` (reset
       0xFF).
   * - 0x00C4
     - ``CACHE_STATUS``
     - RO
     - Bit 0 ``WAY_CHANGE_BUSY``.
   * - 0x00C8
     - ``CACHE_INVALIDATE``
     - WO
     - Writing 1 to bit 0 invalidates the cache and both coalescing windows.
   * - 0x00D0
     - ``POWER_CONTROL``
     - RW
     - Bit 0 ``CLOCK_GATING`` (reset 1).
   * - 0x00D4
     - ``POWER_STATUS``
     - RO
     - Bit 0 ``STOPPED`` (never read as 1, as in ``STATUS``), bit 1
       ``DENIED``, bits [13:8] unit clock enables.
   * - 0x8000
     - ``TABLE[0..1023]``
     - RW
     - Table descriptors, 32 bytes each (table *t* at 0x8000 + 32 *t*).

Reading a counter's ``LO`` word captures its ``HI`` word, so a ``LO`` then
``HI`` read gives one consistent 64-bit value.

Write rules
~~~~~~~~~~~

The following writes complete with ``pslverr`` and have no effect:

* ``SQ_BASE_*``, ``SQ_SIZE``, ``CQ_BASE_*`` or ``CQ_SIZE`` while
  ``RING_ENABLE`` is 1, and ``SQ_SIZE`` or ``CQ_SIZE`` outside 1 to 16.
* ``SQ_TAIL`` while ``RING_ENABLE`` is 0, or a value *v* with
  (*v* - ``SQ_HEAD``) mod 2^32 greater than the submission ring size.
* ``CQ_HEAD`` while ``RING_ENABLE`` is 0, or a value *v* with
  (``CQ_TAIL`` - *v*) mod 2^32 greater than the completion ring size.
* ``SQ_TAIL`` below its current value, that is a value *v* with
  (*v* - ``SQ_HEAD``) mod 2^32 below (``SQ_TAIL`` - ``SQ_HEAD``) mod 2^32, and
  ``CQ_HEAD`` below its current value, that is a value *v* with
  (``CQ_TAIL`` - *v*) mod 2^32 above (``CQ_TAIL`` - ``CQ_HEAD``) mod 2^32. A
  write of the value already held is accepted.
* ``RING_ENABLE`` from 1 to 0 while ``BUSY`` is 1.
* ``ABORT_JOB`` when the abort would be held and four aborts are already held.

The ring rules judge a write against ``SQ_HEAD``, ``CQ_TAIL`` and ``BUSY`` as
they are in the cycle the block takes the transfer, which is its setup cycle
(``psel`` high, ``penable`` low) unless APB is held while stopped, so a count
that moves in that cycle is taken at its old value.

A write to ``ABORT_JOB`` or ``ABORT_QUEUE`` holds ``pready`` low until the job
engine has taken the abort. Table descriptor accesses may add wait states.

Interrupt causes
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bit
     - Cause
     - Set when
   * - 0
     - ``COMPLETION``
     - A completion record of a job with ``IRQ`` set in its control word is
       written. A job aborted before its descriptor was read never sets it.
   * - 1
     - ``JOB_ERROR``
     - A completion record with a status other than OK or OK_FLAGGED is
       written.
   * - 2
     - ``QUEUE_HALT``
     - The queue halts.
   * - 3
     - ``LOG``
     - An entry is added to the error log. An entry dropped because the log
       is full does not set it.
   * - 4
     - ``ABORT_IGNORED``
     - An abort is ignored.
   * - 5
     - ``WAY_CHANGE``
     - A way mask change completes.

A cause is set no earlier than the cycle in which ``CQ_TAIL`` or the entry
count of ``LOG_STATUS`` includes the record or entry that it announces. A record
that ``CQ_TAIL`` never counts, because its write or the write of a record ahead
of it failed, sets neither ``COMPLETION`` nor ``JOB_ERROR``.

Table descriptors
-----------------

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - [31:0]
     - Table base [31:0]. Must be a multiple of 4.
   * - 1
     - [15:0]
     - Table base [47:32].
   * - 2
     - [31:0]
     - Row count [31:0].
   * - 3
     - [15:0]
     - Row count [47:32].
   * - 4
     - [15:0], [26:16]
     - Row pitch in bytes (a multiple of 4, at least the row size), dimension
       (8 to 1,024).
   * - 5
     - [2:0], [8]
     - Format (0 FP32, 1 FP16, 2 BF16, 3 INT8, 4 INT4), cacheable.
   * - 6
     - [31:0]
     - Momentum base [31:0], used by Adagrad jobs only.
   * - 7
     - [15:0]
     - Momentum base [47:32].

Row *i* of a table starts at base + *i* x pitch. The table RAM is not reset.
Software must write every table descriptor that a job names.

Row formats
~~~~~~~~~~~

All data is little-endian.

.. list-table::
   :header-rows: 1

   * - Format
     - Element
     - Row bytes
     - Tail
   * - FP32
     - 4 bytes
     - 4 dim
     - none
   * - FP16, BF16
     - 2 bytes
     - 2 dim
     - none
   * - INT8
     - unsigned 8-bit code
     - dim + 8
     - FP32 scale at byte dim, FP32 bias at byte dim + 4
   * - INT4
     - unsigned 4-bit code, element 2k in the low nibble of byte k
     - ceil(dim / 2) + 4
     - FP16 scale at byte ceil(dim / 2), FP16 bias 2 bytes later

Job descriptor
--------------

A job descriptor is 64 bytes.

.. list-table::
   :header-rows: 1

   * - Offset
     - Field
     - Description
   * - 0x00
     - ``CONTROL``
     - Bits [9:0] table, [17:16] pooling (0 sum, 1 weighted sum, 2 mean, 3
       max), [19:18] output format (0 FP32, 1 FP16, 2 BF16), [20] 64-bit
       indices, [21] range rule (0 zero and flag, 1 abort job), [22] ``IRQ``
       on completion, [24:23] operation (0 gather, 1 scatter-add, 2
       Adagrad). Other bits must be zero.
   * - 0x04
     - ``BAGS``
     - Number of bags (Adagrad: number of gradient vectors).
   * - 0x08
     - ``INDEX_BASE``
     - Index array address (48 bits in a 64-bit field).
   * - 0x10
     - ``OFFSET_BASE``
     - Offset array address (Adagrad: bag-number array address).
   * - 0x18
     - ``WEIGHT_BASE``
     - Weight array address, read in weighted-sum mode only.
   * - 0x20
     - ``OUTPUT_BASE``
     - Address of the first output vector (scatter-add and Adagrad: the first
       gradient vector).
   * - 0x28
     - ``OUTPUT_STRIDE``
     - Bytes from one output vector to the next (scatter-add and Adagrad:
       gradient vectors).
   * - 0x2C
     - ``TAG``
     - Copied to the completion record.
   * - 0x30
     - ``POSITIONS``
     - Adagrad: number of positions in the index and bag-number arrays.
       Ignored by other jobs.
   * - 0x34
     - ``LR``
     - Adagrad: learning rate, FP32. Ignored by other jobs.
   * - 0x38
     - ``EPS``
     - Adagrad: epsilon, FP32. Ignored by other jobs.
   * - 0x3C
     - 
     - Reserved, ignored.

A descriptor is invalid, and completes with status INVALID and the cause bits
below without reading any array, when any check fails:

.. list-table::
   :header-rows: 1

   * - Cause bit
     - Check
   * - 0 table
     - The table number is below 1,024 (always true of the 10-bit field, kept
       for software that uses wider fields).
   * - 1 dim
     - The table's dimension is 8 to 1,024.
   * - 2 format
     - The table's format is 0 to 4, and FP32, FP16 or BF16 in a scatter-add
       or Adagrad job.
   * - 3 align
     - Table base and pitch are multiples of 4, the pitch is at least the row
       size, the index and offset bases are multiples of the index width, the
       weight base (weighted sum only) is a multiple of 4, the output base and
       stride are multiples of 4, and the stride is at least the output vector
       size. In an Adagrad job the momentum base is a multiple of 4, and the
       index and bag-number bases are multiples of the index width.
   * - 4 address
     - Bits [63:48] of every address field are zero, and base + rows x pitch
       is below 2^48. In an Adagrad job the momentum base + 4 x rows is also
       below 2^48.
   * - 5 mode
     - The output format is 0 to 2, the reserved control bits are zero, the
       operation is 0 to 2, a scatter-add job does not use max pooling, and
       an Adagrad job uses sum or weighted sum.

A valid job of zero bags reads nothing and completes with status OK. The
checks come first, so an invalid job of zero bags completes with status
INVALID.

Arrays and bags
---------------

The offset array holds ``BAGS`` + 1 entries of the index width (32 or 64
bits, unsigned). Bag *b* is formed by the indices at positions
``offsets[b]`` to ``offsets[b+1] - 1`` of the index array, so the first index
read is the one at ``offsets[0]``. The weight of the index at position *p* is
the FP32 value at ``WEIGHT_BASE`` + 4 *p*. If the offsets ever decrease, or a
bag would hold more than 2^24 indices, the job ends with status OFFSET_ERROR at
that bag. Bags before it may have been written.

An index at or beyond the table's row count is out of range. Under the zero
rule the row is not read, contributes +0.0 elements and is flagged. Under the
abort rule the job is aborted with status INDEX_ERROR.

Array addresses are computed modulo 2^48, so an array that runs past the top
of the address space continues at address 0.

The output vector of bag *b* is written at ``OUTPUT_BASE`` + *b* x
``OUTPUT_STRIDE``: dim elements of 4 bytes (FP32) or 2 bytes (FP16, BF16).
Output addresses are also computed modulo 2^48. A vector that runs past the
top continues at address 0, and its bursts are split there as at any 4 KB
boundary. The descriptor checks do not bound the last output address.

Arithmetic
----------

Results match the following definition bit for bit and do not depend on memory
timing. Every operation rounds to nearest, ties to even. Subnormal inputs and
results are kept. Every NaN result is the canonical NaN: FP32 0x7FC00000, FP16
0x7E00, BF16 0x7FC0. ``fma(a, b, c)`` is the IEEE 754 fused multiply-add with
one rounding.

Element values:

* FP32 elements are used as stored.
* FP16 and BF16 elements are widened to FP32 exactly.
* An INT8 code *q* becomes ``v = fma(q, scale, bias)`` in FP32, with the row's
  FP32 scale and bias.
* An INT4 code *q* becomes ``v = fma(q, scale, bias)`` in FP32, with the row's
  FP16 scale and bias widened exactly.
* A row that is not read (out of range under the zero rule) or whose read
  returned SLVERR or DECERR (zero rule) has every element +0.0.

Pooling over the bag's indices in index order, with *w* the FP32 weight in
weighted-sum mode and 1.0 otherwise:

* Sum, weighted sum and mean: ``acc = +0.0``, then ``acc = fma(w, v, acc)`` for
  every index.
* Mean: the sum result divided by *n*, the bag's index count including zeroed
  rows, as one correctly rounded IEEE binary32 division.
* Max: ``p = fma(w, v, -0.0)`` for every index, and the result is the IEEE
  754-2019 ``maximum`` of the values *p* in index order (a NaN operand gives
  NaN, +0 is above -0). Since max pooling does not read weights, *w* is 1.0.
* An empty bag yields +0.0 in every element, in every mode.

Output conversion: FP32 results are written as they are. FP16 and BF16 results
are rounded from the FP32 result to nearest even, with overflow to infinity and
subnormal results kept.

For a check against float64 arithmetic, the FP32 sum of *n* terms
*t_i* = *w_i* x *v_i* differs from the exact sum by at most
(*n* + 1) x 2^-24 x Σ|*t_i*| + *n* x 2^-149, the dequantized element adds
2^-24 x abs(*w* x *v*) to each term's error, and a 16-bit output adds half a unit
in its last place.

Errors and aborts
-----------------

.. list-table::
   :header-rows: 1

   * - Case
     - Zero rule
     - Abort rule
   * - Index at or beyond the row count
     - Row not read, contributes +0.0, flagged, logged
     - Job aborted, status INDEX_ERROR, logged
   * - SLVERR or DECERR on a row read
     - Row contributes +0.0, flagged, logged
     - Job aborted, status READ_ERROR, logged
   * - Decreasing offsets, or a bag over 2^24 indices
     - Job aborted, status OFFSET_ERROR, logged
     - Same
   * - SLVERR or DECERR on an offset, index or weight read
     - Job aborted, status ARRAY_ERROR, logged
     - Same
   * - Invalid descriptor
     - Completion with status INVALID, nothing read, logged
     - Same
   * - SLVERR or DECERR on an output write
     - The job continues, status WRITE_ERROR, logged
     - Same
   * - SLVERR or DECERR on a descriptor read or completion write
     - The queue halts, ``HALTED`` and ``QUEUE_HALT`` set, logged
     - Same

A row error is reported (flagged or aborting, and logged) when the row is
released in issue order. A row of a job that is already aborted at that point
is discarded without a report.

A flagged row is counted in the completion record's ``FLAGGED_ROWS`` and makes
the status OK_FLAGGED if nothing worse happens. A row that gets an error
response on any of its beats is treated as failed. When several rows share one
read through coalescing, each row applies its own job's rule.

An aborted job issues no new row read and no new output write after the abort
is taken. The only exception is a read, in a job of any kind, that already
holds a reorder-buffer entry when the abort is taken and whose request is still
waiting to issue, for example while ``arready`` is low or a cache lookup is in
progress. Such a read is issued. Its reads already issued complete and their
data is discarded. Its output writes already issued complete. Its completion
record, with the status of the first cause, is written once its reads have
drained and its issued writes have their responses, in sequence order with the
other records. The output vectors of an aborted job are undefined. A bag of the
job that has closed but whose output write has not started when the abort is
taken is not written.

The queue halts two cycles after the failing response arrives. A halted queue
requests no descriptor read and no completion record write. Those requested
before the halt (at most two descriptor reads and four record writes) are still
issued, also while they wait for ready. Jobs in the slots run to their end and
are dropped without records, and descriptors fetched but not yet started are
dropped too. A job that the halt drops counts as committed, so an abort that
finds it dropped is ignored. Records already acknowledged stay counted in
``CQ_TAIL``, and so does a record whose write was requested before the halt and
is answered without error after it. Records are counted in sequence order, so
no record behind one whose write failed is counted. Software recovers by
waiting for ``BUSY`` to fall, clearing ``RING_ENABLE`` and enabling the ring
again. Until ``RING_ENABLE`` is cleared, descriptors posted but not fetched
keep the job engine's clock running and a Q-Channel request is denied.

When several causes end one job in the same cycle, the status is the first
of INDEX_ERROR, READ_ERROR, OFFSET_ERROR, ARRAY_ERROR and ABORTED. Otherwise
the first cause seen decides. Every record with status ABORTED, INDEX_ERROR,
READ_ERROR, OFFSET_ERROR or ARRAY_ERROR also adds a job-aborted entry to the
error log.

An error response on an output write or a row write does not end the job, so
it never decides the status of an aborted job. A job that is aborted after
such a response, or gets one after its abort from a write that was already
issued, ends with the abort's status (ABORTED, INDEX_ERROR, READ_ERROR,
OFFSET_ERROR or ARRAY_ERROR), never WRITE_ERROR. The write error is logged
in either order, whenever its response arrives.

Software abort
~~~~~~~~~~~~~~

``ABORT_JOB`` names a job by sequence number *s*. The job engine takes the
abort in one cycle, and the outcome is decided in that cycle. A descriptor is
fetched once its read data has arrived, so an abort of a descriptor whose read
is in flight is held.

.. list-table::
   :header-rows: 1

   * - Job *s* in that cycle
     - Outcome
   * - Fetched and not committed
     - Taken. The job completes with status ABORTED.
   * - Posted and not fetched
     - Held, if fewer than four aborts are held. The job completes with status
       ABORTED when its turn comes, and its descriptor and arrays are not read
       (its record has ``TAG`` 0). A descriptor whose read was requested
       before the abort is taken (at most two, also while they wait for
       ``arready``) is still read, and its data is discarded.
   * - Posted and not fetched, with four aborts held
     - Rejected with ``pslverr``. Held aborts do not change. ``ABORT_STATUS``
       reads 3. An abort of a sequence number that is already held answers
       held.
   * - Committed (its record is queued or written), or not posted
     - Ignored. ``ABORT_STATUS`` reads 2 and ``ABORT_IGNORED`` is set.

A held abort takes effect when the fetch reaches its descriptor, which can
happen while further fetches wait for room. ``SQ_HEAD`` then passes the
descriptor unread and the abort no longer counts as held. A job whose
completion is queued in the same cycle as the abort is taken is committed, so
the abort is ignored. A descriptor that has been fetched but not yet checked is
aborted too and completes with status ABORTED even when it is invalid. A queue
abort always answers taken. ``ABORT_QUEUE`` takes the value of ``SQ_TAIL`` in
the cycle it is taken. Every job fetched and not committed is aborted, and
every descriptor from ``SQ_HEAD`` up to that value completes with status
ABORTED in sequence order without being read. A descriptor whose read was
requested before the queue abort is taken is still read, as for a held abort,
and its data is discarded. A doorbell written after the abort, which on APB is
always a later transfer, posts new jobs that run normally. Held aborts are
dropped when the ring is disabled.

Completion record
-----------------

A completion record is 32 bytes.

.. list-table::
   :header-rows: 1

   * - Offset
     - Field
     - Description
   * - 0x00
     - ``SEQ``
     - Sequence number of the job.
   * - 0x04
     - ``STATUS``
     - Bits [3:0] status, bits [23:16] invalid descriptor causes.
   * - 0x08
     - ``TAG``
     - The descriptor's ``TAG`` (0 when the descriptor was not read).
   * - 0x0C
     - ``FLAGGED_ROWS``
     - Rows flagged under the zero rule.
   * - 0x10
     - ``BAGS_WRITTEN``
     - Bags whose output vector was written, including bags whose write got an
       error response. For a scatter-add or Adagrad job, the job's ``BAGS``
       when the status is OK, OK_FLAGGED or WRITE_ERROR, and 0 otherwise.
       For an aborted job a bag whose vector was only partly written may or
       may not be counted.
   * - 0x14 to 0x1C
     -
     - Zero.

.. list-table::
   :header-rows: 1

   * - Status
     - Name
     - Meaning
   * - 0
     - OK
     - Every bag written.
   * - 1
     - OK_FLAGGED
     - Every bag written, with flagged rows.
   * - 2
     - ABORTED
     - Aborted by software.
   * - 3
     - INDEX_ERROR
     - Out-of-range index under the abort rule.
   * - 4
     - READ_ERROR
     - Row read error under the abort rule.
   * - 5
     - OFFSET_ERROR
     - Decreasing offsets or an oversized bag.
   * - 6
     - ARRAY_ERROR
     - Error response on an offset (Adagrad: bag-number), index or weight read.
   * - 7
     - INVALID
     - Invalid descriptor.
   * - 8
     - WRITE_ERROR
     - Error response on an output write or, in a scatter-add job, on a row
       write, in a job that was not aborted.

Error log
---------

The error log keeps the 32 oldest unread entries. An entry that arrives when
the log is full, also in the cycle of a ``LOG_POP``, is dropped and counted in
``LOG_STATUS``. Entries from
different units in one cycle are logged in an unspecified order.

.. list-table::
   :header-rows: 1

   * - Code
     - Event
     - Detail
   * - 1
     - Index out of range
     - The index
   * - 2
     - Row read error
     - The row address, or the gradient vector's address
   * - 3
     - Offset error
     - The bag number
   * - 4
     - Array read error
     - The 32-byte aligned address of the burst, once per job
   * - 5
     - Invalid descriptor
     - The cause bits
   * - 6
     - Output or row write error
     - The output address of the burst, or the row address
   * - 7
     - Job aborted
     - The status
   * - 8
     - Queue halted
     - The address of the failed transfer
   * - 9
     - Bag number out of range (Adagrad)
     - The position

Sources: 0 job engine, 1 index streamer, 2 port 0, 3 port 1, 4 output writer.
Codes 1, 3, 4 and 9 come from the index streamer, code 2 from the port that read
the row or gradient, code 6 from the output writer or, for a row write, from
the port that wrote the row, and codes 5, 7 and 8 from the job engine.

Scatter-add jobs
----------------

A scatter-add job (``CONTROL`` bit 23 set) is the backward pass of a sum,
weighted-sum or mean pooling. It reads the offset, index and weight arrays
exactly as a gather job does and forms the same bags. Instead of writing an
output vector per bag, it reads a gradient vector *g_b* per bag from
``OUTPUT_BASE`` + *b* x ``OUTPUT_STRIDE`` (dim elements in the format of
``CONTROL[19:18]``: FP32, FP16 or BF16) and adds it, scaled, into every table
row that the bag names. The table is updated in place in memory. Only FP32,
FP16 and BF16 tables can be updated, and max pooling has no scatter-add, so
either makes the descriptor invalid (cause bits 2 and 5).

Arithmetic
~~~~~~~~~~

For every index *p* of the job in index order, with row *r*, bag *b* and
coefficient *c*, every element *e* below dim becomes

``row_r[e] = narrow(fma(c, widen(g_b[e]), widen(row_r[e])))``

where ``widen`` is the exact widening of the gradient or table format to FP32,
``fma`` is the FP32 fused multiply-add of the arithmetic section, and
``narrow`` is the output conversion to the table's format (nearest even,
overflow to infinity, subnormals kept, canonical NaN). For an FP32 table
``narrow`` does nothing. The coefficient is 1.0 for sum, the FP32 weight of
index *p* for weighted sum, and for mean the FP32 quotient 1.0 / *n_b*
rounded once, where *n_b* is the bag's index count including out-of-range
indices. Every update starts from the value left by the previous update of
the same row, so the final table depends only on the arrays and the initial
table, never on memory timing or on how the block groups updates. An empty
bag changes nothing. A row named by no index is not written.

An out-of-range index under the zero rule updates nothing and is flagged and
logged as in a gather job. Under the abort rule it aborts the job with status
INDEX_ERROR.

For a check against float64 arithmetic, let *x_0* be a row element's initial
value and *t_i* = *c_i* x *g_i* its *k* terms in float64 (exact, because
*c_i* and *g_i* are FP32 values). Each update rounds once to FP32 and, for a
16-bit table, once more to the table's format, so the final element differs
from *x_0* + Σ *t_i* by at most
``(((1 + 2^-24) * (1 + u))^k - 1) * (abs(x_0) + sum(abs(t_i))) + k * (2^-149 + h)``,
where *u* is 0 for FP32, 2^-11 for FP16 and 2^-8 for BF16 tables and *h* is 0
for FP32, 2^-25 for FP16 and 2^-134 for BF16 tables, as long as no partial
result overflows.

Ports and ordering
~~~~~~~~~~~~~~~~~~

Each row belongs to one port for the whole job: row index *i* is handled by
port *i*\ [0] ^ *i*\ [1] ^ ... ^ *i*\ [63], the parity of the index value, and
read and written only over that port's row manager. A port that has at least
one in-range index of bag *b* reads *g_b* once over its own row manager, so a bag
whose indices fall on both ports has its gradient read by both. Gradient and
row reads of a scatter-add job are never looked up in the cache, never fill
it and never coalesce.

A port applies the updates of its rows in index order. A row that recurs
while it is held in the port is updated there without another read. The port
writes a row back when it needs the space for another row and at the end of
the job, so a row may be read and written more than once in one job. A row
that is being written back is not read again until its last write response
has arrived, so the next read returns the value just written. How often a row
is read and written depends on timing and is not part of the result.

Isolation and the cache
~~~~~~~~~~~~~~~~~~~~~~~

A scatter-add job runs alone. The block starts it only when no other job holds
a job slot, and starts no other job until its completion record is queued.
Descriptors behind it may be fetched and checked meanwhile. In the cycle it
starts, the cache and both coalescing windows are invalidated as by a
``CACHE_INVALIDATE`` write, so later gather jobs read the updated rows
whatever ``CACHE_ENABLE``, the way mask or the table's cacheable bit say
during or after the job. Writes to ``CACHE_CONTROL`` and ``CACHE_INVALIDATE``
during a scatter-add job take effect as usual and change none of its results.

A scatter-add job that never starts writes no row and invalidates nothing.
This is the case for an invalid descriptor, a job of zero bags, a job whose
abort is held, and a job whose abort is taken before its start. Such an
aborted job reads no array and completes with status ABORTED. The job starts
only after every job ahead of it in the ring has committed, so an abort taken
before that always comes before the start (for example while a finished job
ahead waits for room in the completion ring). An abort taken after that may
come before or after the start, so the cache and windows may or may not have
been invalidated. Only the ``COUNT_HITS`` of later jobs can show the
difference, never a result.

Updates are atomic per row against the block's own traffic only. Software
must not read or write the table, the arrays or the gradient vectors with
another agent while the job runs. The gradient vectors and the arrays must not
overlap the table's rows, because the block may read them before or after a
row write. Otherwise the table's final contents are undefined.

Errors and aborts
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Zero rule
     - Abort rule
   * - SLVERR or DECERR on a read of row *r*
     - Every index that the port applied to *r* while that read's data was
       held (the index that caused the read and those that recurred before
       the row was written back) updates nothing and is flagged. The row is
       not written. The read is logged (code 2, row address).
     - Job aborted, status READ_ERROR, logged.
   * - SLVERR or DECERR on a read of *g_b*
     - Every index of bag *b* on that port updates nothing and is flagged.
       Logged (code 2, gradient address).
     - Job aborted, status READ_ERROR, logged.
   * - SLVERR or DECERR on a row write
     - The job continues and, unless it is aborted, ends with status
       WRITE_ERROR. One log entry per row write with an error response on any
       of its bursts (code 6, row address). The row's contents in memory are
       then undefined.
     - Same.

An index affected by both a row and a gradient error is flagged once. A row
held in a port is written back only when at least one of its indices updated
it while it was held, so a row whose indices were all dropped keeps its
memory contents bit for bit, including NaN payloads that an update would have
made canonical. Every failed read adds one log entry, and since the number of
reads of a row depends on timing, so does the number of entries. If every read
of a row fails, every index of that row is flagged and the row is unchanged,
whatever the timing.

An abort of a scatter-add job, by software or by the abort rule, stops new
reads, except as in Errors and aborts, and new row writes. Rows held in the
ports are dropped without being written. Reads already issued complete and
their data is discarded. Row writes already started complete. Once the first
burst of a row has been issued (its ``awvalid`` asserted, which AXI does not
let the block withdraw), that burst and the rest of the row are written too,
even after the abort. This is the one exception to the rule that an aborted job
issues no new write, and it applies to a row split at 4 KB. The completion
record is written once neither port has a read or a write of the job
outstanding. After an aborted job every row holds the value it had after some
prefix of its own updates in index order (possibly none, possibly all of them),
never a partly written row.

An abort by the abort rule has no fixed cycle at the ports. It takes effect
no later than its error-log entry, so once an APB read has returned that
entry, no first burst of a row of the job is issued.

An error on a row or gradient read is reported (flagged or aborting, and
logged) when the read is released in the port's issue order, as in a gather
job, and a read of a job that is already aborted at that point is discarded
without a report. An error response that arrives after the abort has taken
effect is therefore never logged. For a software abort this covers every
response after the APB write to ``ABORT_JOB`` or ``ABORT_QUEUE`` has
completed, and for an abort by the abort rule every response after an APB
read has returned the log entry of the error that aborted the job. An error
response that arrives earlier may be logged or not, depending on when the
reads ahead of it in the port are released.

Completion and counters
~~~~~~~~~~~~~~~~~~~~~~~

A scatter-add job commits only after every row write of the job has its
write response. ``FLAGGED_ROWS`` counts the flagged indices, ``BAGS_WRITTEN``
is the job's bag count for the statuses OK, OK_FLAGGED and WRITE_ERROR and 0
otherwise. The job's row writes are counted in ``COUNT_ROWS_WRITTEN``, its
gradient and row reads in ``COUNT_BYTES`` and its waits for the reorder
buffers in ``COUNT_STALLS``, as the register map defines them.
Its reads are never looked up or coalesced, so they add nothing to
``COUNT_HITS`` or ``COUNT_COALESCED``. A valid scatter-add job
of zero bags reads and writes nothing and commits at the descriptor check,
like a gather job of zero bags, so it does not wait for other jobs to leave
their slots. A port has at most one row read in flight per open row (64 at
most) and one gradient read per bag in its gradient buffer, so a scatter-add
job keeps fewer reads in flight than a gather job.

The Q-Channel condition covers the row managers' write channels like every
other channel, so a request is denied while a row write is outstanding. A
reset in the middle of a scatter-add job follows the reset rules above: the
job ends without a record, row writes in flight are abandoned with the AXI
subordinates' reset, and the table's contents are undefined.

Adagrad jobs
------------

An Adagrad job (``CONTROL[24:23]`` = 2) is the row-wise Adagrad optimizer
step of training, fused into the backward pass. For every table row that the
job names it sums the gradients of the bags that read the row and applies one
row-wise Adagrad step to the row and to the row's momentum, in place in
memory. It uses the write channels, isolation and abort rules of scatter-add
jobs. Gather and scatter-add jobs are not changed by it.

Arrays and runs
~~~~~~~~~~~~~~~

The job has ``POSITIONS`` positions. Position *p* has the index at
``INDEX_BASE`` + *p* x width, the bag number at ``OFFSET_BASE`` + *p* x width
(both unsigned, of the index width) and, in weighted-sum mode, the FP32 weight
at ``WEIGHT_BASE`` + 4 *p*. Software normally sorts the positions by index, as a
training framework produces them, but the result is defined for any order.
``BAGS`` is the number of gradient vectors. Bag *b*'s gradient vector *g_b*
has dim elements at ``OUTPUT_BASE`` + *b* x ``OUTPUT_STRIDE`` in the format of
``CONTROL[19:18]`` (FP32, FP16 or BF16). Only sum and weighted-sum pooling
are allowed, and only FP32, FP16 and BF16 tables. Other choices make the
descriptor invalid (cause bits 2 and 5). Software that wants the mean passes
the weights 1 / *n_b*, rounded to FP32, in weighted-sum mode.

The momentum array holds one FP32 value per row. Row *i*'s momentum is at the
table's momentum base + 4 *i* (table descriptor words 6 and 7).

An index at or beyond the table's row count is out of range and is removed
before runs are formed. Under the zero rule it is flagged and logged (code 1)
and has no other effect. Under the abort rule the job is aborted with status
INDEX_ERROR. A run is a maximal sequence of consecutive remaining positions
with the same index. Each run is one optimizer step of its row, so a row whose
positions are not consecutive (unsorted input) gets one step per run, applied
in position order.

A position contributes unless its bag number is at or beyond ``BAGS`` or the
read of its gradient vector returns SLVERR or DECERR. A position whose index
is out of range is removed whatever its bag number, and is logged with code 1
only. A position that does not
contribute stays in its run and does not split it.

Arithmetic
~~~~~~~~~~

For a run of row *r* with contributing positions *p* in position order, bag
*b_p* and coefficient *c_p* (1.0 for sum, the position's FP32 weight for
weighted sum), with the arithmetic rules of gather jobs (FP32, nearest even,
subnormals kept, canonical NaN) and *D* the table's dimension:

#. ``G[e] = +0``, then ``G[e] = fma(c_p, widen(g_bp[e]), G[e])`` for every
   contributing position and every element *e* below *D*.
#. Lane *l* (0 to 63) computes ``q_l = +0``, then
   ``q_l = fma(G[64w + l], G[64w + l], q_l)`` for word *w* = 0, 1, ... while
   64 *w* + *l* is below *D*. Lanes with no element keep +0.
#. The lane sums are added by halves: ``q_l = q_l + q_(l+32)`` for *l* below
   32, then the same with 16, 8, 4, 2 and 1. The sum *s* is ``q_0``.
#. ``m' = m + s / D`` with two roundings (the quotient, then the sum), where
   *m* is the row's momentum as read.
#. ``d = sqrt(m') + eps`` with two roundings, and ``k = lr / d``.
#. ``row_r[e] = narrow(fma(-k, G[e], widen(row_r[e])))`` for every element,
   and the momentum becomes *m'*.

``widen`` and ``narrow`` are the exact widening and the output conversion of
scatter-add jobs. ``-k`` is *k* with its sign bit inverted. The square root is
the IEEE 754 correctly rounded square root (the square root of -0 is -0, of a
value below zero NaN). A run with no contributing position runs no step and
leaves its row and its momentum unchanged, bit for bit. So does a failed run
(below). The final table and momentum array depend only on the arrays, the
table and the momentum array, never on memory timing.

For a check against float64 arithmetic, verification uses the bound that the
verification plan derives from these operations.

Ports and ordering
~~~~~~~~~~~~~~~~~~

A run is handled by the port of its row, given by the parity of the index as
in scatter-add jobs. For each run the port reads the row's momentum (one
beat), the row and, for every contributing position whose bag number is below
``BAGS``, the gradient vector *g_b* (one read per position, even when
positions share a bag). It then writes the row and, after it, the momentum
(one beat with a 4-byte strobe). The row's write bursts are split at 4 KB,
and the first is issued only when the row's new value is complete.

A run issues its momentum read, then its row read, then the gradient reads
of its positions in position order. A run that fails or has no contributing
position writes nothing and ends without waiting for any write response. A run
of a row whose previous run is still being written waits until both writes of
that run have their last response, and then reads the row and the momentum
again. Positions of one run are never merged with another run of the
same row, even when the two runs follow each other in the port (a row *r*
whose runs are separated by a run of a row on the other port). Reads and writes
of a run are never looked up in the cache and never coalesce.

Errors
~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Zero rule
     - Abort rule
   * - Index at or beyond the row count
     - Removed before runs are formed, flagged, logged (code 1, the index)
     - Job aborted, status INDEX_ERROR, logged
   * - Bag number at or beyond ``BAGS``
     - The position does not contribute, no gradient read, flagged, logged
       (code 9, the position)
     - Job aborted, status INDEX_ERROR, logged
   * - SLVERR or DECERR on a gradient read
     - The position does not contribute, flagged, logged (code 2, gradient
       address)
     - Job aborted, status READ_ERROR, logged
   * - SLVERR or DECERR on the row read or the momentum read of a run
     - The run fails: its row and momentum are not written, every position of
       the run is flagged, logged (code 2, the row address or the momentum
       address)
     - Job aborted, status READ_ERROR, logged
   * - SLVERR or DECERR on a row write or a momentum write
     - The job continues and, unless it is aborted, ends with status
       WRITE_ERROR. One log entry per write with an error response on any of
       its bursts (code 6, the row address or the momentum address). The
       bytes written are then undefined.
     - Same

A position is flagged at most once, whatever the number of its causes, and
every flagged position counts in ``FLAGGED_ROWS``. The gradient reads of a run
whose row or momentum read fails are still issued, and each of them that
returns an error is logged. The momentum write of a run is issued after the
last burst of its row write. Read errors are reported
when the read is released in the port's issue order, as in scatter-add jobs,
and a read of a job that is already aborted at that point is discarded
without a report.

An abort of an Adagrad job, by software or by the abort rule, stops new reads,
except as in Errors and aborts, and new row writes, and drops the runs held in
the ports. Reads already issued
complete and their data is discarded. Once the first burst of a run's row
write has been issued, the rest of the row and the momentum write are issued
and completed too, even after the abort. After an aborted job, each row and
its momentum hold the values after the same prefix of the row's runs in
position order (possibly none, possibly all of them), never a partly written
row and never a row without its momentum.

Isolation, completion and counters
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An Adagrad job runs alone and invalidates the cache and both coalescing
windows in the cycle it starts, exactly as a scatter-add job does, and the
rules for a job that never starts are the same. A valid Adagrad job of zero
positions reads and writes nothing and commits at the descriptor check. A job
with ``BAGS`` = 0 is valid, and every position of it is flagged (or aborts
the job under the abort rule).

The job commits only after every row and momentum write has its response.
``BAGS_WRITTEN`` follows the scatter-add rule. ``COUNT_ROWS_WRITTEN`` counts
one per run written, once the last response of both its row write and its
momentum write has arrived. ``COUNT_BYTES`` counts every R beat of the job's
momentum, row and gradient reads on the row managers, and
``COUNT_STALLS`` counts the cycles in which a port had a momentum, row or
gradient read to allocate that its reorder buffer did not take. Nothing is
added to ``COUNT_HITS`` or ``COUNT_COALESCED``. The Q-Channel condition
covers the momentum writes like every other write.

Ordering between requests
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - Two runs of one row
     - Applied in position order by the row's port. The second reads the row
       and the momentum only after the last responses of the first's writes.
   * - The momentum words of two rows in one beat, on one port or on both
     - Each write's strobe covers its own 4 bytes, so the order of the writes
       is free. A read of the beat may see the other word in any state, and
       those bytes are not used.
   * - The row write and the momentum write of one run
     - The row is written first, and the two may be outstanding together.
       Both complete, even across an abort, once the row's first burst is
       issued.
   * - Momentum array, table rows, gradient vectors and arrays overlapping
     - Undefined. Software must keep them apart.

Hot-row cache and coalescing
----------------------------

The hot-row cache and the coalescing windows never change a result: every
output and completion record is the same with the cache enabled or disabled
and with any way mask. They change only the counters and the memory traffic.
This holds as long as memory does not change under a job, and an error
response counts as part of the memory contents. A line is filled only by a
read without error, so a row that failed is read from memory again the next
time, and gets the same result only if memory answers it the same way. A
follower takes its leader's data and error. Software that writes a table's
rows in memory must write ``CACHE_INVALIDATE`` afterwards and before
posting a job that reads them, whether the cache is enabled or not, because the
coalescing windows can also hold a row in flight. Rows allocated after the
invalidate is taken use no data fetched before it.

The cache serves only tables with the cacheable bit set and only while
``CACHE_ENABLE`` is 1. A write to ``WAY_ENABLE`` that changes the mask starts
a way change. ``WAY_CHANGE_BUSY`` is high until the ways being turned off have
no pending fill and are invalid, and for at least one cycle when ways are only
turned on. The ``WAY_CHANGE`` interrupt is set when it ends. A write of the
mask already in force starts nothing and sets no interrupt. A way that is
turned on again starts invalid. A write that changes ``WAY_ENABLE`` while busy
completes with ``pslverr`` and changes nothing, ``CACHE_ENABLE`` included. A
write that keeps the mask in force is accepted while busy, and
``CACHE_INVALIDATE`` is accepted during a way change.

Power
-----

With ``CLOCK_GATING`` set (its reset value), the clock of a unit with no work
is stopped 16 cycles after its last busy cycle and restarted in the cycle that
work arrives. Lane groups and memories are enabled only when used, and the
update table and row writer of each port are clocked only while a
scatter-add job holds a slot or they have work left from one. Gating
never changes a result, a register value or a cycle of the port protocols.
Writing 0 to ``CLOCK_GATING`` keeps every unit clock running, for debug.

``POWER_STATUS`` bits [13:8] show the unit clock enables of the last cycle,
one bit per unit:

.. list-table::
   :header-rows: 1

   * - Bit
     - Unit
   * - 8
     - Job engine (the control manager also runs while any of bits 8, 9 and
       12 is set)
   * - 9
     - Index streamer
   * - 10
     - Port 0
   * - 11
     - Port 1
   * - 12
     - Output writer
   * - 13
     - Hot-row cache

An idle block with ``CLOCK_GATING`` set reads 0 in bits [13:8] once 16 cycles
have passed since its last work, and an APB access does not wake a unit by
itself. A unit's work includes every AXI transaction it has outstanding, and
a port's bit stays 1 while the port has a row read or a row write outstanding.
In the Stopped state of the Q-Channel every unit clock enable is held at 1,
because the power controller outside the block stops ``clk``, and the bits
cannot be read then.

Ordering between requests
-------------------------

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - Abort and the completion of the same job
     - Decided in the cycle the abort is taken, as in the abort table.
   * - Queue abort and a doorbell
     - The doorbell is after the abort.
   * - APB write of a table descriptor and a job's snapshot of it
     - Each 32-bit word is seen old or new. Software must avoid it.
   * - Invalidate or way change and lookups or fills in flight
     - Rows allocated after the invalidate use no older data. Results never
       depend on the order.
   * - Completion ring full
     - The record waits in its slot. Fetching stops when every slot holds a
       job that waits for room.
   * - APB access while Stopped
     - ``pready`` stays low until the block runs again.
   * - Two bags written to overlapping output bytes (possible only across
       jobs)
     - The order is free.
   * - Memory written by another agent during a job
     - Rows and arrays may be read at any time between the doorbell and the
       completion. Results are then undefined.
   * - Two indices of one row in a scatter-add job
     - Applied in index order by the row's port. The second joins the row while
       it is held, or waits for the row's write-back to be answered and reads
       it again.
   * - A row's write-back and a later index of the same row
     - The row is not read until the write-back's last response, then read
       again with the written value.
   * - Row writes of different rows, and the reads and writes of the two
       ports
     - The order is free. Each row's own rule above still holds.
   * - Two rows in one beat, on one port or on both
     - Each row's write strobes cover only its own bytes, so the order of the
       writes is free. A read of the beat may see the other row in any state,
       and those bytes are not used.
   * - A scatter-add job and a gather job on the same table
     - They never overlap. The gather job sees the table before or after the
       whole scatter-add job, in ring order.
