Samburu-NVMe interface specification
====================================

Samburu-NVMe is the NVMe 2.0 host-interface controller of a PCIe Gen5 x4 SSD. It
fetches submission queue entries (SQEs) from host memory, hands Read, Write and
Flush commands to the back end as descriptors, moves their data between host
memory and buffer DRAM, and posts completion queue entries (CQEs) and MSI-X
messages. Admin commands go to firmware through a mailbox. This document specifies
what you see at the ports and registers of ``smb_top``. It is written so that a
reference model and tests can be built from it alone. Field positions that the RTL
and the testbench share are in ``rtl/smb_defs.vh``, and the register offsets and
fields that software uses are in ``sw/smb_regs.h``.

The block follows NVM Express Base Specification 2.0 and the NVM Command Set
Specification for the controller registers, doorbells, SQE and CQE layouts, phase
tags, PRP rules, the Read, Write and Flush opcodes and the generic status codes.
Where this document is silent, those specifications apply.

Clock and reset
---------------

The block has one clock, ``clk`` (400 MHz), and one synchronous active-low reset,
``rst_n``. Every control register is reset by ``rst_n``. Memory contents are not
reset and are never read before they are written.

While ``rst_n`` is low, no port accepts a transfer: every ready output is low, and
no valid output is high. The first cycle after ``rst_n`` rises is an ordinary cycle.
A register access that starts in that cycle completes normally.

``rst_n`` resets the whole block, including the consumed-credit count. You must
therefore reset the bridge's AXI ports, the buffer-DRAM port and the back end (its
tags and its credit total) together with the block, and hold each of them in reset
until all of them are. A reset of the block alone in mid-traffic leaves a partly
sent host write burst and the back end's credit total out of step with the block,
and is not supported.

Ports
-----

.. list-table:: Ports of ``smb_top``
   :header-rows: 1

   * - Port group
     - Direction
     - Description
   * - ``clk``, ``rst_n``
     - in
     - Clock and synchronous active-low reset
   * - ``s_axi_*``
     - slave
     - AXI4, 32-bit data, 16-bit address, 4-bit ID. BAR0 of the function.
   * - ``m_axi_*``
     - master
     - AXI4, 512-bit data, 64-bit address, 5-bit ID. Host reads and writes and MSI-X
       messages. ``m_axi_ruser`` is one poison bit per read beat.
   * - ``s_apb_*``
     - slave
     - APB, 32-bit data, 16-bit address. Firmware registers.
   * - ``fw_irq``
     - out
     - Level interrupt to firmware
   * - ``cfg_bus_master_en``
     - in
     - Bus master enable of the PCIe function. While low, no request starts on ``m_axi``.
   * - ``cfg_msix_enable``, ``cfg_msix_func_mask``
     - in
     - MSI-X Enable and Function Mask of the MSI-X capability
   * - ``m_desc_valid``, ``m_desc_ready``, ``m_desc_data[127:0]``
     - out
     - Descriptor stream to the back end
   * - ``s_cpl_valid``, ``s_cpl_ready``, ``s_cpl_data[31:0]``
     - in
     - Completion stream from the back end
   * - ``be_credit_limit[31:0]``
     - in
     - Total 64-byte blocks the back end has authorized since reset
   * - ``m_dram_*``
     - master
     - AXI4, 512-bit data, 40-bit address, 4-bit ID. Buffer DRAM.

Every AXI burst the block issues is INCR with a size of 64 bytes (``*size`` = 6).
Host bursts never cross a 4 KiB boundary. ``m_axi_rready`` and ``m_axi_bready`` are
high in every cycle outside reset, so the host side never sees read data or a write
response held back. ``m_dram_rready`` and ``m_dram_bready`` are likewise high.

Host registers (BAR0)
---------------------

BAR0 is 16 KiB. Registers are 32 bits wide, and 64-bit registers are accessed as two
32-bit halves. A read of an unmapped address returns 0 and a write to one is
ignored. Every access gets an OKAY response, except a WRAP burst, which gets SLVERR.

