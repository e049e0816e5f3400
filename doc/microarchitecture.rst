Samburu-NVMe microarchitecture
==============================

The block is built from fourteen units on one clock. A doorbell reaches ``smb_qctx``,
``smb_arb`` picks a queue, ``smb_fetch`` reads its SQEs, and ``smb_ctag`` admits each
command, sends its descriptor through ``smb_be`` and joins the events that end it.
Write data comes in through ``smb_h2d`` and Read data goes out through ``smb_d2h``,
both walking their PRPs in ``smb_dptr`` and checking tuples in ``smb_pi``.
``smb_copy`` carries out Copy commands between two back-end steps,
``smb_cq`` posts CQEs and messages, ``smb_hif`` shares the host port and buffer DRAM, and
``smb_err`` runs the enable and quiesce sequence and the error log. This document
describes what each unit holds and where its limits lie. What you see at the ports
of ``smb_top`` is in the interface specification, and this document repeats none of
it.

Every RAM goes through ``smb_ram_1r1w``, a 1R1W wrapper with a read latency of one
cycle, in which a read of a word written in the same cycle returns the old word.
Synthesis maps each array over 4,096 bits to ASAP7 register-file macros. RAM
contents are never reset or swept. Each context RAM stores parity, and valid or
written bits in flops decide which entries are checked.

Small queues are register FIFOs (``smb_fifo``). A FIFO whose depth is not a power of
two reads its last entry for the spare codes of its read pointer, so that no read can
pass the end of the array. The pointer never holds those codes.

Every unit obeys the same quiesce rule. While ``qsc_stop`` is high it starts no new
bus transaction, finishes any write burst whose address was accepted, takes and drops
returning read data and responses, and raises ``idle`` once nothing is outstanding.
``qsc_clear`` then returns its control state to the post-reset value. Each unit
reports errors to ``smb_err`` as at most one event per cycle.

smb_regs
--------

``smb_regs`` holds the BAR0 registers, the doorbell decode, the MSI-X table and PBA,
and the firmware APB port with the mailbox, the queue operation, move, completion and
Abort request registers. The APB port (``smb_regs_apb``) decodes each transfer,
registers its read data and keeps the interrupt causes and the quiesce record. Its
register groups each sit in a module of their own with their read-back:
``smb_regs_mbx`` (mailbox), ``smb_regs_qop`` (queue operations), ``smb_regs_cfg``
(namespace table and settings) and ``smb_regs_req`` (moves, completions and Abort
requests).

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
keeps the mailbox from overflowing. Each pop is passed to ``smb_ctag`` as
``mbx_pop_valid`` with the tag of the entry removed, one cycle after the APB access,
so that an Asynchronous Event Request can leave the admin count. The APB wait for a
request write is registered from the request state of the next cycle, so
``s_apb_pready`` depends on no port and still drops exactly while the previous request
of that kind is pending.

``smb_regs_cfg`` keeps each namespace format word as written (bits 14:0) and, in the
same write, stores the flattened entry that ``smb_ctag`` reads, so admission never
decodes the format. The entry is formed as follows.

.. list-table:: Flattened namespace entry
   :header-rows: 1

   * - Field
     - PI type 1 to 3
     - PI type 0
   * - ``SMB_NS_VALID``
     - Valid bit, PI format not 3 and STS within the range of the format
     - Valid bit and metadata size not 3
   * - ``SMB_NS_META``
     - 1
     - Metadata size not 0
   * - ``SMB_NS_TUPLE16``
     - PI format 32b or 64b Guard
     - Metadata size 2 (16 bytes)
   * - ``SMB_NS_PIF``, ``SMB_NS_STS``
     - As written
     - 0
   * - ``SMB_NS_ZONED``, ``SMB_NS_ZSZE``, ``SMB_NS_ZDES``
     - Zone word as written
     - Zone word as written

The zone word (+0xC) is held in flops of its own and is written apart from the format
word, so it never changes ``SMB_NS_VALID``. Its three fields (ZONED, ZSZE and ZDES)
reset to 0 and read back in place, and every other bit of the word reads 0. ZASL is
stored as written and reaches ``smb_ctag`` as ``zasl``, which treats values of 5 and
above as 0. ``zoned_set`` is decoded from the CC register in ``smb_regs_bar`` and is
high while CC.CSS is 110b. Because CSS changes only while CC.EN is 0, the flag holds
while commands are admitted.

Because a metadata size of 1 is bit 2 alone, a format word written for the 8-byte
metadata bit of earlier releases keeps its meaning. The metadata base register holds
bits 39:12 only.

The firmware port watches ``qsc_stop`` and acts in the first cycle it is high. The
mailbox pointers are set equal, which drops every entry, and the count dropped is
written to QSC_DROP together with the queue operation, move and Abort flags. A request
not yet taken by its unit is withdrawn. A queue operation already taken by
``smb_qctx`` still ends with a done pulse, which is swallowed, and QOP_CMD is not
accepted until it has come. A count of moves taken and not yet reported decides the
move flag, and move results that arrive later are dropped. From that cycle until
``qsc_clear`` every firmware completion, move, queue operation and Abort request
written is ignored. Because ``smb_ctag`` reacts to the quiesce one cycle late, an admin
command can still reach the mailbox after the first cycle. The mailbox takes no entry
from the first cycle until ``qsc_clear``, and every command that arrives in that time
is added to the QSC_DROP count.

.. list-table:: Quiesce handling in ``smb_regs``
   :header-rows: 1

   * - State at the start
     - Action
     - QSC_DROP
   * - Admin commands in the mailbox, or arriving while the quiesce runs
     - Mailbox emptied, arrivals dropped
     - Count in [4:0]
   * - Queue operation waiting or running
     - Status 6, done set, busy cleared
     - [8]
   * - Move waiting, running, or with an unread result
     - Request withdrawn, results discarded
     - [9]
   * - Abort request waiting or being looked up
     - Request withdrawn, the answer is never given
     - [10]
   * - Firmware completion waiting
     - Withdrawn
     - Not recorded

smb_qctx
--------

``smb_qctx`` holds the context of the admin and 128 I/O queue pairs, checks doorbell
values, keeps the per-queue "has work" vector for the arbiter, and reserves CQ entries
and tags for each fetch. The admin pair and every pointer that must be seen every
cycle (tail, fetch head, reported SQ head, CQ head, posted and reserved counts) are in
flops. The unit has about 20,800 flops, most of them these pointers, so it
synthesizes to about 98,000 cells and is placed and routed at full size.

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

.. list-table:: Modules of ``smb_qctx``
   :header-rows: 1

   * - Module
     - Contents
   * - ``smb_qctx_sq``
     - SQ pointers and flags, the write-back of a pick, the reported SQ head and
       its memory, the eligible vector
   * - ``smb_qctx_doorbell``
     - The doorbell stages, the queue sizes and the count of posted CQEs
   * - ``smb_qctx_cq``
     - CQ heads, posted and free counts, the CQ context and its read port,
       returned CQ room, and the admin CQ entries of Asynchronous Event Requests
   * - ``smb_qctx_pick``
     - The pick pipeline, the SQ context and the tag counts
   * - ``smb_qctx_qop``
     - Queue operations, SQ deletion and the context parity
   * - ``smb_qctx_event``
     - The merge of the error-log sources

``smb_qctx`` itself keeps the admin pair, the quiesce clear and admin load one cycle
late, the urgent-class flag, the halt after a context parity error, and the run flop
that gates the readies in reset. It wires the
modules by name and reads the free count of a picked SQ's CQ for the pick pipeline.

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

The per-queue flags are vectors of 129 bits. A queue number above 128 reads the bit of
queue 128, so no index passes the end of its vector. Each such read either takes a
number that cannot exceed 128 or is qualified by the range check of its number.

Every output of ``smb_qctx`` is driven from a register, so no input port reaches an
output in the same cycle. ``qop_ready`` is gated by a run flop that is cleared in
reset and set in the first cycle after it, so it stays low from the second cycle of a
reset through the first cycle after it.

An admin CQ entry for an Asynchronous Event Request is reserved in two steps. A
registered copy of ``aer_rsv_valid`` takes the admin SQ out of the eligible vector
from the cycle after the request rises. A settle count starts in the request's first
cycle, and once it reaches eight, with ``qsc_stop`` low, a free admin CQ entry and no
fetch request for the admin CQ in that cycle, the entry is taken off the free count.
``aer_rsv_grant`` pulses from a register in the next cycle, while ``smb_ctag`` still
holds its request, because it drops the request only after a grant or one cycle after
``qsc_stop`` rises. An admin pick offered in the request's first cycle reaches the
arbiter's output three cycles later and its fetch request three cycles after that,
two cycles before the settle can end, so no pick in flight can reserve the same entry.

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

The top of ``smb_ctag`` wires the submodules below together and holds the command
descriptor FIFO, the four transfer lanes and the event report.

.. list-table:: Submodules of ``smb_ctag``
   :header-rows: 1

   * - Module
     - Contents
   * - ``smb_ctag_admit``
     - The two admission stages and their checks
   * - ``smb_ctag_pool``
     - Tag pool, tag owners and per-SQ in-flight counts
   * - ``smb_ctag_tagq``
     - Tag FIFO of one transfer lane, in RAM
   * - ``smb_ctag_xfer``
     - Command context and the transfer records with their output FIFOs
   * - ``smb_ctag_move``
     - Firmware move FIFOs and the move-done FIFOs of both directions
   * - ``smb_ctag_join``
     - Event join, completion pick and the Asynchronous Event Request holding FIFO
   * - ``smb_ctag_cid``
     - CID table and the Abort lookup
   * - ``smb_ctag_stop``
     - Stop merge, repeated stops, the removal of stopped Reads from the
       device-to-host queue and the output registers of both transfer queues
   * - ``smb_ctag_stage``
     - Output register of one valid/ready stream, used for the command descriptors
       and the host-to-device records
   * - ``smb_ctag_copy``
     - Output register of the Copy records, which withdraws a Copy stopped while it
       is offered

