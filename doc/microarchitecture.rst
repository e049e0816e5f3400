Samburu-NVMe microarchitecture
==============================

The block is built from thirteen units on one clock. A doorbell reaches ``smb_qctx``,
``smb_arb`` picks a queue, ``smb_fetch`` reads its SQEs, and ``smb_ctag`` admits each
command, sends its descriptor through ``smb_be`` and joins the events that end it.
Write data comes in through ``smb_h2d`` and Read data goes out through ``smb_d2h``,
both walking their PRPs in ``smb_dptr`` and checking tuples in ``smb_pi``.
``smb_cq`` posts CQEs and messages, ``smb_hif`` shares the host port, and
``smb_err`` runs the enable and quiesce sequence and the error log. This document
describes what each unit holds and where its limits lie. What you see at the ports
of ``smb_top`` is in the interface specification, and this document repeats none of
it.

Every RAM goes through ``smb_ram_1r1w``, a 1R1W wrapper with a read latency of one
cycle, in which a read of a word written in the same cycle returns the old word.
Synthesis maps each array over 4,096 bits to ASAP7 register-file macros. RAM
contents are never reset or swept. Each context RAM stores parity, and valid or
written bits in flops decide which entries are checked.

Every unit obeys the same quiesce rule. While ``qsc_stop`` is high it starts no new
bus transaction, finishes any write burst whose address was accepted, takes and drops
returning read data and responses, and raises ``idle`` once nothing is outstanding.
``qsc_clear`` then returns its control state to the post-reset value. Each unit
reports errors to ``smb_err`` as at most one event per cycle.

smb_regs
--------

``smb_regs`` holds the BAR0 registers, the doorbell decode, the MSI-X table and PBA,
and the firmware APB port with the mailbox, the queue operation, move, completion and
Abort request registers.

.. list-table:: Memories of ``smb_regs``
   :header-rows: 1

   * - Memory
     - Size
     - Use
   * - MSI-X table
     - 128 x 96 bits
     - Message address and data. Mask bits and the PBA are flops.
   * - Mailbox
     - 16 x 522 bits
     - Tag and SQE of each admin command
   * - Move-done FIFO
     - 16 x 21 bits, flops
     - Results of firmware moves

A doorbell beat gives one ``db_valid`` pulse two or more cycles after its write
handshake. A table write is a read-modify-write, and its beat waits in a one-beat
stage until ``smb_cq`` is not reading the table, so table beats are taken at most
one every two cycles. ``smb_cq`` has priority on the table read port and gets its
data the cycle after its read enable. A mailbox entry becomes visible to firmware two
cycles after ``mbx_valid``, which has no ready because the admin in-flight limit
keeps the mailbox from overflowing.

smb_qctx
--------

``smb_qctx`` holds the context of the admin and 128 I/O queue pairs, checks doorbell
values, keeps the per-queue "has work" vector for the arbiter, and reserves CQ entries
and tags for each fetch. The admin pair and every pointer that must be seen every
cycle (tail, fetch head, reported SQ head, CQ head, posted and reserved counts) are in
flops. The unit has about 20,800 flops, most of them these pointers, so it
synthesizes to about 98,000 cells and is placed and routed at reduced size.

.. list-table:: Memories of ``smb_qctx``
   :header-rows: 1

   * - Memory
     - Size
     - Use
   * - Queue sizes
     - 256 x 15 bits
     - SQ and CQ sizes with parity, read by the doorbell check
   * - SQ context
     - 128 x 67 bits
     - SQ base and size with parity, read by the pick pipeline
   * - Reported SQ head
     - 128 x 15 bits
     - Read by ``smb_cq`` for each CQE
   * - CQ context
     - 128 x 75 bits
     - CQ base, size, vector and interrupt enable with parity

A doorbell is registered as it arrives, and in that cycle its queue number is decoded
to a one-hot row and its CQ head is read, with the head that the doorbell two ahead
writes in that cycle. It then passes two stages. The first reads the queue size and
the posted count and computes the head advance, and the second checks it and applies
it. The posted count is read with the post of that cycle
already added, so the check compares two registers. When two head doorbells of one
CQ follow each other, the second takes its advance and its posted count from the
first through a bypass, so no doorbell is checked against a stale head. A CQE post
is counted one cycle after ``cq_post_valid``, which no doorbell can depend on,
because the host sees the entry much later.