.. list-table:: BAR0 map
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x0000
     - CAP
     - RO
     - see below
     - Controller capabilities (64 bits)
   * - 0x0008
     - VS
     - RO
     - 0x0002_0000
     - Version 2.0
   * - 0x000C
     - INTMS
     - RO
     - 0
     - Not used with MSI-X, reads 0
   * - 0x0010
     - INTMC
     - RO
     - 0
     - Not used with MSI-X, reads 0
   * - 0x0014
     - CC
     - RW
     - 0
     - Controller configuration
   * - 0x001C
     - CSTS
     - RO
     - 0
     - Controller status
   * - 0x0020
     - NSSR
     - RO
     - 0
     - Subsystem reset is not supported
   * - 0x0024
     - AQA
     - RW
     - 0
     - Admin queue sizes (0-based): ASQS [11:0], ACQS [27:16]
   * - 0x0028
     - ASQ
     - RW
     - 0
     - Admin SQ base (64 bits, bits 11:0 read as 0)
   * - 0x0030
     - ACQ
     - RW
     - 0
     - Admin CQ base (64 bits, bits 11:0 read as 0)
   * - 0x1000 + 8y
     - SQyTDBL
     - WO
     - --
     - SQ y tail doorbell, y = 0 to 128
   * - 0x1004 + 8y
     - CQyHDBL
     - WO
     - --
     - CQ y head doorbell, y = 0 to 128
   * - 0x2000 + 16v
     - MSI-X table
     - RW
     - address and data unknown, mask 1
     - Vector v = 0 to 127
   * - 0x3000
     - PBA
     - RO
     - 0
     - Pending bits of vectors 0 to 127 (16 bytes)

.. list-table:: CAP fields
   :header-rows: 1

   * - Bits
     - Field
     - Value
   * - 15:0
     - MQES
     - 16,383 (16,384 entries per queue)
   * - 16
     - CQR
     - 1 (queues must be physically contiguous)
   * - 18:17
     - AMS
     - 01b (weighted round robin with urgent priority class)
   * - 31:24
     - TO
     - 20 (10 seconds)
   * - 35:32
     - DSTRD
     - 0 (4-byte doorbell stride)
   * - 44:37
     - CSS
     - 01h (NVM command set)
   * - 51:48
     - MPSMIN
     - 0 (4 KiB)
   * - 55:52
     - MPSMAX
     - 0 (4 KiB)

CC holds EN [0], CSS [6:4], MPS [10:7], AMS [13:11], SHN [15:14], IOSQES [19:16] and
IOCQES [23:20]. MPS must be 0 and IOSQES and IOCQES must be 6 and 4. CSS, MPS and
AMS are taken when EN is written to 1. CSTS holds RDY [0], CFS [1] and SHST [3:2].

Beats of one write burst are applied in order, so two writes to one register in a
burst leave the value of the second. A read and a write of one register in the same
cycle return the value from before the write. The read and write channels are
independent, and the order between a read and a write that are in flight at the
same time is free.

Doorbells
---------

A doorbell write beat with any byte strobe set takes bits 15:0 of the data as the new
value. Doorbells read as 0. A doorbell write is checked as follows, and a failing
write is ignored and logged (see Error log).

* A doorbell of a queue that has not been created is an invalid doorbell register
  (error-log code 0x01).
* A value not below the queue size is an invalid doorbell write value (code 0x02).
* A CQ head doorbell that advances the head past the entries posted and not yet
  consumed is an invalid doorbell write value (code 0x02).

An SQ tail doorbell and a fetch of the same SQ can meet in one cycle. The fetch uses
the tail as it stood before the doorbell, and the doorbell is always seen by the next
fetch decision of that SQ. No entry is fetched twice and no entry is left behind.

A CQ head doorbell and a CQE post on the same CQ in one cycle are both applied. The
fullness check of the next post uses the new head.

MSI-X table and PBA
-------------------

Each table entry is 16 bytes: message address low and high, message data, and vector
control (bit 0 is the mask, reset to 1). The mask bits and the PBA are registers and
read their reset values from the first cycle after reset. A vector whose mask bit or
the function mask is set, or that is used while MSI-X is disabled, gets its PBA bit
set instead of a message. When the vector is unmasked with its PBA bit set, and MSI-X
is enabled and the function unmasked, the message is sent and the PBA bit clears.

A table write and a message of the same vector in the same cycle are ordered with the
message first, so the message uses the old address and data.

Firmware registers (APB)
------------------------

The APB port is for firmware. ``s_apb_pready`` is high in the access phase unless the
register is waiting for the block (a queue operation, move or completion that is
still being handed over). ``s_apb_pslverr`` is always low. An unmapped read returns 0.