``qsc_stop`` reaches most of the unit, so no output of ``smb_ctag`` depends on it
combinationally. Admission and the outputs that a quiesce holds back (``cmd_valid``,
``h2dq_valid``, ``d2hq_valid``, ``cpl_valid``, ``mbx_valid``, ``aer_return_valid``,
``aer_rsv_valid`` and ``abr_ready``) follow a registered copy of the stop, one cycle
late, and so do the completion pick and the discard of the two entry stages behind
``sqe_ready``. The copy is made once in the top of the unit and passed to the
submodules, as is the run register described below. A transfer in the first cycle of a quiesce is popped as usual and
dropped by its receiver, which acts on ``qsc_stop`` in that cycle, and ``qsc_clear``
empties what was admitted then.

No output of ``smb_ctag`` depends combinationally on an input, ``rst_n`` included.
The readies ``sqe_ready``, ``fwm_ready``, ``fwc_ready`` and ``abr_ready`` are gated
by a run register, which is cleared in reset and set by the first clock edge after
it. They are therefore low from the second cycle of a reset through the first cycle
after it. Admission takes the room of the descriptor FIFO from its level, not from
the FIFO's own ready. ``fwm_ready`` has one bit for each direction, from the level of
that direction's move FIFO (bit 1 for host to slot), and ``smb_regs`` takes a move on
the bit that its registered ``fwm_dir`` selects. A move therefore never waits for room
in the other direction's FIFO, which can fill with host-to-slot moves while a Write
waits for credit.

The join is reset from a register that holds ``rst_n`` and the inverted
``qsc_clear``, so the reset port drives no flop inside it and it leaves reset one
cycle after the rest of the unit. The clear only repeats what the join's own clear has
done, and it keeps synthesis from merging this flop with the run register. Its
``cpl_valid`` and ``aer_rsv_valid`` are gated by the run register, and so is the
``cpl_ready`` it sees, so nothing leaves the join before its reset has taken effect.

The command descriptor and transfer record outputs are driven from registers, so no
FIFO read multiplexer or stop lookup lies on a path to those ports. The stages below
serve this and keep the lane counts and the join's tag decode off two input paths.
Each costs one cycle.

.. list-table:: Registered stages on the port paths of ``smb_ctag``
   :header-rows: 1

   * - Stage
     - Added latency
     - Note
   * - Command descriptor output register
     - 1 cycle from admission to ``cmd_valid``
     - The FIFO holds three descriptors, so four are held in all
   * - Host-to-device record output register
     - 1 cycle from the context read to ``h2dq_valid``
     - The output FIFO holds three records
   * - Device-to-host record output register
     - 1 cycle from the context read to ``d2hq_valid``
     - The stop check is made one cycle before the record is offered
   * - Read push register
     - 1 cycle from a Read's back-end completion to its device-to-host lane
     - Takes the lane's RAM and count off the ``bec_tag`` path
   * - ``d2h_done`` register
     - 1 cycle from a Read's data-done to the join
     - Move-done is not delayed

A Write's data-done reaches the join from ``smb_be`` (``dd_shown``), in the cycle after
its first cycle on ``m_desc``, and so in step with a back-end completion taken at the
end of that cycle. Its order against the back-end completion of the same Write selects
the completion status, with the back end first in a tie, and a delay of one input
only would change that order. Of ``h2d_done`` the unit uses only firmware move-done.
A Read's data-done needs no such care, because it always follows the Read's back-end completion and no
later event of the tag depends on it other than the completion pick. A stop mark or
timeout that arrives in the extra cycle is applied before the pick, so the Abort
answer and the CQE still agree. ``qsc_clear`` empties both registers, and the unit
reads busy while either holds an event, as it does while the Copy completion register
or a move-done FIFO holds one. Reset empties them at its first edge, even
when a Read's back-end completion or data-done still arrives in the first cycle of the
reset from a unit that the same edge resets. ``idle`` is therefore high from the second
cycle of a reset, unless the join picked a completion in the first cycle, because the
join leaves reset one cycle late.

.. list-table:: Memories of ``smb_ctag``
   :header-rows: 1

   * - Memory
     - Size
     - Use
   * - Command context
     - 1,024 x 354 bits
     - The SQE and namespace fields that the transfer records carry, per tag
   * - Report length
     - 1,024 x 18 bits
     - Bits 95:32 of each back-end completion, clamped, for the record of a Receive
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
     - 1,024 x 44 bits
     - SQID, CQID, CID, admission status and a Zone Append bit
   * - Event status
     - 3 x 1,024 x 11 bits
     - Back-end, host-to-device and device-to-host status per tag
   * - Firmware completion
     - 1,024 x 43 bits
     - Status and dword 0 from firmware

Admission takes one SQE per cycle through two stages. The first runs the checks that
need no sums (opcode, FUSE, NSID) and decodes PSDT and the MPTR alignment, and the
second runs the range, length and pointer checks. The PRP offset check is made only for
PSDT 00b. The namespace's metadata and 16-byte entry flags are stored in the command
context and copied to ``SMB_XF_META`` and ``SMB_XF_TUPLE16`` of each record.