A pick passes a context read of one or two cycles. The SQ pointers and binding are
read in the cycle after the pick through a one-hot row, and the free count of the
bound CQ in the next cycle in the same way. The fetch count is the smallest of the
pick's burst, the entries up to the tail without wrapping, the entries left before
the next 4 KiB host boundary, the free unreserved entries of the bound CQ, and the
tags available to the class. A count of zero cancels the pick. When the CQ was the
reason, the SQ is marked blocked until a head doorbell or a returned reservation
gives that CQ room. Otherwise the fetch request, with its CQ and tag reservations,
leaves in the next cycle. The fetch head, the mask release and the block are written
one cycle after that, together, and "has work" is recomputed against the tail of
that cycle. A wake-up in either of the two cycles wins over the block.

The tag and mailbox counts of ``smb_ctag`` are registered, less the fetch request of
that cycle, and the request of the next cycle is taken off in the sizing stage. The
counts are kept as at least 16, below 0, or the low four bits, so the sizing stage
only subtracts four bits. Tags and mailbox entries that return are seen one cycle
late, which only sizes a fetch smaller.

CQ room returns one cycle late, from dropped SQEs and from head doorbells, together
with the wake-up of the SQs bound to that CQ. The mailbox room of the admin SQ is
registered before it enters the eligible vector. The quiesce clear and the admin
queue load take effect one cycle after they arrive, because each reaches thousands of
flops. Fetching is stopped during the clear, and the admin registers are static while
the controller is enabled. Context parity is worked out when a queue operation is
accepted, ahead of the RAM writes.

A queue deletion marks the SQ deleting and waits seven cycles before it samples the
in-flight count and the mask, so that picks already in the arbiter and reservations
not yet counted by ``smb_ctag`` have settled, and frees the SQ in the next cycle. A
context parity error halts fetching until the queues are cleared.

smb_arb
-------

``smb_arb`` picks one SQ per cycle. The first level splits the 128 I/O queues into 8
groups of 16, with a round-robin pointer per group and class. The second level picks
among the 32 group candidates by class, and the admin SQ is taken ahead of all of
them. Weighted round robin keeps a count of picks left per class, loaded with the
weight plus one and reloaded for every class when no class that has work has picks
left.

The eight fetch slots are counted as one pool. An urgent-class pick needs one free
slot and every other pick needs two, so at most seven non-urgent reads are
outstanding. Separate urgent and normal pools would drift, because an urgent request
lands in a normal slot when slot 7 is busy and a normal request falls back to slot 7,
so the slot a token returns from does not tell its pool. After a pick the same SQ is
not picked again until the drop of its eligible bit is visible through the pipeline.
Each stage masks the pick of the previous cycle, which is kept decoded in flops as a
group one-hot and a member one-hot beside the queue number.

smb_fetch
---------

``smb_fetch`` issues one read per fetch request and reassembles the returning SQEs.

.. list-table:: Memories of ``smb_fetch``
   :header-rows: 1

   * - Memory
     - Size
     - Use
   * - Reassembly buffer
     - 64 x 512 bits
     - 8 slots of 8 entries, one SQE per beat

Each slot moves through free, address, waiting, ready and drop states. Reads of one
queue may complete out of order, so a later read of a queue waits for the earlier one
before its entries are released, and a dropped read waits in the same way. Entries of
urgent-class slots are released first. A slot returns to the pool when its last entry
is released or dropped.

Each slot keeps the deletion bit of its SQ in a flop, so a deletion reaches the slots
one cycle after ``sq_deleting`` rises, and an SQE released in that cycle is admitted.
A quiesce gates the address and release picks after the round robin, because it
stops every slot alike.

smb_ctag
--------

``smb_ctag`` holds the tag pool and the command context, runs the admission checks,
builds the transfer records of the data units, keeps the CID table for Abort, keeps
the per-SQ in-flight counts, and joins the events of each command.

.. list-table:: Memories of ``smb_ctag``
   :header-rows: 1

   * - Memory
     - Size
     - Use
   * - Command context
     - 1,024 x 392 bits
     - SQE fields and namespace format per tag, read to build transfer records
   * - Free tag FIFO
     - 1,024 x 10 bits
     - Freed tags, used once the fresh-tag counter has run out
   * - Tag owner
     - 1,024 x 8 bits
     - SQ of each tag, for the in-flight counts
   * - CID table
     - 4 ways of 512 x 34 bits
     - (SQID, CID) and tag, plus 8 overflow entries in flops
   * - CID location
     - 1,024 x 16 bits
     - Where each tag sits in the CID table, for removal
   * - Join information
     - 1,024 x 43 bits
     - SQID, CQID, CID and admission status
   * - Event status
     - 3 x 1,024 x 11 bits
     - Back-end, host-to-device and device-to-host status per tag
   * - Firmware completion
     - 1,024 x 43 bits
     - Status and dword 0 from firmware