.. list-table:: APB map
   :header-rows: 1

   * - Offset
     - Name
     - Description
   * - 0x0000
     - ID
     - Block identifier, 0x534D_4201
   * - 0x0004
     - IRQ_STATUS
     - Interrupt causes: mailbox not empty [0], move done [1], Abort answer [2],
       error log not empty [3], queue operation done [4], CC change [5]. Bits 0 and 3
       follow their FIFOs. The others are set by their event and cleared by writing 1.
   * - 0x0008
     - IRQ_ENABLE
     - Same bits. ``fw_irq`` is high while any enabled cause is set.
   * - 0x000C
     - CTRL_STATUS
     - CC.EN [0], CSTS.RDY [1], CSTS.CFS [2], CSTS.SHST [5:4], CC.SHN [9:8]
   * - 0x0100
     - MBX_STATUS
     - Number of admin commands waiting [4:0]
   * - 0x0104
     - MBX_TAG
     - Tag of the oldest waiting admin command [9:0]
   * - 0x0108
     - MBX_POP
     - Writing removes the oldest admin command
   * - 0x0140 + 4i
     - MBX_SQE
     - Dword i (0 to 15) of the oldest admin command
   * - 0x0200, 0x0204
     - QOP_BASE
     - Queue base address, low and high
   * - 0x0208
     - QOP_SIZE
     - Queue size, 0-based [13:0]
   * - 0x020C
     - QOP_ATTR
     - CQ binding [7:0], priority class [9:8], interrupt vector [22:16], interrupts enabled [24]
   * - 0x0210
     - QOP_CMD
     - Operation [2:0] (1 create CQ, 2 create SQ, 3 delete SQ, 4 delete CQ), queue ID [15:8].
       Writing starts the operation.
   * - 0x0214
     - QOP_STATUS
     - Busy [0], done [1] (write 1 to clear), status [6:4]
   * - 0x0400 + 16n
     - NS table
     - Namespace n+1 (n = 0 to 15): size in LBAs, low (+0) and high (+4), and format
       (+8): valid [0], 4 KiB LBA [1], 8-byte metadata [2], PI type [5:4]
   * - 0x0500, 0x0504
     - DATA_BASE
     - Buffer-DRAM base of the data slots (40 bits, bits 16:0 must be 0)
   * - 0x0508, 0x050C
     - META_BASE
     - Buffer-DRAM base of the metadata slots (40 bits, bits 10:0 must be 0)
   * - 0x0510
     - PACE_DEPTH
     - Read pacing depth in beats [15:0], reset 32, 0 disables pacing
   * - 0x0514
     - CMD_TIMEOUT
     - Back-end command timeout in cycles, reset 0 (disabled)
   * - 0x0518
     - SWEEP_INTERVAL
     - Cycles between two timeout checks [15:0], reset 1,024
   * - 0x0520
     - COAL
     - Aggregation threshold [7:0] and aggregation time [15:8] (0-based, as in Set Features)
   * - 0x0524
     - ARB
     - Arbitration burst [2:0], low [15:8], medium [23:16] and high [31:24] priority weights
   * - 0x0530 + 4k
     - COAL_DISABLE
     - One coalescing-disable bit per vector, k = 0 to 3
   * - 0x0600
     - MOVE_TAG
     - Tag of the admin command whose data is moved [9:0]
   * - 0x0604
     - MOVE_OFFSET
     - Byte offset in the command's data and in its DRAM slot
   * - 0x0608
     - MOVE_LEN
     - Bytes to move
   * - 0x060C
     - MOVE_CMD
     - Direction [0] (0 slot to host, 1 host to slot). Writing starts the move.
   * - 0x0610
     - MOVE_DONE
     - Oldest move result: valid [31], status [26:16], tag [9:0]. Reading removes it.
   * - 0x0700
     - CPL_TAG
     - Tag of the admin command to complete [9:0]
   * - 0x0704
     - CPL_DW0
     - Dword 0 of its CQE
   * - 0x0708
     - CPL_STATUS
     - SC [7:0], SCT [10:8]. Writing submits the completion.
   * - 0x0800
     - ABORT_REQ
     - SQ ID [7:0], CID [31:16]. Writing submits the request.
   * - 0x0804
     - ABORT_ANS
     - Valid [31], found [0]. Reading clears valid.
   * - 0x0900
     - ELOG_STATUS
     - Entry waiting [0]
   * - 0x0904, 0x0908
     - ELOG_DATA
     - Oldest error-log entry, low and high words
   * - 0x090C
     - ELOG_POP
     - Writing removes the oldest entry