A Zone Append (7Dh) is decoded as kind Write with an append flag, and from then on
is a Write in every part of the unit. The first stage registers one bit for each of
its checks: zoned (``zoned_set`` and the namespace's zoned bit), ZSLBA on a zone
start (the low ZSZE bits of SLBA), the length against ``zasl``, and PIREMAP against
the PI type. The second stage places them in the order of the admission table: the
zoned check after the NSID check, the zone start and ZASL with the MDTS check, and the
PIREMAP check beside the other Invalid Protection Information checks. For the range
check the first stage leaves NLB out of the SLBA sum, so the same compare tests ZSLBA
against the size. The descriptor gets ``SMB_DESC_PIREMAP`` from a registered bit.
The descriptor FIFO carries a Write-kind bit beside each descriptor and passes it to
``smb_be`` as ``cmd_write``. The host-to-device lanes are pushed from that bit as
``smb_be`` reports it back with the handshake on ``m_desc`` (``sent_valid``), not from
the opcode and not when ``smb_be`` takes the descriptor, so no Write reaches a stream
while its descriptor waits at the port.

Zone Management Send (79h) and Receive (7Ah) are decoded in the first stage as well. A
Receive is kind Read, a Set Zone Descriptor Extension kind Write and every other Send
kind Flush, so the lanes, stops and join treat them as those commands. The first stage
registers the zoned check beside that of Zone Append, the zone start check of a Send
with Select All clear, one bit for the Zone Send or Receive Action against the
namespace's ZDES, and NUMD against MDTS, tested as NUMD bits 31:15 not 0 so that no
sum can overflow. It also forms the transfer length in bytes and the 0-based dword
count (``SMB_DESC_ZDW``), and leaves NLB out of the range sum as for Zone Append. The
second stage skips the range check of a Send with Select All set and places the action
bit with the MDTS check. The PRP offset check of a Send other than Set Zone Descriptor
Extension is not made, and the MPTR and protection checks are made only for Read,
Write and Zone Append, because CDW12 of a Receive is NUMD.

The descriptor of a Zone Management command carries SLBA as the SQE gives it, FUA 0,
the dword count in bits 110:96 and CDW13 bits 16:0 in bits 127:111. These overwrite
NLB, the metadata and format fields and PI remap, which it does not send. The command
context is written with the format fields cleared (metadata, 16-byte entries, PI type,
PI format, STS, STC, PRINFO, the tag fields, the storage and reference field and MPTR),
so a Zone Management record moves plain dwords. A Receive also sets a zero-fill bit in
the context.

On a namespace with PI type 1 to 3, the first stage also takes the initial storage
and reference field from CDW2, CDW3 and CDW14 by the PI format, takes the mask of the
reference tag bits from ``smb_pi_field`` as the data units do, and registers the
masked difference between the field and SLBA. The difference is 64 bits wide, because
no valid namespace has a wider reference tag. The second stage reduces
the difference and places the two Invalid Protection Information checks last in its
priority chain. The field, STC, PI format and STS are stored in the command context
and carried in ``SMB_XF_SRT``, ``SMB_XF_STC``, ``SMB_XF_PIF`` and ``SMB_XF_STS``. With
PI type 0 all four are 0, and so are PRACT and PRCHK. Tags come from a fresh counter after reset and
after a clear, and from the free FIFO after that, so no RAM needs initializing.

.. list-table:: Length fields of a transfer record
   :header-rows: 1

   * - Record
     - ``SMB_XF_BYTES``
     - ``SMB_XF_OFFSET``
     - ``SMB_XF_TOTAL``
   * - Read, Write or Zone Management
     - Command length
     - 0
     - Command length
   * - Firmware move
     - MOVE_LEN
     - MOVE_OFFSET
     - MOVE_BUFLEN, or MOVE_OFFSET plus MOVE_LEN when it is 0

The sum for a move with MOVE_BUFLEN 0 is formed at the input of the move FIFO, off the
record path. The command length is formed at admission and stored in the context in
bytes, so the record path has no adder.

A Receive's record sets ``SMB_XF_ZFILL`` and carries in ``SMB_XF_RLEN`` the smaller of
the report length and the command length. The report length is written into its own
memory at every back-end completion, clamped to all ones when bits 63:18 are not 0,
and read with the context when the record is built. The write is registered to keep the
memory off the ``bec_tag`` port path, and the Read push register and the lane's head
FIFO still put the read at least one edge after it. Every other record has ZFILL and
RLEN at 0.

The join accepts a back-end completion, a host-to-device done, a device-to-host done,
a firmware completion and an admission error in the same cycle, for different tags.
Each event writes its status RAM and sets the tag's bit in a pending vector of 1,024
bits. Completions are picked from that vector in two levels of round robin over 32
groups of 32 tags. The group is chosen from the pending vector a cycle ahead and held
in a register while the output FIFO has no room. Each group keeps its own pointer past
the tag it gave last, so a tag is reached within 32 picks of its group. The pick itself
is then only a lookup of the held group's choice.

Two 1,024-bit registers serve Zone Append and every Zone Management Send: a place bit
written at admission (``adm_place``) and a placed bit, set by a back-end completion with
success of such a tag of any kind. From the cycle of that completion ``mark_ok`` and
``tmo_ok`` are 0 for the tag (a bypass covers the cycle itself), so an Abort answers not
found and a timeout marks nothing. At the pick the join registers the placed bit, the
timeout mark masked by it, and an LBA flag (placed, no error recorded). The final status
skips the Abort and deletion overrides for a placed tag, so a placed command keeps its
success even when an Abort stopped it first. The flag is gated by the Zone Append bit
that is read with the identity, so a Send or a Receive completes with dwords 0 and 1 at
0. It leaves as ``cpl_lba`` in the top bit of the completion word, so no compare on the
final status feeds it, and ``smb_cq`` then fills in the LBA. The LBA is kept there
rather than here, because this unit already holds 103 macros and has the least slack
after layout. An admin command keeps firmware's dword 0. The holding FIFO of
Asynchronous Event Requests stores the word without the flag.

The CID lookup cannot tell at its compare whether an append or a Send it marks will
still be placed. The back end may already have completed it with success, and the
completion reaches the join one cycle after ``s_cpl`` takes it, because ``smb_be``
registers it. The back end may also complete it with success before the abort-tag
descriptor reaches ``m_desc``, which takes several more cycles. The lookup therefore
marks the append and sends its stop as for any command, but holds the answer in state
``AB_HOLD``. The join reports the held tag's back-end completion bit and placed bit
(``hold_done`` and ``hold_placed``), indexed by the lookup's stop tag register, so the
hold adds no path from an input port. The completion bit is set for every kind, so a
Send of kind Flush is held in the same way. The lookup answers in the cycle after
``hold_done`` rises, found exactly when the append was not placed. An append whose
completion has already arrived is answered in the same way, one cycle later than other
commands. A mark that the join refuses, for example because the append is placed or its
completion is picked, is answered at once. A quiesce returns the lookup to ``AB_IDLE``
and the held request gets no answer.

Transfer records are built from the context RAM and leave through a 3-entry output
FIFO and an output register per direction, with the urgent lane ahead of firmware
moves and both ahead of the normal lane. Up to four records already built can
therefore leave ahead of a newer urgent one. A Write enters the host-to-device queue only once its command
descriptor has been taken.

The in-flight count of an SQ drops one cycle after ``tag_free_valid``, once the owner
RAM has been read, and ``tag_avail`` rises one cycle after that. An Abort lookup reads
the CID table in three cycles and answers one cycle after its compare, or after the
back-end completion of a marked Zone Append. The join samples ``sq_deleting`` when it picks a
completion, and the pick decides the final status. When a parity event and another
event arise in the same cycle, the parity event is kept.

Stops
~~~~~

A stop is a one-cycle ``stop_valid`` pulse with the tag and the status the data units
should report. It goes to ``smb_h2d`` and ``smb_err``, and is meant for ``smb_d2h`` as
well, which does not have the stop inputs yet. Three sources share it, in this order
of priority.

.. list-table:: Stop sources
   :header-rows: 1

   * - Source
     - When
     - ``stop_status``
   * - Abort
     - One cycle after the mark, for a command whose completion has not been picked,
       with the answer except for a Zone Append or a Send
     - 0/07h
   * - Timeout
     - One cycle after ``tmo_valid`` from ``smb_err``, two when an Abort stop takes
       that cycle
     - 0/06h
   * - Repeat
     - One to three cycles after a stopped Read was taken by ``smb_d2h``
     - As the first stop of the tag

A timeout sets a per-tag mark in the join, unless the completion has already been
picked or the command is a placed Zone Append or Send. A command with the mark and no error completes with 0/06h. Abort stops come at
least six cycles apart and timeouts at least three, so one held entry per source is
enough, and the checker asserts it.

A Read that is stopped before its back-end completion arrives is completed at that
completion and never joins the device-to-host queue. A stopped Read already in the
queue is dropped when it reaches the head of the output FIFO, and the drop counts as
its device-to-host done. The valid of a record on offer is held, so a Read that was on
offer when its stop came is still handed over, and the repeat stop then tells the
context that took it. The stop marks are 1,024-bit registers.

The lookup is made as the record moves from the FIFO into the output register, one
cycle before it is offered. A mark that lands at that edge would not be seen, so a
record whose tag matches ``mark_tag`` or ``tmo_tag`` in that cycle is loaded but not
offered. It is looked up again from the register in the next cycle, and dropped or
offered then. Only one record is looked up per cycle, so at most one drop is made per
cycle. The lookup is a 1,024-to-1 multiplexer that feeds only registers.

Asynchronous Event Requests
~~~~~~~~~~~~~~~~~~~~~~~~~~~

An Asynchronous Event Request returns its admin CQ entry through
``aer_return_valid`` in the cycle it enters the mailbox, and ``smb_qctx`` adds the
entry back to the admin CQ's free count. When firmware pops it, the tag is marked
detached and the admin count drops, and its later free no longer counts against the
admin SQ.

A picked completion of such a command goes to an 8-entry holding FIFO instead of the
output FIFO, so it never holds another completion. While the FIFO has an entry,
``aer_rsv_valid`` asks ``smb_qctx`` for an admin CQ entry. ``smb_qctx`` masks the admin
SQ from the arbiter, waits eight cycles so that no admin pick is still in its pipeline,
and then, once the admin CQ has an entry neither filled nor reserved, reserves it and
pulses ``aer_rsv_grant``. The head of the holding FIFO is then sent ahead of the
output FIFO, unless a completion of the output FIFO is already on offer. While the
holding FIFO is full, the join leaves further event requests pending and picks other
tags.

smb_dptr
--------

``smb_dptr`` walks PRPs and SGLs and emits page requests. It has one walker per
host-to-device stream (8) and one per device-to-host context (4), and each group has
its own picker that sends at most one page per cycle. PRP list lines and SGL segment
lines are read through one port on ID 24, and the two groups take turns at it.

.. list-table:: Memories of ``smb_dptr``
   :header-rows: 1

   * - Memory
     - Size
     - Use
   * - Host-to-device list lines
     - 16 x 512 bits
     - Two prefetched PRP list lines per walker
   * - Host-to-device segment lines
     - 16 x 512 bits
     - Two prefetched SGL segment lines per walker
   * - Device-to-host list lines
     - 8 x 512 bits, flops
     - Two prefetched PRP list lines per walker
   * - Device-to-host segment lines
     - 8 x 512 bits, flops
     - Two prefetched SGL segment lines per walker
   * - Segment line heads
     - 24 x 64 bits, flops
     - First 8 bytes of each segment line, for descriptors that straddle two lines

A Copy's range list has a walker group of its own, built as a group of two walkers of
which only the first is used, because the walker modules index their list lines by a
power-of-two walker number. It walks as a host-to-device walker without metadata, so
a Bit Bucket is refused, and its list lines take turns with the other two groups at
the list read port.

A walker is picked only when its previous page has left the unit, and the room bit of
its data unit is sampled at the pick, two cycles before ``pg_valid``. A room bit that
is registered and falls in the cycle after a page is taken is therefore safe. One
walker gets at most one page every three cycles. ``walk_ready`` has one bit per
walker, and a bit is low while its walker has a walk running, a page inside the unit,
a descriptor being decoded or a line read outstanding, so a walker can stay busy after
an error page until its prefetched reads return.

No ready of ``smb_dptr`` or of the data units depends on an index presented in the
same cycle. Each side offers a vector with one bit per walker and the other side
selects the bit of its own registered index.

.. list-table:: Ready vectors between the walkers and the data units
   :header-rows: 1

   * - Signal
     - Driven by
     - Source
   * - ``h2d_walk_ready``, ``d2h_walk_ready``
     - ``smb_dptr``
     - Register, set in the cycle after its walker is idle and cleared in the cycle
       after a walk is taken, so a walker is offered one cycle after it goes idle.
       Cleared by reset and ``qsc_clear``.
   * - ``h2d_pg_ready``
     - ``smb_h2d``
     - The room bits of the streams
   * - ``d2h_pg_ready``
     - ``smb_d2h``
     - The intake readies of the page queues of the contexts

Every output of ``smb_dptr`` comes from its own registers, and none depends on an
input in the same cycle, ``rst_n`` included. No walker is offered in the first cycle
after reset or ``qsc_clear``, and every walker is offered from the second. A walk taken
in the first cycle of a reset is lost with the reset, and the walker fields that it
loads are loaded again by the next walk of that walker before they are read.

Within a group, the PRP walker and the SGL decoder fetch their lines through one line
fetcher, ``smb_dptr_line``. Every walker has two line slots, which hold list lines
during a PRP walk and segment lines during an SGL walk. The fetcher keeps the state of
each slot, fills the two slots of a walker in turn, and records the address of each
line it reads. A returned line is written to the list line memory of the PRP walker or
to the segment line memory of the SGL decoder, whichever runs the walk, and that reader
frees the slot once it has used the line.

.. list-table:: Line slot states
   :header-rows: 1

   * - State
     - Meaning
   * - Empty
     - Free, or the line failed twice (the slot is then marked bad)
   * - Pending
     - Read issued, beat not yet returned
   * - Valid
     - Line held in the list or segment line memory
   * - Retry
     - First read failed, the line waits to be read again from the same address

A returned beat with poison, SLVERR or DECERR moves a slot of a running walk to Retry
the first time and to Empty and bad the second time. The second failure is passed to
the walker that waits for the line. Both outcomes are reported as error-log events one
cycle later. A retry is issued ahead of any new line of its walker. A failed beat for a
walk that has already ended is neither retried nor reported.

List reads and segment reads each have a round-robin picker over the walkers that ask
for a line. A walker asks when its next slot to fill is empty or one of its slots is in
Retry, and never while ``qsc_stop`` is high. When both pickers have a request in the
same cycle, they take turns, so the one that did not win the last read taken by the
port wins. After reset or ``qsc_clear`` the list reads win the first such cycle. The
fetcher issues at most one read per cycle for its group.

A PRP walk takes the number of list entries, and so whether PRP2 is a page or a list
pointer and where the chain pointer stands, from the buffer length in ``XF_TOTAL``
(offset plus length when it is 0). It reads only the list lines that the pages from
``XF_OFFSET`` to the end of the move need.

An SGL walk decodes descriptors in a pipeline per group of three stages: a round-robin
pick of a walker whose next descriptor is available, the read of its segment line, and
the decode. The decode checks the descriptor, places a Data Block or Bit Bucket
against the bytes still to skip (a move) and to cover, and puts the piece it yields
into the walker's queue of two pieces. The page picker cuts the head piece at the next
4 KiB host boundary. Because the queue holds the next piece while the current one is
being cut, a Segment descriptor found ahead starts the reads of the next segment while
the data of the current block is still leaving. The decoder stops at the descriptor
that covers the command, so no later descriptor is decoded and no later segment is
read. Segment lines are read in order, at most two per walker, only within the
segment's length and only while the command is not yet covered. A line may therefore
bring in descriptors past the end of the command, and they are never decoded.

The SGL rules that the interface specification leaves open are settled as follows.

* A Bit Bucket is cut as if its address were 0, so its pieces end at multiples of 4 KiB
  of its own bytes, and its page address carries no meaning.
* A descriptor that breaks several rules gives the first status in this order: SGL
  Descriptor Type Invalid, Invalid Number of SGL Descriptors, SGL Offset Invalid.
* A Bit Bucket in a host-to-device walk is a type error even when its length is 0.
* A Data Block or Bit Bucket in the last place of a Segment (type 2h) ends the SGL, so
  the command fails with Data SGL Length Invalid if it is not yet covered.
* A move skips ``XF_OFFSET`` bytes of the SGL before its first piece. Only the bytes up
  to the end of the move must be described.

An I/O command with host metadata first gets one page request with ``PG_META`` set.
Its length is the number of sectors times the metadata entry size, 8 bytes, or 16 when
``XF_TUPLE16`` is set, so it is at most 4,096 bytes. With PSDT 00b and 01b its address
is MPTR and it is sent at once. With PSDT 10b the walker first reads the descriptor at
MPTR as a segment of one descriptor, and only then sends the metadata page, or the
error page, before it decodes SGL1. A metadata Data Block shorter than the page length
ends the walk with SGL Metadata Length Invalid (0/10h). The walker does not cut the
metadata page at host pages.

A stream can have its walker start the current walk again at a byte offset of the
transfer (see Walk restart under ``smb_h2d``). While the stream's ``rewalk_valid`` bit
is high, its walker picks no page and clears its running flag, so it asks for no line
and decodes no descriptor. Pages already picked still leave the unit. Once the walker
has nothing left in the unit, it is selected, one walker at a time, and restarted in
the next cycle in which no new walk is taken. The restart clears the walker's line
slots and, like a new walk, goes through the setup stage. It keeps the stored PRP1,
PRP2 or SGL1, the buffer length and the end of the walk, and starts at the walk's
``XF_OFFSET`` plus ``rewalk_offset``. A PRP walk then sets up its list reads from
there as a move does, and an SGL walk skips the bytes before that offset and covers
``XF_BYTES`` less ``rewalk_offset``. Neither sends the metadata page or reads the
metadata descriptor again. From the cycle after its request rises until the restart,
the walker is not offered for a new walk. A request is the only thing that withdraws
an offer before a walk takes it, which is safe because a stream asks only while its
own walk runs.

.. list-table:: Walk restart signals of the write walkers
   :header-rows: 1

   * - Signal
     - Direction
     - Meaning
   * - ``h2d_rewalk_valid``
     - In, one bit per walker
     - Stop the walk and start it again. Held until ``h2d_rewalk_done``, then low for
       at least one cycle before the next request.
   * - ``h2d_rewalk_offset``
     - In, 18 bits per walker
     - Byte offset in the command to start from, stable while the request is high
   * - ``h2d_rewalk_done``
     - Out, one bit per walker
     - High for one cycle after the restart, once every page of the old walk has left
       the unit. The first page of the new walk follows at least two cycles later.

.. list-table:: Limits of ``smb_dptr``
   :header-rows: 1

   * - Limit
     - Value
   * - Pages per group
     - One per cycle, one per walker every three cycles
   * - Descriptor decodes per group
     - One per cycle, one per walker every three cycles
   * - Pieces decoded ahead per walker
     - Two
   * - Segment lines per walker
     - Two (up to 8 descriptors)
   * - Segment length
     - Up to 2^32 - 16 bytes
   * - List and segment reads outstanding
     - 32, shared by both groups

The unit testbench measures the page rate of 128 KiB SGL commands behind 320-cycle
segment reads, with each group feeding one data mover that takes 64 bytes per cycle.
With one Data Block per command, or with one per 4 KiB in a single Last Segment, each
group sends about 63.8 bytes of pages per cycle. With one 4 KiB block per segment in a
chain of 32 segments it sends 49.7, because the next segment is read only once its
Segment descriptor has been decoded, and the one block ahead covers only part of the
320-cycle read. All three stay above the 40 bytes per cycle of the sequential target.

smb_h2d
-------

``smb_h2d`` runs eight streams, each with its own read ID and a 64-entry segment of
the staging SRAM, a metadata unit that builds the tuples of the metadata slot, and one
drain that writes committed beats and tuple blocks to buffer DRAM. The top module
holds the run register, registers the returning read beats and the data base, and wires
the modules below.

.. list-table:: Modules of ``smb_h2d``
   :header-rows: 1

   * - Module
     - Contents
   * - ``smb_h2d_intake``
     - The intake record, the stream pick, the credit reservation and the walk
       handshake, and a stop that reaches a Write before it has a command place
   * - ``smb_h2d_streams``
     - The eight ``smb_h2d_stream`` instances and the host read arbitration
   * - ``smb_h2d_stage``
     - The write side of the staging SRAM, with the rotator, the carry and checkpoint
       of each stream and the host metadata blocks
   * - ``smb_h2d_slot``
     - The 32 command places, their pointers, the finish of a command, the deletion
       sweep, the stop by tag and the events
   * - ``smb_h2d_head``
     - The command place at a stream's pointer, used once for the drain and once for
       the metadata unit
   * - ``smb_h2d_meta``
     - The metadata unit
   * - ``smb_h2d_drain``
     - The staging read side and the buffer DRAM writes

.. list-table:: Memories of ``smb_h2d``
   :header-rows: 1

   * - Memory
     - Size
     - Use
   * - Staging SRAM
     - 512 x 512 bits
     - Stream s owns entries 64s to 64s + 63
   * - Tuple buffer
     - 256 x 128 bits
     - Metadata entries of 8 or 16 bytes, generated or taken from the host, waiting for
       their metadata block
   * - Host metadata blocks
     - 8 x 1024 bits, flops
     - The host entries of the page a stream is taking, in two 512-bit halves

A stream holds up to four commands that are not yet done (32 command places in all),
and takes a new command only once the previous command's last page has committed and
its beats in flight have returned. Urgent records take the highest free stream and
normal records the lowest. A record first reserves its credit, then starts its walk.

No output of ``smb_h2d`` depends combinationally on an input, ``rst_n`` included.
``h2dq_ready`` comes from the intake state and the unit's run register, which is
cleared in reset and set at the end of the first cycle after it, so the intake is
first offered in the second cycle after reset. The ready leaves out the quiesce stop, because the tag unit holds
``h2dq_valid`` low during a stop. ``pg_ready`` is the room bit of each stream, which
is low after reset because every stream is idle. The buffer-DRAM write channels carry
no reset term in the unit. ``smb_hif`` gates ``m_dram_awvalid`` and ``m_dram_wvalid``
with ``rst_n`` and drives ``m_dram_bready`` as ``rst_n``, and the drain takes a write
response on ``m_dram_bvalid`` alone. The unit uses a copy of ``data_base`` registered
one cycle late, which is safe because firmware sets it before the controller is
enabled.
The room bit ``pg_room`` of a stream is high while it holds fewer than four page
records, and while it waits for its walker to restart. Once a command has failed for
good (a second failure, a tuple check that fails twice, a stop by Abort, timeout or
SQ deletion), room is high until its walk's last page has arrived, and the stream
drops those pages without reading them. The failed command then counts as finished,
sends its data-done and leaves the stream to the next command. A page may have any
byte address and any length from one byte to 4 KiB.

Each page is cut into reads that never cross 512 bytes. When the command has host
metadata, the walker first sends the metadata page request, whose address the stream
keeps. Before the data of each page, the stream then reads the entries of the sectors
whose last byte lies in that page, from that address plus the entry size (8 or 16
bytes) times the index of the first such sector. A page of 512-byte sectors brings at
most 128 bytes of entries, which arrive in one or two reads and up to three beats at
any byte alignment. Their beats are rotated by the same rotator as data into the
stream's host metadata block and never enter staging. The block has a fill level from
0 to 128. Below 64 a beat merges into the low half and its rotated copy is written to
the high half, which takes the bytes that wrap past lane 63. From 64 on, beats merge
into the high half.

Incoming data beats are rotated from host to command alignment, with a carry register
per stream for the partial last beat of a page. A stream keeps a write pointer, a
committed boundary and a read pointer. On rollback the write pointer reloads from the
boundary in one cycle, and reads whose beats will be dropped stay counted against the
eight outstanding reads and the staging room. A move starts at the fill level of its
dword offset. A read that would carry the last bytes of a move past an entry boundary
is cut at that boundary, so the closing beat writes its partial entry at once. That
entry must lie inside the room. A page that starts partway into an entry spans 65
entries, so the room reaches its last entry only after the page has committed. Once
every beat before a closing read that waits for room has been checked, the stream
therefore commits up to that read, and a rollback then resumes the page from there. The
drain serves committed beats of all streams, one beat per cycle, in bursts of up to 16
beats, and masks the lanes of a move's first and last block that lie outside the move.
It picks one stream per cycle in round robin. While ``qsc_stop`` is high it takes only
the skips of failed commands. The pick over all requests and the pick over skips alone
run side by side from the same last grant, and the stop selects one result, which keeps
the stop input off the path through the pick to the drained flags of the slots.

Every clean data beat waits two cycles in its stream before the page it ends can
commit, which is the time the metadata unit needs to check a sector that ends in that
beat. The carry after each beat passes through a two-stage pipeline shared by all
streams and becomes the stream's checkpoint when the commit of that beat arrives. A
page fails in the cases below, and the failure reloads the write pointer to the last
committed boundary. Pages that were still waiting for their check are read again as
well, and only the failing page is marked as retried. A failure takes precedence over
a commit in the same cycle: when a page's commit cycle meets a failing beat of the
next page, the commit is cancelled, the write pointer reloads to the boundary before
that page, and both pages are read again.

A Write with host tuples on a namespace with protection information commits whole
sectors. The stream counts staging entries from the command's first entry to find the
sector ends, and keeps a mark at the last sector end it has written, with the page
that holds the byte after it. The mark travels with each beat through the two check
stages. A page end then moves the boundary to the mark rather than to the page end,
and the page head moves to the page that holds the boundary, so the part of a sector
that lies in earlier pages stays in staging with its page records.

A sector that began in an earlier page also commits at its own end when the page that
holds its last byte ends more than 64 entries past the boundary, because the segment
could not hold the sector and the rest of that page together. The commit of a command's
last page goes to the page end as without protection information, in case the length
is not a whole number of sectors.

A sector can span more page requests than the four records (SGL Data Blocks shorter
than a quarter of a sector). When a page end would leave all four records held, the
stream frees the records of every page up to that end, which have all passed, but
keeps the boundary, so the sector stays in staging. The mark and the boundary then
carry a flag that their page has no record, and the next sector end that commits
clears it. A failure while the boundary's record is freed restarts the walk, as
described under Walk restart.

With 4 KiB sectors the sector fills the segment, so a read of such a command is cut at
the host line that reaches 64 entries past the boundary. The bytes past that point
wait in the carry until the sector has committed and drained.

After a rollback the stream reloads the page at the head from the boundary. It starts
the read at the page address plus the distance from the page start to the boundary,
and reads only the entries of the sectors that end past the boundary, which follow
the boundary every sector length. A rollback marks the record of the failing page as
retried, and with sectors held every record from the head up to it, because each of
them carries part of the sector that is read again.

The rollback and failure events of the streams reach the error log through the slot
unit, one a cycle, lowest stream first, ahead of a buffer DRAM write error. An event
that is not taken in its cycle is held in a register of its stream with the tag and
queue of its command, so the events of streams that fail in the same cycle are all
logged. A stream cannot raise a second event before its first is taken, because a
failure after a rollback waits for the data of the refetch.

Walk restart
~~~~~~~~~~~~

A rollback to a boundary whose page record is freed cannot reload that page, so the
stream has its walker start the command's walk again at the boundary. The write
pointer reloads from the boundary in the same cycle as in any rollback. The stream
drops its page records, sets the next page's command position to the boundary and
raises ``rewalk_valid`` with the boundary's byte offset in the command, which it keeps
in ``boundary_bytes_reg``. Until the walker answers with ``rewalk_done``, the stream
drops every page that arrives, the page in the cycle of the failure included, and
holds its room bit high so that the pages still inside the walker drain. The first
page of the new walk starts at the boundary, so the entries it reads follow from the
sector index as for any page, and the metadata page is not sent again.

The failing page's record is gone with the others, so the stream keeps the staging
position of its end and marks every new record up to the one that ends there as
retried. Page cuts are the same in both walks, because they fall at the same
descriptor ends and host page boundaries, and the pages return in order from the
boundary. A page that failed before an earlier restart lies below the failing page,
so it stays marked, and each restart moves the marked range forward, which bounds the
restarts of a command by its pages. A stop that arrives while the restart is
pending leaves the request up, and the stopped command leaves the stream once the
last page of the new walk has arrived.

.. list-table:: Sector commit state of a stream
   :header-rows: 1

   * - Register
     - Width
     - Use
   * - ``sector_reg``
     - 1 bit
     - The command commits whole sectors
   * - ``start_pos_reg``
     - 13 bits
     - Staging position of the command's first byte, whose upper 7 bits are its entry
   * - ``mark_ptr_reg``, ``mark_fill_reg``, ``mark_page_reg``
     - 7, 6 and 3 bits
     - Position after the last sector end written, and the page that holds it
   * - ``mark_far_reg``, ``boundary_far_reg``
     - 1 bit each
     - The page of the mark, or of the boundary, has no record
   * - ``check1_mark_*``, ``check2_mark_*``
     - 17 bits each
     - The mark after each beat in the two check stages
   * - ``boundary_bytes_reg``
     - 18 bits
     - Command bytes below the boundary, the offset of a walk restart
   * - ``rewalk_reg``
     - 1 bit
     - Walk restart asked and not yet confirmed
   * - ``retry_valid_reg``, ``retry_end_reg``
     - 1 and 13 bits
     - Staging position of the end of the page that failed before a restart
   * - ``page_pos_reg``, ``page_end_pos_reg``
     - 4 x 13 bits each
     - Staging position of each page record's first byte and of the byte after its last

.. list-table:: Page failures
   :header-rows: 1

   * - Cause
     - Failing page
     - First failure
     - Second failure
   * - Poison, SLVERR or DECERR on a data beat
     - The beat's page
     - Rollback, event 20h
     - Data Transfer Error, event 21h
   * - Poison, SLVERR or DECERR on a metadata beat
     - The page whose entries were read
     - Rollback, event 20h
     - Data Transfer Error, event 21h
   * - Guard, application tag, reference tag or storage tag check
     - The page that holds the sector's last byte
     - Rollback, event 26h
     - 2/82h, 2/83h, 2/84h or 2/88h, event 27h

The metadata unit sees each staging write one cycle late and feeds it to ``smb_pi``,
which registers its result one cycle later. The error bits of a beat therefore arrive
two cycles after its staging write in every format, which is exactly the wait of the
page commit. With PRACT set on a protected namespace the engine generates the tuples.
With host metadata the unit passes the stream's host entry for each finished sector to
the check, in order from the first entry of the block, and the engine's write side
stores that entry unchanged. PI type 0 takes the same path with no check, for 8-byte
and 16-byte metadata alike.

Each stream keeps the command's PI type, format, STS, STC, PRCHK, LBAT and LBATM, and
the following state, which is checkpointed together:

.. list-table:: Checkpointed protection state of a stream
   :header-rows: 1

   * - State
     - Width
     - Use
   * - Entry count
     - 11 bits
     - Staging entries of the command written so far, giving the sector boundaries
   * - Running guard
     - 64 bits
     - The engine's raw state after the last beat, zero-extended for the narrower guards
   * - Expected field
     - 80 bits
     - The storage and reference field of the current sector. ``smb_pi_field`` steps it
       at each sector end for types 1 and 2 and keeps its storage bits. Type 3 keeps
       it unchanged.
   * - Tuple count
     - 6 bits
     - Tuples written to the stream's part of the tuple buffer

The values after each write are kept in a two-stage snapshot and become the stream's
checkpoint when the stream commits that beat. A stream that commits whole sectors
also keeps the entry count, expected field and tuple count at the last sector end that
has left the snapshot, with a flag that a commit clears. Such a commit takes the
snapshot when the committed beat ends a sector, else that mark when its flag is set,
and otherwise leaves the checkpoint as it is. The running guard need not be kept
there, because the engine starts each sector from its seed. A failure restores all
four, and a rollback with a commit in the same cycle takes the new checkpoint instead.
Tuples above the checkpoint never reach a metadata block.

The metadata unit writes each command's entries to its 4 KiB metadata slot at
META_BASE + tag x 4 KiB. Block b of the slot holds entries 8b to 8b + 7 of 8 bytes or
4b to 4b + 3 of 16 bytes, and is written in one beat once every entry of it has been
committed, with strobes over the entries present. A command therefore writes and
consumes ceil(sectors x entry size / 64) metadata blocks, which is what the intake
reserves. Because META_BASE is 4 KiB aligned and every write is a single beat, no
metadata write crosses a 4 KiB boundary. A block whose command place is marked failed
before the drain takes it is dropped, and its pending write response is taken off the
place, so no tuple burst of a stopped command starts after its data bursts have
stopped.

Every command place keeps a registered flag that its SQ is being deleted, so a command
of a deleting SQ is marked failed two cycles after the deletion flag of its SQ rises, or
after it takes its place. A stop from ``smb_ctag``, for an Abort or a command
timeout alike, marks the place of its tag failed in the same way with the stop's
status, unless the place is a move, has already failed, or is offering or loading its
data-done. ``crd_free_valid`` and ``done_valid`` follow one cycle after the data-done
handshake.

smb_d2h
-------

``smb_d2h`` runs four contexts. Each reads its command's slot from buffer DRAM in
command order ahead of the page requests, checks the tuples, rotates the beats to host
alignment with byte granularity, and writes one host burst per page piece.

The top of ``smb_d2h`` wires the submodules below together, with the hand-over of a
finished command to the response tracker and the idle flag.

.. list-table:: Submodules of ``smb_d2h``
   :header-rows: 1

   * - Module
     - Contents
   * - ``smb_d2h_intake``
     - Record intake, context choice and the walker request
   * - ``smb_d2h_ctx``
     - Context registers, beat and burst counts, error and stop handling
   * - ``smb_d2h_dram``
     - DRAM read requests of the contexts
   * - ``smb_d2h_rdata``
     - DRAM read data, the metadata buffer and the read-ahead ring
   * - ``smb_d2h_check``
     - Tuple check pipeline
   * - ``smb_d2h_burst``
     - Page queues, host write address pick and the burst FIFO
   * - ``smb_d2h_page``
     - Page queue of one context
   * - ``smb_d2h_wseq``
     - Write beat sequencer
   * - ``smb_d2h_resp``
     - Write response tracker, with the per-context FIFO of finished commands
   * - ``smb_d2h_event``
     - Error log events

.. list-table:: Memories of ``smb_d2h``
   :header-rows: 1

   * - Memory
     - Size
     - Use
   * - Read-ahead ring
     - 512 x 512 bits
     - 128 beats per context
   * - Metadata buffer
     - 256 x 512 bits
     - 64 beats per context, the whole metadata of a 128 KiB command with 16-byte
       entries

Every output of ``smb_d2h`` comes from its own registers, and no input reaches an
output in the same cycle. A run register, cleared by the reset, holds ``d2hq_ready``
and ``pg_ready`` low from the second cycle of a reset through the first cycle after
it. The valids come from registers that the reset clears.

``d2hq_ready`` is high while the walk register is empty and a context of the right
kind is free. A normal context takes any record. The reserved urgent context is
offered only to a record that was already offered as urgent in the cycle before,
because the tag unit holds an offered record until it is taken. An urgent record that
finds only the urgent context free therefore waits one cycle. The ready leaves out
the quiesce stop, because the tag unit holds ``d2hq_valid`` low from the second cycle
of a stop, and it uses a copy of ``urgent_active`` registered one cycle late.

``walk_valid`` is registered and drops from the second cycle of a quiesce. A walk
taken in its first cycle does no harm, because the walker reads no PRP list while
``qsc_stop`` is high and ``qsc_clear`` drops the record. A record taken by the intake
in the first cycle of a quiesce never reaches the walker.

``smb_hif`` gates ``m_dram_arvalid`` with the reset and drives ``m_dram_rready`` from
the reset. The unit takes a read beat on ``m_dram_rvalid`` alone. A beat seen in reset
moves only registers that the reset clears and metadata buffer words that are written
again before they are read.

A context needs the metadata slot when its namespace has a PI type other than 0, so
that the tuples are checked, or when the command has host metadata (8-byte or 16-byte
entries with PI type 0 or PRACT clear). It then reads the whole metadata in one burst
before any data, of sectors times the entry size rounded up to whole beats. The slot
address is META_BASE with bits 11:0 taken as 0, plus the tag times 4 KiB, so the burst
of at most 64 beats never crosses a 4 KiB boundary. Data reads are cut at every 4 KiB
boundary. Each context keeps a queue of four page pieces. A host write address is
issued only once every DRAM beat of its page is in the ring, and for a metadata page
once the whole metadata is in the buffer. A beat shared by two pages stays in the ring
until the second page has read it, so pages of any byte address and length can follow
each other in one beat.

The write sequencer takes the bursts in address order and reads one ring or metadata
beat per cycle. A page whose command lane is at or above its host lane first loads a
carry beat, and every host beat is then cut from a pair of command beats by a byte
shift. Strobes are trimmed at the first and last beat of each burst.

.. list-table:: Page requests as ``smb_d2h`` treats them
   :header-rows: 1

   * - Page
     - Host write
     - Ring
   * - Data
     - One burst at ADDR of LEN bytes
     - Freed up to the beat that holds the next page's first byte, once the burst has
       read its beats
   * - Bit Bucket
     - None
     - Freed in the same way, once its beats have arrived and every earlier burst of
       the context has read its beats
   * - Metadata
     - One burst per 4 KiB host page of the buffer, read from the metadata buffer
     - Unchanged
   * - Error
     - None, and the context stops
     - Unchanged

The page queue cuts a metadata page that crosses a host page into two pieces, and
takes no other request in the cycle that it writes the second piece. The tuple check
reads the metadata buffer only at the last beat of each sector and never waits. A
metadata burst that needs the read port in that cycle waits one cycle, so the check
and the burst never meet on the port.

The tuple check runs in ``smb_d2h_check`` with one ``smb_pi`` for all contexts. At the
last beat of a sector it reads the metadata beat that holds the sector's entry, which
is one of eight 8-byte entries or four 16-byte entries, and passes it to the engine
with the command's format, STS, STC, PRCHK, application tag and mask. The running
guard of each context is kept as the engine's raw 64-bit state, so a context can
switch with every beat.

The expected storage and reference field of each context is loaded from ``XF_SRT``
with the bits above the format's width cleared. It steps through ``smb_pi_field`` at
the last beat of each sector for types 1 and 2, which adds one to the reference tag
within its width and keeps the storage tag. Type 3 keeps the field for the whole
command. The beats of one context arrive in order, so the field always belongs to the
sector being checked.

.. list-table:: Status of a failing check, first to last within a sector
   :header-rows: 1

   * - Check
     - Status
   * - Guard
     - 2/82h
   * - Application tag
     - 2/83h
   * - Reference tag
     - 2/84h
   * - Storage tag
     - 2/88h

The first failing sector of a Read sets its status, because the context keeps the
first error. Data and tuples still go to the host after a failure.

A Zone Management Receive arrives as a record with ``XF_ZFILL`` set and the report
length in ``XF_RLEN``. The context keeps both, and the lookup stage of
``smb_d2h_check`` builds a byte mask for each beat from its slot beat number and the
report length. Bytes at or past the report length are zeroed before the beat is
written to the ring, so the page queues and the write sequencer see ordinary beats. The
whole transfer is still read from DRAM. Such a record has no metadata and PI type 0, and its
length is any multiple of 4 bytes up to 128 KiB. The ring, page queue and write
sequencer work in bytes, so a length that is not a whole number of sectors needs no
other handling.

A context takes its next record as soon as the previous command's last burst has left
the ring and its DRAM reads are back. The finished command then waits in a
per-context FIFO of 8 commands for its write responses. Metadata bursts are counted
with the data bursts, so the done event follows all of them. While ``qsc_stop`` is
high no command is handed to that FIFO, so the only done events left in a quiesce
belong to commands already waiting there. ``idle`` is registered and is high when no
DRAM read is outstanding, no beat is in the check pipeline, no burst is waiting for its
beats or its response, no command is waiting in the FIFO, no done event is on offer and
no error-log event is pending.

A context stops on an error page, on a DRAM read beat with SLVERR or DECERR, on the
deletion of its SQ, and on a stop from ``smb_ctag`` whose tag matches its Read. A bad
DRAM beat stops the context two cycles before the check pipeline counts it into the
ring, so the page that holds it never offers its host write address, and neither does
a metadata page after a bad metadata beat. The same holds for moves and Zone Management
Receive reports, which use the same contexts. A stop sets the status to
``stop_status`` unless an error came first. From the next cycle the context offers no
host write address, withdraws one not yet taken by ``smb_hif``, issues no DRAM read and
drops the remaining pages as they arrive. DRAM reads already issued and bursts already
taken complete, and the command then waits for its write responses as usual. Stops from
``smb_ctag`` for moves, for tags in no context and while ``qsc_stop`` is high are
ignored. A quiesce does not withdraw a host write address. It stays up until
``qsc_clear``, and ``smb_hif`` takes none while ``qsc_stop`` is high.

smb_pi
------

``smb_pi`` computes the guard of one 512-bit beat per cycle in the namespace's
protection information format and checks or generates the tuple at the end of each
sector. One instance serves the streams of ``smb_h2d`` and one checks tuples for the
contexts of ``smb_d2h``. The engine holds no sector state of its own. The running
guard leaves on ``out_guard``, and you pass it back on ``in_guard`` with the next
beat of the same sector. Streams and contexts can therefore interleave their beats
freely.

.. list-table:: Ports of ``smb_pi``
   :header-rows: 1

   * - Port
     - Width
     - Meaning
   * - ``in_valid``
     - 1
     - A beat is presented this cycle
   * - ``in_data``
     - 512
     - Beat data, byte 0 in bits 7:0 and first in the guard
   * - ``in_first``, ``in_last``
     - 1
     - First beat of a sector (the guard starts from its initial value) and last beat
       (the tuple is checked and built)
   * - ``in_guard``
     - 64
     - Running state after the sector's previous beat, as ``out_guard`` gave it
   * - ``in_check``
     - 1
     - Check ``in_tuple`` on the last beat
   * - ``in_tuple``
     - 128
     - Stored tuple, tuple byte k in bits 8k+7:8k. Bits 127:64 are ignored with
       16b Guard.
   * - ``in_srt``
     - 80
     - Expected storage and reference field of the sector, right-aligned and zero above
       the format's field width
   * - ``in_apptag``, ``in_appmask``
     - 16
     - LBAT and LBATM
   * - ``in_pitype``, ``in_pif``, ``in_sts``
     - 2, 2, 7
     - PI type, format and storage tag size of the namespace. A format code of 3 acts
       as 64b Guard.
   * - ``in_prchk``, ``in_stc``
     - 3, 1
     - PRCHK and the storage tag check
   * - ``in_user``
     - ``USER_W``
     - Tag that travels with the beat
   * - ``out_valid``, ``out_data``, ``out_last``, ``out_user``
     - 1, 512, 1, ``USER_W``
     - The beat, one cycle later
   * - ``out_guard``
     - 64
     - Running state after this beat, zero above the guard width. It holds while no
       beat is presented.
   * - ``out_tuple``
     - 128
     - Tuple of the sector with ``out_last``, zero above the tuple size except for
       plain metadata kept by the write side
   * - ``out_guard_err``, ``out_app_err``, ``out_ref_err``, ``out_st_err``
     - 1 each
     - Mismatches of the sector, only with ``out_last``

.. list-table:: Parameters of ``smb_pi``
   :header-rows: 1

   * - Parameter
     - Default
     - Effect
   * - ``USER_W``
     - 8
     - Width of the tag that travels with each beat
   * - ``WRITE_SIDE``
     - 0
     - When 1, a sector with ``in_check`` set outputs ``in_tuple`` unchanged as its
       tuple, so the host's tuple is stored after its check. With PI type 0 all 16
       bytes pass, because plain metadata can be 16 bytes in any format. When 0, the
       tuple is always the generated one.

Guard matrices
~~~~~~~~~~~~~~

Each CRC is linear, so the state after a beat is a matrix product over GF(2), with
``D`` the data matrix and ``S`` the state matrix of the format::

    next = D x in_data  XOR  S x seed

The seed is the initial value on a sector's first beat and ``in_guard`` otherwise.
The engine keeps the raw register of each CRC, reflected for 32b and 64b Guard, so
the final XOR is applied only where the guard leaves the engine in a tuple or is
compared. For the compare the final XOR is applied to the stored guard instead, which
keeps it off the XOR trees.

.. list-table:: Guard matrices
   :header-rows: 1

   * - Format
     - ``D``
     - ``S``
     - Inputs per state bit (mean, largest)
     - Bit order
   * - 16b Guard
     - 16 x 512
     - 16 x 16
     - 268, 281
     - Bit 7 of each byte first, shift left
   * - 32b Guard
     - 32 x 512
     - 32 x 32
     - 272, 293
     - Bit 0 of each byte first, shift right
   * - 64b Guard
     - 64 x 512
     - 64 x 64
     - 286, 323
     - Bit 0 of each byte first, shift right

The matrices are constants computed by functions at elaboration. Row r of ``D``
is found by stepping one set bit backwards through the beat with zero data. Row r of
``S`` is not computed separately, because a state bit enters the feedback together
with one of the first bits of the beat, so ``S`` is ``D`` read at the first 16, 32
or 64 bits in the order the CRC takes them. All three trees run on every beat and
``in_pif`` selects the result, so the format select stays off the trees. The
longest tree is 9 levels of two-input XOR.

Checks
~~~~~~

On a last beat with ``in_check`` set, a PI type other than 0 and no escape, the
engine compares the guard whole, the application tag under ``in_appmask``, the
reference tag (types 1 and 2) and the storage tag (with ``in_stc`` set and STS not 0).
Each compare is gated by its PRCHK bit and reported on its own flag. When several
flags are set, you take the first in the order of the check table. The reference tag is the low w
bits of the field and the storage tag the STS bits above them. ``smb_pi_field``
gives both masks from the format and STS, and the engine uses it in the same way as
``smb_h2d``, ``smb_d2h`` and ``smb_ctag``.

``smb_pi_field`` also gives the next sector's expected field for types 1 and 2, with
the storage tag kept and the reference tag incremented within w bits. The increment
is 64 bits wide, because no format has a wider reference tag. An STS above the field
width leaves no reference tag, so the masks never reach past the field.

Latency
~~~~~~~

Every output is registered exactly one cycle after its beat, in every format. The
page commit of ``smb_h2d`` lands two cycles after a page's last clean beat and its
checkpoint snapshot is two stages deep, which covers the cycle in which the metadata
unit sees the staging write and this one. A further stage would let a bad guard in the
last sector of a page arrive after the page has committed. If the trees ever miss the
cycle, the data-only product ``D x in_data`` can move into the staging-write cycle
and leave the latency unchanged. A longer latency needs the commit wait and snapshot
depth to follow it from one parameter and the commit protocol model to be rerun.

At the slow corner, synthesized alone, the engine has 17,120 cells and 718 flops. Its
worst path runs from ``in_data`` through the 64b Guard tree and compare into the
guard error flop, with 17 ps of slack above the synthesis margin.

smb_cq
------

``smb_cq`` takes one completion at a time, reads the SQ head and CQ context (one cycle
each), builds the CQE from tail and phase flops per CQ, and writes it. A completion
that finds its CQ full is held and reads its CQ context again every cycle, so the
fullness check sees a head at most one cycle old. The CQE is posted and its tag freed
once its write address has been issued. Write responses are matched in issue order
through a 16-entry FIFO, which keeps the SQ ID and CID of each CQE write rather than
its tag, because the tag may carry a new command by the time the response returns.
Dwords 0 and 1 of the entry are ``cpl_dw0`` and 0, except where ``cpl_lba`` asks for
the LBA of a successful Zone Append. ``smb_cq`` writes the LBA of every back-end
completion (``bec_lba``) into a 1,024 x 64 RAM at its tag and reads it with the CQ
context, again every cycle while a completion is held. The tag stays in use until its
CQE write is issued, so no later completion rewrites the entry while it is read.

Messages are built in ``smb_cq_irq``, which sees each posted CQE (its vector and
interrupt enable) and hands the parent a message address and data to write when one
is ready. The parent chooses between a CQE and a message for the one write address
channel. Messages come from two sources that take turns, so that a steady stream of
CQEs cannot hold back a PBA or coalescing message. One is an 8-entry queue of per-CQE
messages of open vectors that do not coalesce. The other picks vectors that are
pending, due and unmasked, from a registered eligible set. The coalescing tick is a
parameter (``COAL_TICK``, default 40,000 cycles).

A CQE posted while its vector is closed is not queued. It sets the vector's pending
bit, which the PBA takes over while the vector stays closed, so the CQEs of a closed
vector share one message. A queued entry whose vector closes while it waits is marked
withdrawn, from the mask and MSI-X state sampled in the cycle before, and at the head
of the queue it sets its vector's pending bit instead of starting a message. The
entries of a vector that closed for even one cycle therefore share one message, as a
message under way that is withdrawn does. An entry is also marked seen in the gap
cycle after any message of its vector, which covers it. A seen entry is still sent
while its vector stays open, one message per CQE, but a seen entry that is withdrawn is
dropped, and so is a seen message under way that is withdrawn, so the PBA bit stands
only for CQEs written since the vector's last message.

A message that stands for a vector's PBA or pending bit covers every queued entry of
that vector, because the CQE of each of them was written before the message. This
holds for a message from the picker and for a per-CQE message that clears the vector's
PBA or pending bit. In the gap cycle after such a message's write address is
confirmed, every queue entry of its vector is marked covered, and a covered entry
leaves the head of the queue without a message. An entry queued in the gap cycle
itself is not marked.

A vector is not parked while its own message is read or waits for the write channel,
and a park made in the cycle that message started is dropped, because a message that
goes out covers the pending CQEs, and one that is withdrawn sets the pending bit
again. A coalescing time that runs out in the cycle a message of the vector is
confirmed sets no pending bit, for the same reason.

MSI-X Enable and Function Mask are registered where they enter ``smb_cq``, because the
pending-bit update behind them is too long for a path from the port. In the rest of
this section the MSI-X state is that registered copy, one cycle behind the port.

A message read starts from registers only. The head of the per-CQE queue is sent on
the vector mask, the MSI-X state and ``qsc_stop`` as sampled in the cycle before, which
is how the eligible set sees them too, and the withdrawn mark follows the same sample.
A read started in the first cycle of a quiesce is dropped before its write and clears no
PBA bit.

A message that has been read waits for the write address channel, and it is offered to
``smb_hif`` only while its vector is open. The vector's mask bit and the MSI-X state are
sampled every cycle into one open flag, with the vector held one-hot so that the
sample is a short AND-OR. An address taken by ``smb_hif`` is confirmed in the next
cycle by holding ``aw_valid`` high, and only then does the write take effect here (the
W beat, the response FIFO, the post and the tag free). A message whose open flag has
dropped by then is withdrawn instead, and so is a message that is still waiting when
its vector closes. A withdrawn message sets its pending bit again, so it is parked in
the PBA and sent once the vector opens. A table write that sets a mask bit changes the
flop in the cycle of its response, so a message taken in that cycle is still withdrawn.
The mask cannot gate the take itself, because a path from the mask port to
``aw_valid`` does not fit the port budget of the unit.

Completions pass through this single path, not through per-CQ pending lists, so a
held completion would stop every CQ. The CQ entry reservation made at fetch keeps it
from being held. An Asynchronous Event Request gives its reservation back while it
waits in firmware, and ``smb_ctag`` takes a new one for it before its completion
reaches this path.

smb_be
------

``smb_be`` sends descriptors in the order quiesce, abort SQ, abort tag, data done,
command, and passes back-end completions to ``smb_ctag`` and ``smb_copy``. The
command level takes turns between ``smb_ctag`` and ``smb_copy``. Each cycle it offers its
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

``smb_be`` reports each command descriptor that the back end takes on ``m_desc``, in
the next cycle, with its tag, its urgent bit and the Write-kind bit that came with it
(``sent_valid``). ``smb_err`` starts the tag's age from this report and ``smb_ctag``
pushes a Write's lane from it. A data-done descriptor is reported in the cycle after
its first cycle on ``m_desc``, whether or not the back end takes it in that cycle
(``dd_shown_valid``). A flag beside the output register marks that first cycle. The
unit reads busy while either report is pending.

A back-end completion is registered once and reaches ``smb_ctag`` one cycle after
``s_cpl`` takes it, as ``bec_tag``, ``bec_status`` and ``bec_lba`` (bits 95:32). The
LBA is passed with every completion to ``smb_cq``, which puts it in a CQE only for a
Zone Append that succeeds.

smb_copy
--------

``smb_copy`` holds two Copies at once, each in a bank with its context in flops and a
range memory of its own, and takes Copies from ``smb_ctag`` in admission order while a
bank is free. One list step and one verify step run at a time, each in admission
order, so one Copy can read its list while the other waits on the back end or runs
its verify step.

.. list-table:: Memories of ``smb_copy``
   :header-rows: 1

   * - Memory
     - Size
     - Use
   * - Range memory
     - 2 x 256 x 193 bits
     - SLBA, NLB, expected storage and reference field, ELBAT and ELBATM of each
       range, with parity
   * - Landing buffer
     - 32 x 525 bits
     - Range entry beats in flight, with their byte window
   * - Tuple line FIFO
     - 4 x 522 bits, flops
     - Rebuilt tuple lines waiting for their write

.. list-table:: Submodules of ``smb_copy``
   :header-rows: 1

   * - Module
     - Contents
   * - ``smb_copy_list``
     - The list step: walker pages, entry reads, the landing buffer, restart and
       drain
   * - ``smb_copy_parse``
     - Byte realigner, entry fields and the entry checks in three stages
   * - ``smb_copy_verify``
     - The verify step: DRAM reads, one ``smb_pi``, destination checks and tuples,
       tuple writes

The list step issues an entry read only when the landing buffer has room for all of
its beats, because host read data is never held back. The parser takes one entry per
cycle from the realigner, which holds up to two beats, so an entry that straddles
two beats or two pages costs nothing extra. The entry checks compare 64-bit values in
32-bit halves over two stages, and the running total saturates past MCL.

The verify step reads, for each 64-byte tuple line, the line and then the data of its
four or eight sectors on one read ID, so the DRAM returns them in order and no data
buffer is needed. A line's reads go out only when a place in the tuple line FIFO is
kept for it. The range memory is read ahead into a two-entry FIFO of per-sector
expectations. ``smb_pi`` computes the guard and runs the source checks, and the
destination checks and the generated tuple are built beside it from its outputs. The
step ends once every read has returned its last beat and every tuple write its
response.

Descriptors leave through a two-entry FIFO. The range descriptors and the source
command descriptor of a Copy go out as one group that a stop does not split, and
every output to another unit comes from a register.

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
     - Cycle at which the back end took each tag's command descriptor on ``m_desc``
   * - Error log
     - 32 x 64 bits, flops
     - Entries waiting for firmware

The sequence moves through load, ready, drain, descriptor, wait for the quiesce
completion, clear and finish. The drain and clear states go on only after every unit
has read idle for four cycles in a row while ``qsc_stop`` is high. A unit can hand its
last event to another a cycle before the receiver reads busy, so one cycle with every
unit idle is not enough. ``qsc_clear`` is a register, set in the cycle after the clear
state saw that run, so it comes in the finish state and in the same cycle as the
CSTS.RDY update. Each of the ten event sources and the timeout sweep has
a one-entry stage, and these stages and the lost-event record are picked round robin
into the log. A source whose stage is still full when its next event comes loses that
event, and the loss is counted into the lost-event record. The count saturates,
because a wrap to zero would also drop its own record. The queue context merges its
four event sources into its one stage in the same way, one event per source, and
passes the number it loses each cycle on ``ev_lost``. That number is added to the same
record, so firmware sees these losses in the 7Fh entry like any other.

The sweep reads one issue time per interval and does not read the next until the log
entry of the previous timeout has left, so no timeout is lost. A tag issued or freed
while it is being read is skipped for that round. A register bit per tag records that
the back-end completion has arrived, and such a tag is not checked again. A back-end
completion in the cycle of the check also cancels the timeout. A timeout gives a
registered ``tmo_valid`` pulse to ``smb_ctag`` one cycle after the check, which stops
the command, besides its abort-tag request and its log entry.

Abort-tag requests from timeouts and from Abort stops wait in a pending bit per tag
(1,024 flops) and are picked one at a time, round robin over 32 groups of 32 tags. A
stop that arrives before the tag's command descriptor has been taken waits until it is,
and a pending bit is cleared when its tag is freed. A timeout marks its tag as aborted
at once, so the stop it causes later does not request a second abort-tag.

smb_hif
-------

``smb_hif`` shares ``m_axi`` among its clients. Three read clients (fetch, list and
streams) are granted with an urgent fetch read first and the others round robin,
under the token bucket. The bucket is an 18-bit signed balance. The read grant is
picked from the held requests and registered, so a client sees its ready one cycle
after it raised its request, and no ready depends on a client input. A client with a
grant outstanding is left out of the next pick, and the bucket and the room in the
address FIFO are charged at the pick. A grant whose request was withdrawn (a quiesce)
moves nothing. ``pace_depth`` is sampled into a register, so a new depth takes effect
one cycle after its write. Two write clients
(device-to-host data and CQ) are granted round robin on the address channel, and a
small FIFO of granted clients keeps the data beats in address order. A CQ address is
taken only while the address FIFO is empty, so it is at the head in the next cycle.
There it is shown on ``m_axi`` if ``c_aw_valid`` is still high, and otherwise removed
without being shown. The confirmation enters the order FIFO and the count of
outstanding writes, and no other address is taken in that cycle. The CQ client keeps
its turn while it waits for the empty FIFO, and the data client is not granted in that
time. Read data and
write responses are registered once and routed by ID. ``idle`` is high when no read
and no write is outstanding.

``smb_hif`` also holds the reset gates of the buffer-DRAM port. ``smb_h2d`` and
``smb_d2h`` drive their DRAM valids from registers, and ``smb_hif`` passes each one
through an AND with ``rst_n`` and drives ``m_dram_rready`` and ``m_dram_bready`` as
``rst_n``. The gates sit in this small unit because the large units are laid out with
no path from an input straight to an output.

The buffer-DRAM channels have two clients each. ``smb_h2d`` and ``smb_copy`` share the
write address channel, and ``smb_d2h`` and ``smb_copy`` the read address channel. The
client shown on a channel is chosen by a register, which rests on the data unit while
``smb_copy`` does not ask, so a lone data-unit address passes in the cycle it is
offered. While both ask, they take turns, and a shown address is held until taken. An
8-entry FIFO of write-address owners, pushed at each write-address handshake, gives
the write data channel to the client of the oldest burst whose data has not all
passed, so write data follows address order. Write responses and read data are
routed by ID (0 and 1 to ``smb_h2d``, 2 to ``smb_copy``, 0 to 7 to ``smb_d2h`` and 8 to
``smb_copy``). The DRAM must take a write address without waiting for its data.