Admission takes one SQE per cycle through two stages. The first runs the checks that
need no sums (opcode, FUSE, NSID), and the second runs the range, length, pointer and
protection checks. Tags come from a fresh counter after reset and after a clear, and
from the free FIFO after that, so no RAM needs initializing.

The join accepts a back-end completion, a host-to-device done, a device-to-host done,
a firmware completion and an admission error in the same cycle, for different tags.
Each event writes its status RAM and sets the tag's bit in a pending vector of 1,024
bits. Completions are picked from that vector round robin over 32 groups of 32 tags.

Transfer records are built from the context RAM and leave through a 4-entry output
FIFO per direction, with the urgent lane ahead of firmware moves and both ahead of
the normal lane. Up to four records already built can therefore leave ahead of a
newer urgent one. A Write enters the host-to-device queue only once its command
descriptor has been taken.

The in-flight count of an SQ drops one cycle after ``tag_free_valid``, once the owner
RAM has been read, and ``tag_avail`` rises one cycle after that. An Abort lookup reads
the CID table in three cycles. A found answer for a command whose completion has not
been picked comes with a one-cycle ``stop_valid`` pulse carrying the tag, which goes
to ``smb_h2d`` and ``smb_err``. The join samples ``sq_deleting`` when it picks a
completion, and the pick decides the final status. When a parity event and another
event arise in the same cycle, the parity event is kept.

smb_dptr
--------

``smb_dptr`` walks PRPs and emits page requests. It has one walker per host-to-device
stream (8) and one per device-to-host context (4), and each group has its own picker
that sends at most one page per cycle.

.. list-table:: Memories of ``smb_dptr``
   :header-rows: 1

   * - Memory
     - Size
     - Use
   * - Host-to-device list lines
     - 16 x 512 bits
     - Two prefetched list lines per walker
   * - Device-to-host list lines
     - 8 x 512 bits, flops
     - Two prefetched list lines per walker

A walker is picked only when its previous page has left the unit, and the room bit of
its data unit is sampled at the pick, two cycles before ``pg_valid``. A room bit that
is registered and falls in the cycle after a page is taken is therefore safe. One
walker gets at most one page every three cycles. ``walk_ready`` is low while the
walker has a walk running, a page inside the unit or a list read outstanding, so a
walker can stay busy after an error page until its prefetched reads return. An SGL
walk ends at once with one error page, as a guard behind the admission check.

smb_h2d
-------

``smb_h2d`` runs eight streams, each with its own read ID and a 64-entry segment of
the staging SRAM, and one drain that writes committed beats to buffer DRAM.

.. list-table:: Memories of ``smb_h2d``
   :header-rows: 1

   * - Memory
     - Size
     - Use
   * - Staging SRAM
     - 512 x 512 bits
     - Stream s owns entries 64s to 64s + 63
   * - Tuple buffer
     - 256 x 64 bits
     - Generated tuples waiting for their metadata block

A stream holds up to four commands that are not yet done (32 command places in all),
and takes a new command only once the previous command's last page has committed and
its beats in flight have returned. Urgent records take the highest free stream and
normal records the lowest. A record first reserves its credit, then starts its walk.
The room bit ``pg_room`` of a stream is high while it has fewer than four pages not
yet committed, and stays low after a failure until the walk's last page has arrived.

Incoming beats are rotated from host to command alignment, with a carry register per
stream for the partial last beat of a page. A stream keeps a write pointer, a
committed boundary and a read pointer. On rollback the write pointer reloads from the
boundary in one cycle, and reads whose beats will be dropped stay counted against the
eight outstanding reads and the staging room. The drain serves committed beats of
all streams, one beat per cycle, in bursts of up to 16 beats.

A deletion sweep visits one command place per cycle, so a command of a deleting SQ is
marked failed within 32 cycles. A stop from ``smb_ctag`` marks the place of its tag
failed in the same way, unless the place is a move, has already failed, or is
offering or loading its data-done. ``crd_free_valid`` and ``done_valid`` follow one
cycle after the data-done handshake.

smb_d2h
-------

``smb_d2h`` runs four contexts, each reading its command's slot from buffer DRAM in
command order ahead of the page requests, checking the tuples, rotating the beats to
host alignment and writing one host burst per page piece.

.. list-table:: Memories of ``smb_d2h``
   :header-rows: 1

   * - Memory
     - Size
     - Use
   * - Read-ahead ring
     - 512 x 512 bits
     - 128 beats per context
   * - Metadata buffer
     - 128 x 512 bits
     - 32 beats per context, the whole metadata of a 128 KiB command