Admin commands
--------------

Admin SQEs are fetched like any other and placed in a 16-entry mailbox with their
tag. The admin SQ is fetched only while fewer than 16 admin commands are in flight,
so the mailbox never overflows. The block performs no checks on admin commands.
Firmware reads the SQE, pops it, and then acts on it.

Data of an admin command is moved by firmware through its tag's DRAM slot. Firmware
writes MOVE_TAG, MOVE_OFFSET, MOVE_LEN and MOVE_CMD. The block walks the command's
PRP1 and PRP2 from the given offset and moves the bytes between the host and the
slot at the same offset. A move must end at the end of the command's data buffer,
because the block decides from the move's end whether PRP2 is a page or a list
pointer. A buffer that spans more than two pages is therefore moved whole. A move
neither reserves nor consumes back-end credit. Its
result appears in MOVE_DONE only after every write response of the move is back, so
a completion that firmware writes after the move-done can never pass the data.

Firmware ends every admin command by writing CPL_TAG, CPL_DW0 and CPL_STATUS. The
CQE is posted on the admin CQ with that status and dword 0.

Queue creation and deletion are done by firmware through QOP registers after it has
checked the admin command. The status field of QOP_STATUS is 0 for success, 1 for an
invalid queue ID, 2 for an invalid CQ, 3 for an invalid queue size, 4 for a CQ still
bound to an SQ and 5 for an invalid interrupt vector. Delete SQ stops fetching from
the SQ at once, drops its fetch reads still in flight, sends one abort-SQ descriptor,
and reports done only when every command of the SQ has completed. A doorbell to an
SQ that is being deleted is accepted and has no effect.

I/O commands
------------

Read (02h), Write (01h) and Flush (00h) are supported. Each fetched I/O command is
checked in the order below, and the first failing check completes it at once with
the status shown and no descriptor. A broadcast Flush (NSID FFFFFFFFh) is not
supported.

.. list-table:: Admission checks
   :header-rows: 1

   * - Check
     - Status (SCT/SC)
   * - Opcode is not Read, Write or Flush
     - 0/01h Invalid Command Opcode
   * - FUSE is not 0
     - 0/02h Invalid Field in Command
   * - NSID is not 1 to 16, or the namespace is not valid
     - 0/0Bh Invalid Namespace or Format
   * - SLBA + NLB + 1 exceeds the namespace size
     - 0/80h LBA Out of Range
   * - The transfer is longer than 128 KiB (MDTS)
     - 0/02h Invalid Field in Command
   * - PSDT is not 0 (SGL)
     - 0/02h Invalid Field in Command
   * - PRP1 bits 1:0, or a PRP2 or list entry offset, are not 0
     - 0/13h PRP Offset Invalid
   * - PRACT is 0 on a namespace with protection information
     - 0/02h Invalid Field in Command

A command that passes sends a command descriptor to the back end at once, before any
data moves. The command's data occupies byte offsets 0 to (NLB+1) times the LBA size
minus 1 of its tag's data slot.

Data pointers
-------------

PRP1 may have any dword-aligned offset. PRP2 is the second page pointer when the
transfer ends within the page after PRP1's page, and otherwise a list pointer. The
last entry of a list page is a pointer to the next list page exactly when more
entries are needed after it. Host pages are 4 KiB. Every page entry other than PRP1,
and every chain pointer, must have bits 11:0 clear, and a PRP2 list pointer must have
bits 2:0 clear. Otherwise the command fails with PRP Offset Invalid, at the first page
that needs the bad pointer, so pages before it may already have moved. List entries
are read 64 bytes at a time with ID 24, ahead of need.
A list read that returns an error or poison is retried once, and a second failure
fails the command with Data Transfer Error.

Host memory traffic
-------------------

Each requester has its own ID on ``m_axi``, so its data returns in order and its
writes complete in order.