A host write address is issued only once every DRAM beat of its page is in the ring.
A beat shared by two pages stays in the ring until the second page has read it. A
context takes its next record as soon as the previous command's last burst has left
the ring and its DRAM reads are back. The finished command then waits in a per-context
FIFO of 8 commands for its write responses.

smb_pi
------

``smb_pi`` computes the CRC-16 guard of one 512-bit beat per cycle as a parity tree
per guard bit, seeded with the running guard. It generates the tuple at the end of
each sector or checks the stored one against the guard, the masked application tag and
the reference tag. One instance generates tuples for the streams of ``smb_h2d`` and
one checks tuples for the contexts of ``smb_d2h``. Its outputs are registered, the
running guard holds between beats, and the error bits and tuple are valid only with
the sector's last beat.

smb_cq
------

``smb_cq`` takes one completion at a time, reads the SQ head and CQ context (one cycle
each), builds the CQE from tail and phase flops per CQ, and writes it. A completion
that finds its CQ full is held and reads its CQ context again every cycle, so the
fullness check sees a head at most one cycle old. The CQE is posted and its tag freed
once its write address has been issued. Write responses are matched in issue order
through a 16-entry FIFO.

Messages come from two sources that take turns, so that a steady stream of CQEs
cannot hold back a PBA or coalescing message. One is a queue of per-CQE messages of
vectors that do not coalesce. The other picks vectors that are pending, due and
unmasked, from a registered eligible set. The coalescing tick is a parameter
(``COAL_TICK``, default 40,000 cycles).

Completions pass through this single path, not through per-CQ pending lists, so a
held completion would stop every CQ. The CQ entry reservation made at fetch keeps it
from being held.

smb_be
------

``smb_be`` sends descriptors in the order quiesce, abort SQ, abort tag, data done,
command, and passes back-end completions to ``smb_ctag``. Each cycle it offers its
ready to one source, chosen in the cycle before as the first waiting source in that
order, so no ready depends on a valid of the same cycle. A source is offered only
while the skid register behind the output register will be empty, so a taken
descriptor always finds room and the stream keeps one descriptor per cycle. While
``qsc_stop`` is high every request is taken and dropped, one source per cycle, and a
descriptor still in the skid register is dropped unless it is the quiesce.

It keeps two 32-bit credit counters. The consumed count grows by one at each drained
block and is reset only by ``rst_n``. The charged count is the consumed count plus
the reserved blocks. A granted reservation and a returned reservation reach it one
cycle late as one registered difference, and ``qsc_clear`` sets it to the consumed
count. A reservation is granted when the limit minus the charged count, taken as a
signed 32-bit number, covers it. The grant is worked out in the cycle before from the
held request, so the headroom lags the charged count by three cycles and no grant is
made in the three cycles after another one. Returned blocks and limit updates that
arrive late only delay a grant.

smb_err
-------

``smb_err`` runs the enable, quiesce and shutdown sequence, sets CSTS.CFS on a fatal
event, keeps the error log and sweeps the command timeouts.

.. list-table:: Memories of ``smb_err``
   :header-rows: 1

   * - Memory
     - Size
     - Use
   * - Issue time
     - 1,024 x 32 bits
     - Cycle at which each tag's command descriptor was taken
   * - Error log
     - 32 x 64 bits, flops
     - Entries waiting for firmware

The sequence moves through load, ready, drain, descriptor, wait for the quiesce
completion, clear and finish. Each of the nine event sources and the timeout sweep has
a one-entry stage, and these stages and the lost-event record are picked round robin
into the log. A source whose stage is still full when its next event comes loses that
event, and the loss is counted into the lost-event record. The count saturates,
because a wrap to zero would also drop its own record.

The sweep reads one issue time per interval and does not read the next until the log
entry of the previous timeout has left, so no timeout is lost. A tag issued or freed
while it is being read is skipped for that round. Abort-tag requests from timeouts
and from Abort stops wait in a pending bit per tag (1,024 flops) and are picked one at
a time, round robin over 32 groups of 32 tags. A stop that arrives before the tag's
command descriptor has been taken waits until it is, and a pending bit is cleared
when its tag is freed.

smb_hif
-------

``smb_hif`` shares ``m_axi`` among its clients. Three read clients (fetch, list and
streams) are granted with an urgent fetch read first and the others round robin,
under the token bucket. The bucket is an 18-bit signed balance. Two write clients
(device-to-host data and CQ) are granted round robin on the address channel, and a
small FIFO of granted clients keeps the data beats in address order. Read data and
write responses are registered once and routed by ID. ``idle`` is high when no read
and no write is outstanding.