.. list-table:: ``m_axi`` ID map
   :header-rows: 1

   * - ID
     - Use
   * - 0 to 6
     - SQE fetch reads, normal slots
   * - 7
     - SQE fetch reads, urgent slot
   * - 8 to 15
     - Write data reads, host-to-device streams 0 to 7
   * - 16 to 19
     - Read data writes, device-to-host contexts 0 to 3
   * - 20
     - CQE writes and MSI-X messages
   * - 24
     - PRP list reads

A fetch read is at most 512 bytes and never crosses the end of the queue or a 4 KiB
boundary. A data read is at most 512 bytes. A data write is at most 4 KiB and never
crosses a 4 KiB boundary. A CQE write is one beat whose strobes select the 16 bytes
of the entry, and an MSI-X message is one beat whose strobes select its 4 bytes.
Because CQE writes and MSI-X messages share ID 20, a message never passes the CQE it
announces. Every data write of a command has its write response before the command's
CQE write starts.

Reads are paced by a token bucket that gains one beat per cycle up to PACE_DEPTH.
Every read is charged its beats. A normal read waits until the bucket holds its
beats. An urgent fetch read is issued at once, even if that drives the bucket
negative. Urgent fetch reads go ahead of all other reads.

SQE reads that return an error or poison are retried once. A second failure sets
CSTS.CFS.

Back end
--------

Descriptors
~~~~~~~~~~~

.. list-table:: Descriptor fields (``m_desc_data``)
   :header-rows: 1

   * - Bits
     - Field
     - Types
   * - 3:0
     - Type: 1 command, 2 data done, 3 abort tag, 4 abort SQ, 5 quiesce
     - all
   * - 13:4
     - Tag
     - command, data done, abort tag
   * - 21:14
     - Opcode
     - command
   * - 25:22
     - NSID minus 1
     - command
   * - 26
     - FUA
     - command
   * - 27
     - 4 KiB LBA
     - command
   * - 29:28
     - PI type
     - command
   * - 30
     - Urgent: the SQ is in the urgent class and weighted round robin is selected
     - command
   * - 95:32
     - SLBA
     - command
   * - 111:96
     - NLB (0-based)
     - command
   * - 43:32
     - 64-byte blocks consumed
     - data done
   * - 58:48
     - Status {SCT, SC}
     - data done
   * - 39:32
     - SQ ID
     - abort SQ
   * - 63:32
     - Consumed-credit count
     - quiesce

Completions
~~~~~~~~~~~

``s_cpl_data`` carries the tag [9:0], a quiesce flag [10] and a status {SCT, SC}
[26:16]. ``s_cpl_ready`` is high in every cycle outside reset. The back end must keep
these rules:

* It answers every command descriptor with exactly one completion.
* A Read's successful completion means its data (and, with protection information,
  its tuples) is in the tag's slots.
* A Write's completion may come before or after its data-done descriptor. The command
  completes when both have arrived.
* After a quiesce descriptor it answers with a completion whose quiesce flag is set.
  No completion of an earlier tag follows it.

While a quiesce runs, the block drops the command, data-done and abort descriptors
that are still waiting to be sent, and drops every completion other than the quiesce
completion. The quiesce descriptor tells the back end that all tags are dead.

Buffer-DRAM slots
~~~~~~~~~~~~~~~~~

Each tag owns a 128 KiB data slot at DATA_BASE + tag x 128 KiB and a 2 KiB metadata
slot at META_BASE + tag x 2 KiB. Byte x of a command's data is at offset x of its
data slot, and the 8-byte tuple of sector i is at offset 8i of its metadata slot.
Writes to DRAM use ID 0 for data and 1 for metadata. Reads use ID c for data and 4 + c
for metadata, where c is the device-to-host context.

Credit
~~~~~~

The block counts the 64-byte blocks it has written to DRAM for Write commands, data
and metadata alike, in a 32-bit consumed count that only ``rst_n`` resets. A Write
enters a host-to-device stream only when ``be_credit_limit`` minus the consumed
count minus the blocks reserved by other commands, as a signed 32-bit difference,
covers its whole data and metadata. Because the limit is absolute, a lost or repeated
update of it changes nothing. Blocks of a page that fails are never written and never
counted. A credit limit update and a drain of a block in the same cycle are both
applied, and the comparison in that cycle uses the old values. Admin moves neither
reserve nor consume credit.

Every Write gets exactly one data-done descriptor. It is sent when the last block has
drained and every DRAM write response of the command is back, or, for a command that
failed or was stopped, when its remaining committed data has been skipped and every
DRAM write response of it is back. It carries the blocks consumed and the status.

Protection information
----------------------

A namespace may have protection information of type 1, 2 or 3 with 512-byte or
4 KiB sectors and an 8-byte tuple per sector in a separate metadata buffer. The
guard is the CRC-16 of T10 DIF (polynomial 8BB7h, initial value 0). The tuple holds
the guard (bytes 0-1), the application tag (bytes 2-3) and the reference tag
(bytes 4-7), each big endian.

With PRACT set, the block generates tuples on Writes (application tag from ELBAT,
reference tag from EILBRT plus the sector index for types 1 and 2, EILBRT for type 3)
and writes them to the metadata slot. On Reads it checks the tuples from the metadata
slot as PRCHK asks and strips them, so the host receives data only. A Read whose
check fails completes with End-to-end Guard Check Error (2/82h), Application Tag
Check Error (2/83h) or Reference Tag Check Error (2/84h), the first found. Its data is
still written to the host, because a failed Read's buffer is undefined. Checks are
skipped for a sector whose application tag is FFFFh (types 1 and 2) or whose
application tag is FFFFh and reference tag FFFFFFFFh (type 3).

Commands with PRACT clear on a namespace with protection information are refused at
admission.

Completions and interrupts
--------------------------

Every fetched command yields exactly one CQE, on the CQ its SQ is bound to. The CQE
holds dword 0 (0 for I/O commands), the SQ head, the SQ ID, the CID, the phase tag
and the status. The SQ head is one past the last entry of that SQ that was received
without error, in queue order. It never points past an entry that has not arrived,
so the host never sees a slot as free before its SQE has been read.

One CQ entry is reserved for each SQE when it is fetched, so a CQE is never held for
room and a full CQ stops only the SQs bound to it. The CQ is full when its tail plus
one equals the host's head. The phase tag of a new CQ starts at 1 and inverts each
time the tail wraps.

After a CQE on a CQ with interrupts enabled, its vector sends an MSI-X message, one
per CQE, unless the vector coalesces. A vector coalesces when it is not vector 0, its
COAL_DISABLE bit is 0 and the aggregation time in COAL is not 0. A coalescing vector
sends its message when the CQEs since its last message exceed the aggregation
threshold (0-based, so 0 means every CQE), or when the aggregation time has passed
since the first CQE after its last message. Time is counted in units of 100 us
(40,000 cycles) on a free-running tick, so the delay lies between the set time minus
one unit and the set time. A full CQ does not hold this message back. A message
covers every CQE whose write was issued before it, so on a coalescing vector or
while a vector is masked, several CQEs give one message.

Error log and status codes
--------------------------

Every error event writes an 8-byte entry to the 32-entry error-log FIFO: code [7:0],
queue ID [15:8], tag [25:16] and information [63:32]. Events that cannot enter the
FIFO are counted, and the count is written to the log as an entry with code 7Fh and
the number lost in its information field.

.. list-table:: Error cases
   :header-rows: 1

   * - Case
     - Effect
     - Status in the CQE
     - Log code
   * - Doorbell of a queue that does not exist
     - Write ignored
     - --
     - 01h
   * - Doorbell value out of range
     - Write ignored
     - --
     - 02h
   * - SQE read error or poison, first time
     - Read retried
     - --
     - 10h
   * - SQE read error or poison, second time
     - CSTS.CFS set
     - --
     - 11h
   * - PRP list read error or poison
     - Retried once, then the command fails
     - 0/04h Data Transfer Error
     - 12h, 13h
   * - Write data read error or poison, first time
     - Page rolled back and refetched
     - --
     - 20h
   * - Write data read error or poison, second time
     - Command fails
     - 0/04h Data Transfer Error
     - 21h
   * - Host write error on Read data
     - Command fails
     - 0/04h Data Transfer Error
     - 22h
   * - DRAM write error
     - Command fails
     - 0/04h Data Transfer Error
     - 23h
   * - DRAM read error
     - Command fails
     - 0/04h Data Transfer Error
     - 24h
   * - PI check failure on a Read
     - Command fails, data still sent
     - 2/82h, 2/83h or 2/84h
     - 25h
   * - CQE write error
     - CSTS.CFS set
     - --
     - 30h
   * - MSI-X write error
     - Logged only
     - --
     - 31h
   * - Back-end command timeout
     - Abort-tag descriptor, tag kept until the back end completes it
     - status from the back end
     - 40h
   * - Context memory parity error
     - CSTS.CFS set, fetching and posting stop
     - --
     - 50h

Enable, disable and shutdown
----------------------------

When CC.EN is written to 1 while CSTS.RDY is 0, the admin queues are loaded from AQA,
ASQ and ACQ and CSTS.RDY rises.

When CC.EN is written to 0, the block quiesces in this order:

1. Fetching stops at once, and no new write burst (CQE, MSI-X or data) starts on
   ``m_axi`` or ``m_dram``.
2. A burst whose address was accepted still sends all its data beats. Where its data
   will not come, the beats carry zero strobes.
3. Reads still in flight are dropped as they return, and every outstanding write
   response on both masters is awaited.
4. A quiesce descriptor carrying the consumed-credit count tells the back end that
   every tag is dead. Its quiesce completion ends the back-end side.
5. Queue state, the tag pool, the CID table, the credit reservations and the CQ
   reservations are reset, and then CSTS.RDY falls.

No host write starts after CSTS.RDY has fallen. A CQE still waiting for its data's
write responses when CC.EN is cleared is dropped. The consumed count is not reset,
because the back end's limit is counted from the hardware reset.

Writing CC.SHN to a nonzero value while enabled sets CSTS.SHST to 01b, runs the same
sequence and then sets CSTS.SHST to 10b with CSTS.RDY still 1.

Requests that meet on one resource
----------------------------------

.. list-table:: Outcomes
   :header-rows: 1

   * - Requests
     - Outcome
   * - SQ tail doorbell and a fetch of that SQ
     - See Doorbells. No entry is fetched twice or left behind.
   * - CQ head doorbell and a CQE post on that CQ
     - Both applied. The next fullness check uses the new head.
   * - Two BAR0 writes to one register in one burst
     - Applied in beat order
   * - BAR0 read and write of one register in one cycle
     - The read returns the old value
   * - MSI-X table write and a message of that vector
     - The message uses the old entry
   * - Delete SQ and a doorbell to that SQ
     - The doorbell is accepted and ignored
   * - Credit limit update and a drain in the same cycle
     - Both applied. The credit check in that cycle uses the old values.
   * - Back-end completion and an Abort for the same tag
     - The completion wins if it arrives first. Abort is not built yet.
   * - CC.EN clear and a CQE waiting for write responses
     - The CQE is dropped. Its data writes complete.
   * - Reads and writes in flight on BAR0 at the same time
     - Order is free

Protocol models
---------------

The host-to-device page protocol and the staging pointer rules were model-checked
before the staging RTL was written. ``make model`` runs both models, outside CI.

.. list-table:: Model results (``make model``)
   :header-rows: 1

   * - Model
     - Size
     - Result
   * - ``page_protocol``
     - One stream, two Write commands of two pages of two beats, a 4-entry segment,
       up to two failed beats, stops of either command at any time, credit window
       of one command, CC.EN cleared at any time
     - No error in 157,359 states
   * - ``staging_pipeline``
     - One command of three pages of two beats, a 4-entry segment, every
       same-cycle combination of arrival (clean, failed or dropped), drain, read
       issue and stop
     - No error in 475 states

The models check that no failed beat is drained or counted as credit, that every
committed beat is drained exactly once and in order, that each command gets exactly
one data-done and one completion, that credit is never used beyond what the back end
has authorized, and that no state other than the finished one is stuck.

The first run of the pipeline model found that the drop count could exceed the
segment depth. A rollback turns every beat in flight into a drop, and a refetch
issued at once adds a new read on top. The design therefore counts reads whose beats
will be dropped against the stream's eight outstanding reads and its staging room.
The same rules fixed these decisions:

* A stopped or failed Write never writes more of its data to DRAM. Its committed
  beats are skipped when the drain reaches them.
* Data-done is sent only after every DRAM write response of the command, and the tag
  is freed only after that.
* The next command enters a stream only when no read of the previous one is in
  flight, dropped reads included.
* When CC.EN is cleared, committed but undrained data is discarded, reads in flight
  are dropped, and the reservations are cleared only after the quiesce completion.

The models leave out several streams sharing the drain, protection information
checkpoints (a guard failure is modeled as a failed beat at the end of its page),
wrap of the 32-bit credit counters, and Abort's CID lookup.
