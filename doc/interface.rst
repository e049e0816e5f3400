Samburu-NVMe interface specification
====================================

Samburu-NVMe is the NVMe 2.0 host-interface controller of a PCIe Gen5 x4 SSD. It
fetches submission queue entries (SQEs) from host memory, hands Read, Write and
Flush commands to the back end as descriptors, moves their data between host
memory and buffer DRAM, and posts completion queue entries (CQEs) and MSI-X
messages. Admin commands go to firmware through a mailbox. This document specifies
what you see at the ports and registers of ``smb_top``, fully enough for you to
write a reference model and tests from it alone. Field positions that the RTL and
the testbench share are in ``rtl/smb_defs.vh``, and the register offsets and fields
that software uses are in ``sw/smb_regs.h``. The internal units are described in
the microarchitecture document beside this one.

The block follows NVM Express Base Specification 2.0 and the NVM Command Set
Specification for the controller registers, doorbells, SQE and CQE layouts, phase
tags, PRP rules, the Read, Write and Flush opcodes and the generic status codes.
Where this document is silent, those specifications apply. Features that the block
does not support are listed under Limitations.

Clock and reset
---------------

The block has one clock, ``clk`` (400 MHz), and one synchronous active-low reset,
``rst_n``. Control registers are reset by ``rst_n``. Memory contents are not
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
     - APB3, 32-bit data, 16-bit address. Firmware registers.
   * - ``fw_irq``
     - out
     - Level interrupt to firmware
   * - ``cfg_bus_master_en``
     - in
     - Bus master enable of the PCIe function. It is sampled once, so a request can
       still start in the cycle it falls, and none starts after that while it is low.
   * - ``cfg_msix_enable``, ``cfg_msix_func_mask``
     - in
     - MSI-X Enable and Function Mask of the MSI-X capability
   * - ``m_desc_valid``, ``m_desc_ready``, ``m_desc_data[127:0]``
     - out
     - Descriptor stream to the back end
   * - ``s_cpl_valid``, ``s_cpl_ready``, ``s_cpl_data[95:0]``
     - in
     - Completion stream from the back end
   * - ``be_credit_limit[31:0]``
     - in
     - Total 64-byte blocks the back end has authorized since reset
   * - ``m_dram_*``
     - master
     - AXI4, 512-bit data, 40-bit address, 4-bit ID. Buffer DRAM.

Every AXI burst the block issues is INCR with a size of 64 bytes (``*size`` = 6).
``m_axi_rready``, ``m_axi_bready``, ``m_dram_rready`` and ``m_dram_bready`` are high
in every cycle outside reset, so you never see read data or a write response held
back by the block.

Host registers (BAR0)
---------------------

BAR0 is 16 KiB. Registers are 32 bits wide, and 64-bit registers are accessed as two
32-bit halves. The decode uses all 16 address bits, so offsets from 0x4000 up are
unmapped. A read of an unmapped address returns 0 and a write to one is ignored.

An INCR burst steps the address by the beat size, and a narrow beat reaches the
register that holds its bytes. A FIXED burst repeats the same address. A WRAP burst
gets SLVERR on every read beat (with data 0) or on its write response, and a WRAP
write changes nothing. Other accesses get OKAY. Write strobes are honored per byte
in all registers and in the MSI-X table.

The read and write channels are independent. A new write address is accepted once
the last data beat of the previous write burst has been taken, so single-beat writes
are taken one every two cycles. A new read address is accepted once the last read
beat of the previous burst has been formed. Write beats to registers are accepted one
per cycle and beats to the MSI-X table one every two cycles. The write response is
given after the last beat has been applied, in address order. The last beat of a
burst can be taken while the previous write response waits, but it is applied, and
its response formed, only once that response has been taken.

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
     - 0x0000_0820_1403_3FFF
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
     - None
     - SQ y tail doorbell, y = 0 to 128
   * - 0x1004 + 8y
     - CQyHDBL
     - WO
     - None
     - CQ y head doorbell, y = 0 to 128
   * - 0x2000 + 16v
     - MSI-X table
     - RW
     - 0, mask 1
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
   * - 36
     - NSSRS
     - 0
   * - 44:37
     - CSS
     - 41h (NVM command set, and one or more I/O command sets)
   * - 51:48
     - MPSMIN
     - 0 (4 KiB)
   * - 55:52
     - MPSMAX
     - 0 (4 KiB)

.. list-table:: CC and CSTS fields
   :header-rows: 1

   * - Register
     - Bits
     - Field
   * - CC
     - 0
     - EN
   * - CC
     - 6:4
     - CSS
   * - CC
     - 10:7
     - MPS
   * - CC
     - 13:11
     - AMS (0 round robin, 1 weighted round robin with urgent)
   * - CC
     - 15:14
     - SHN
   * - CC
     - 19:16
     - IOSQES
   * - CC
     - 23:20
     - IOCQES
   * - CSTS
     - 0
     - RDY
   * - CSTS
     - 1
     - CFS
   * - CSTS
     - 3:2
     - SHST

Other bits of CC and CSTS read 0. CC values are stored as written and not checked,
so you must write MPS as 0, IOSQES as 6 and IOCQES as 4. CC.CSS 110b enables every
I/O command set that the namespaces carry, which the Zoned Namespace Command Set
needs. With any other value the block takes only NVM Command Set commands. CSS, MPS and AMS change only
by a write made while CC.EN is 0, and the write that sets EN may set them too. While
CC.EN is 1 they keep their value. AQA, ASQ and ACQ are always writable and are
sampled when CC.EN rises.

Doorbells
---------

A doorbell write beat with any byte strobe set takes bits 15:0 of the data as the new
value, whatever the strobes. A beat with no strobe set is ignored, and so are writes
from 0x1408 to 0x1FFF. Doorbells read as 0. Each doorbell write is checked as
follows, and a failing write is ignored and logged (see Error log).

* A doorbell of a queue that has not been created is an invalid doorbell register
  (error-log code 01h).
* A value above the queue's 0-based size is an invalid doorbell write value (code 02h).
* A CQ head doorbell that advances the head past the entries posted and not yet
  released is an invalid doorbell write value (code 02h).

MSI-X table and PBA
-------------------

Each table entry is 16 bytes.

.. list-table:: MSI-X table entry
   :header-rows: 1

   * - Offset
     - Field
     - Notes
   * - +0x0
     - Message address low
     - Bits 1:0 read 0
   * - +0x4
     - Message address high
     -
   * - +0x8
     - Message data
     -
   * - +0xC
     - Vector control
     - Mask [0], reset 1. Other bits read 0.

The address and data words of a vector read 0 until any of them is first written.
The mask bits and the PBA are registers and read their reset values from the first
cycle after reset. Vector v is PBA word v/32, bit v mod 32, and the PBA is read-only.

A vector whose mask bit or the function mask is set, or that is used while MSI-X is
disabled, gets its PBA bit set instead of a message. When the vector is unmasked with
its PBA bit set, and MSI-X is enabled and the function unmasked, the message is sent
and the PBA bit clears. A message is a 4-byte write of the message data to the
message address.

A message whose vector closes before its write address is shown on ``m_axi`` is
withdrawn. It stays pending, so its PBA bit is set while the vector is closed, and it
is sent when the vector opens again. The table below gives the last clock edge at
which the address of such a message can still be first sampled with ``m_axi_awvalid``
high. A message whose address is shown by then is sent, and one that is not is held
back.

.. list-table:: Messages held back by a closing change
   :header-rows: 1

   * - Change
     - Last edge at which a message of a closed vector can first show its address
   * - ``cfg_msix_enable`` falls or ``cfg_msix_func_mask`` rises, first sampled at
       edge T
     - T + 2, for every vector
   * - A BAR0 write to the MSI-X table sets the vector's mask bit
     - The edge at which ``s_axi_bvalid`` is first sampled high with that write's
       response, for that vector only

A BAR0 write that clears a vector's mask bit opens the vector at the same edge as a
write that sets it would close it.

Firmware registers (APB)
------------------------

The APB port is for firmware. It has no wait states except that ``s_apb_pready`` is
held low for a write to MOVE_CMD, CPL_STATUS or ABORT_REQ while the previous request
of that kind has not yet been taken by the block. ``s_apb_pslverr`` is always low. An
unmapped read returns 0, and writes to unmapped or read-only registers are ignored.
Registers reset to 0 unless the table says otherwise.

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
       follow their FIFOs and ignore writes. The others are set by their event and
       cleared by writing 1.
   * - 0x0008
     - IRQ_ENABLE
     - Same bits as IRQ_STATUS
   * - 0x000C
     - CTRL_STATUS
     - Read-only: CC.EN [0], CSTS.RDY [1], CSTS.CFS [2], CSTS.SHST [5:4], CC.SHN [9:8]
   * - 0x0010
     - QSC_DROP
     - Read-only record of the last quiesce: admin commands removed from the mailbox
       or dropped on arrival while the quiesce runs [4:0], queue operation cancelled
       [8], move cancelled [9], Abort request cancelled [10]. Written when a quiesce
       starts, its count raised by each later arrival, kept until the next quiesce.
   * - 0x0100
     - MBX_STATUS
     - Number of admin commands waiting [4:0]
   * - 0x0104
     - MBX_TAG
     - Tag of the oldest waiting admin command [9:0], 0 when empty
   * - 0x0108
     - MBX_POP
     - Writing any value removes the oldest admin command. Ignored when empty.
   * - 0x0140 + 4i
     - MBX_SQE
     - Dword i (0 to 15) of the oldest admin command, 0 when empty
   * - 0x0200, 0x0204
     - QOP_BASE
     - Queue base address, low and high. Bits 11:0 are ignored.
   * - 0x0208
     - QOP_SIZE
     - Queue size, 0-based [13:0]
   * - 0x020C
     - QOP_ATTR
     - CQ binding [7:0], priority class [9:8] (0 urgent, 1 high, 2 medium, 3 low),
       interrupt vector [22:16], interrupts enabled [24]
   * - 0x0210
     - QOP_CMD
     - Operation [2:0] (1 create CQ, 2 create SQ, 3 delete SQ, 4 delete CQ), queue ID [15:8].
       Writing starts the operation, and a write while busy is ignored.
   * - 0x0214
     - QOP_STATUS
     - Busy [0], done [1], status [6:4] of the last operation. Done is the same bit
       as IRQ_STATUS [4] and is cleared by writing 1 to either register.
   * - 0x0400 + 16n
     - NS table
     - Namespace n+1 (n = 0 to 15): size in LBAs, low (+0) and high (+4), format
       (+8): valid [0], 4 KiB LBA [1], metadata size [3:2] (0 none, 1 8 bytes, 2 16
       bytes), PI type [5:4], PI format [7:6] (0 16b Guard, 1 32b Guard, 2 64b Guard),
       storage tag size STS [14:8], and zones (+0xC): zoned [0], zone size exponent
       ZSZE [13:8], zone descriptor extension size ZDES [23:16] in 64-byte units (0
       to 255, 0 for none). A zone of a zoned namespace is 2^ZSZE LBAs, and the other
       bits of the zone word read 0. See Protection information for the entries that the
       block treats as not valid.
   * - 0x0500, 0x0504
     - DATA_BASE
     - Buffer-DRAM base of the data slots. Bits 39:32 are in the high word [7:0].
       Bits 16:0 read 0.
   * - 0x0508, 0x050C
     - META_BASE
     - Buffer-DRAM base of the metadata slots, laid out as DATA_BASE. Bits 11:0 read 0.
   * - 0x0510
     - PACE_DEPTH
     - Read pacing depth in beats [15:0], reset 32. 0 disables pacing.
   * - 0x0514
     - CMD_TIMEOUT
     - Back-end command timeout in cycles [31:0]. 0 disables the timeout.
   * - 0x0518
     - SWEEP_INTERVAL
     - Cycles between two timeout checks [15:0], reset 1,024
   * - 0x051C
     - ZASL
     - Zone Append size limit [3:0]. 0 means MDTS, and n from 1 to 4 limits the data
       of a Zone Append to 2^n x 4 KiB. Values of 5 and above act as 0. Bits 31:4
       read 0.
   * - 0x0520
     - COAL
     - Aggregation threshold [7:0] (0-based) and aggregation time [15:8] (in 100 us
       units), as in Set Features Interrupt Coalescing
   * - 0x0524
     - ARB
     - Arbitration burst [2:0], low [15:8], medium [23:16] and high [31:24] priority
       weights (0-based)
   * - 0x0530 + 4k
     - COAL_DISABLE
     - Bit j disables coalescing of vector 32k + j, k = 0 to 3
   * - 0x0540
     - COPY_CTRL
     - Copy enabled [0], descriptor format 0 enabled [1], descriptor format 1 enabled
       [2]
   * - 0x0C00 + 8n
     - Copy table
     - Copy limits of namespace n+1 (n = 0 to 15): MSSRL [15:0] and MSRC [23:16] (+0),
       and MCL (+4). MSSRL and MCL count LBAs, and MSRC is 0-based. A write of MCL
       above 256 keeps 256, and MCL reads, and acts, as the lower of the value kept
       and one data slot of sectors (256 with 512-byte LBAs, 32 with 4 KiB LBAs).
   * - 0x0600
     - MOVE_TAG
     - Tag of the admin command whose data is moved [9:0]
   * - 0x0604
     - MOVE_OFFSET
     - Byte offset in the command's data and in its DRAM slot [17:0], a multiple of 4
   * - 0x0608
     - MOVE_LEN
     - Bytes to move [17:0], a multiple of 4 and not 0
   * - 0x060C
     - MOVE_CMD
     - Direction [0] (0 slot to host, 1 host to slot), busy [15] (read-only).
       Writing starts the move.
   * - 0x0610
     - MOVE_DONE
     - Oldest move result: valid [31], status [26:16], tag [9:0]. A read that returns
       valid 1 removes the result.
   * - 0x0614
     - MOVE_BUFLEN
     - Length in bytes of the command's whole data buffer [17:0]. 0 means that the
       buffer ends where the move ends.
   * - 0x0700
     - CPL_TAG
     - Tag of the admin command to complete [9:0]
   * - 0x0704
     - CPL_DW0
     - Dword 0 of its CQE
   * - 0x0708
     - CPL_STATUS
     - SC [7:0], SCT [10:8], busy [15] (read-only). Writing submits the completion.
   * - 0x0800
     - ABORT_REQ
     - SQ ID [7:0], busy [15] (read-only), CID [31:16]. Writing submits the request.
   * - 0x0804
     - ABORT_ANS
     - Valid [31], found [0]. A read that returns valid 1 clears valid.
   * - 0x0900
     - ELOG_STATUS
     - Entry waiting [0]
   * - 0x0904, 0x0908
     - ELOG_DATA
     - Oldest error-log entry, low and high words, 0 when empty
   * - 0x090C
     - ELOG_POP
     - Writing any value removes the oldest entry

``fw_irq`` is high while any cause is set in both IRQ_STATUS and IRQ_ENABLE, and it
follows a change of either register one cycle later. CC change is set when a host
write changes CC.EN or CC.SHN.

Firmware changes a namespace entry only while no command of that namespace is in
flight.

Admin commands
--------------

Admin SQEs are fetched like any other and placed in a 16-entry mailbox with their
tag. The admin SQ is fetched only while fewer than 16 admin commands are in flight,
so the mailbox never overflows. The block performs no checks on admin commands.
Firmware reads the SQE, pops it, and then acts on it.

An Asynchronous Event Request (opcode 0Ch) holds no admin CQ entry and no admin
place once it has entered the mailbox. Its CQ entry reservation is returned when it
enters the mailbox, and it stops counting against the 16 admin places when firmware
pops it. Its tag stays in use. When firmware completes it, the CQE waits until the
admin CQ has an entry that is neither filled nor reserved, and completions of every
other CQ, and of other admin commands, are posted meanwhile. Firmware must keep no
more than 8 Asynchronous Event Requests outstanding.

Data of an admin command is moved by firmware through its tag's DRAM slot. Firmware
writes MOVE_TAG, MOVE_OFFSET, MOVE_LEN, MOVE_BUFLEN and MOVE_CMD. The block walks the
command's data pointer (PRP or SGL, as its PSDT says) from the given offset and moves
the bytes between the host and the slot at the same offset. Offset and length may be
any multiple of 4 bytes, in either direction, as long as the move lies within the
buffer. MOVE_BUFLEN gives the length of the whole buffer, which decides whether PRP2
is a page or a list pointer. An SGL must describe the bytes up to the end of the
move. A host-to-slot move writes
exactly the bytes moved, with byte strobes at its ends. A move neither reserves nor
consumes back-end credit and sends no descriptor. A move whose data pointer fails
(a bad PRP offset, an SGL error, or a list or segment read that fails twice) ends
with that status in MOVE_DONE. A PRP1 whose bits 1:0 are not 0 fails the move with
0/13h before any data moves.

The result of a move enters MOVE_DONE only after every write response of the move is
back, so a completion that firmware writes after the move-done cannot pass the
data. MOVE_DONE holds 16 results, and firmware must not leave more than 16 unread.

Firmware ends each admin command by writing CPL_TAG, CPL_DW0 and CPL_STATUS. The
CQE is posted on the admin CQ with that status and dword 0.

Queue creation and deletion are done by firmware through the QOP registers after it
has checked the admin command. Queue bases must be 4 KiB aligned. The block checks
each operation as shown below, and an operation that fails changes nothing.

.. list-table:: Queue operation status (QOP_STATUS [6:4])
   :header-rows: 1

   * - Status
     - Meaning
     - Returned when
   * - 0
     - Success
     -
   * - 1
     - Invalid queue ID
     - The queue ID is 0 or above 128, the queue to create exists, the queue to
       delete does not exist, or the operation code is not 1 to 4
   * - 2
     - Invalid CQ
     - Create SQ names a CQ that is 0, above 128 or not created
   * - 3
     - Invalid queue size
     - Create CQ or create SQ has a size of 0
   * - 4
     - CQ in use
     - Delete CQ while an SQ is still bound to it
   * - 5
     - Invalid interrupt vector
     - Never, because every 7-bit vector exists
   * - 6
     - Cancelled
     - A quiesce started while the operation ran (see Enable, disable and shutdown).
       Queue state is reset by the quiesce in any case.

Delete SQ stops fetching from the SQ at once, drops its fetch reads still in flight
without a retry, drops the SQ's SQEs that have not yet been handed to admission
(those whose read has already returned included), sends one abort-SQ descriptor, and reports done only when every
command of the SQ has completed. The SQ is marked deleting when the operation
starts, and every I/O command of it whose completion is picked for posting after
that completes with Command Aborted due to SQ Deletion (0/08h), unless Abort stopped
it first. The data of the SQ's commands stops early. A Write is stopped within 32
cycles of the deletion or of entering a host-to-device stream, whichever is later,
unless its data-done descriptor has already been offered, and its data-done then
carries 0/08h unless an earlier error set its status. A data-done descriptor offered
within those 32 cycles may carry either status. A Read is stopped when it is in a
device-to-host context.

I/O commands
------------

Read (02h), Write (01h) and Flush (00h) are supported on every namespace, Copy (19h)
on every namespace while COPY_CTRL enables it, and Zone
Append (7Dh), Zone Management Send (79h) and Zone Management Receive (7Ah) on a zoned
namespace while CC.CSS is 110b. Each fetched I/O command is checked in the order
below, and the first failing check completes it at once with the status shown and no
descriptor. A Flush is checked only for its opcode, FUSE and NSID. "Send" and
"Receive" below are the two Zone Management commands, and a Send is checked for
pointers only when it is a Set Zone Descriptor Extension, the one Send that moves
data.

.. list-table:: Admission checks
   :header-rows: 1

   * - Check
     - Status (SCT/SC)
   * - Opcode is not Read, Write, Flush, Zone Append, Send or Receive, or is Copy and
       COPY_CTRL does not enable Copy
     - 0/01h Invalid Command Opcode
   * - FUSE is not 0
     - 0/02h Invalid Field in Command
   * - NSID is not 1 to 16, or the namespace is not valid (this includes NSID FFFFFFFFh)
     - 0/0Bh Invalid Namespace or Format
   * - Zone Append, Send or Receive, and the namespace is not zoned or CC.CSS is not
       110b
     - 0/01h Invalid Command Opcode
   * - Read or Write: SLBA + NLB + 1 exceeds the namespace size. Zone Append: SLBA
       (the ZSLBA) is not below the namespace size. Receive, and Send with Select All
       clear: SLBA is not below the namespace size.
     - 0/80h LBA Out of Range
   * - The transfer is longer than 128 KiB (MDTS), or PSDT is 11b. Zone Append: ZSLBA is
       not a multiple of the zone size, or the data is longer than ZASL allows. Send:
       Select All clear and SLBA not a multiple of the zone size; Zone Send Action not
       01h Close, 02h Finish, 03h Open, 04h Reset, 05h Offline or 10h Set Zone
       Descriptor Extension; Set Zone Descriptor Extension with Select All set or on
       a namespace whose ZDES is 0. Receive: Zone Receive Action not 00h Report Zones
       or 01h Extended Report Zones, or Extended Report Zones on a namespace whose
       ZDES is 0. Copy: the descriptor format is not 0 or 1, does not suit the
       namespace, or is not enabled in COPY_CTRL.
     - 0/02h Invalid Field in Command
   * - Copy: NR exceeds the namespace's MSRC
     - 1/83h Command Size Limit Exceeded
   * - PSDT is 00b, and PRP1 bits 1:0 are not 0, or PRP2 is needed and is a page
       pointer with bits 11:0 not 0 or a list pointer with bits 1:0 not 0. A Send
       other than Set Zone Descriptor Extension is not checked.
     - 0/13h PRP Offset Invalid
   * - Read, Write or Zone Append: the namespace has metadata and MPTR is not dword
       aligned (PSDT 00b) or not qword aligned (PSDT 10b)
     - 0/02h Invalid Field in Command
   * - Read, Write or Zone Append: the namespace has PI type 1 to 3 and PRINFO or STC
       breaks a rule of the admission table in Protection information
     - 1/81h Invalid Protection Information
   * - Copy: the namespace has PI type 1 to 3 and a rule of the admission table of a
       Copy (see Copy) is broken
     - Status of that rule

A command that passes sends a command descriptor to the back end at once, before any
data moves. The command's data occupies byte offsets 0 to (NLB+1) times the LBA size
minus 1 of its tag's data slot, and a Zone Management command's data the bytes from
offset 0 that Zone Management gives.

The transfer length of a Receive is (NUMD + 1) x 4 bytes, NUMD being Command Dword 12,
and that of a Set Zone Descriptor Extension is ZDES x 64 bytes. Select All is Command
Dword 13 bit 8, the Zone Send Action and the Zone Receive Action are Command Dword 13
bits 7:0, and the block reads no other field of Command Dword 13; it passes bits 16:0
to the back end. The SLBA of a Send with Select All set is not checked.

Zone Append
~~~~~~~~~~~

A Zone Append moves its data exactly as a Write whose SLBA is the ZSLBA: it reserves
credit, is checked and rolled back in staging, carries protection information and
metadata, gets one data-done descriptor, and can be stopped by Abort, timeout, SQ
deletion and CC.EN clear. Reference tags are checked (PRCHK [0]) and generated
(PRACT) from ILBRT upward, sector by sector, as for that Write. Zone state, the write
pointer and zone capacity are kept by the back end, which assigns the LBA (see
Completions under Back end). Writing past a zone or into a full, read-only or offline
zone is reported by the back end with the Zoned Namespace Command Set's status (SCT 1,
SC B8h to BFh), and the CQE carries it unchanged.

The back end assigns LBAs in the order it chooses. Two Zone Appends to one zone may
be placed in either order, whatever their admission order, and their CQEs may come
in either order.

Zone Management
~~~~~~~~~~~~~~~

Zone Management Send (79h) and Zone Management Receive (7Ah) are carried out by the
back end, which keeps each zone's state, write pointer, capacity and descriptor
extension. The block checks them at admission (see the table above), sends their
command descriptor (see Descriptors under Back end) and moves their data as dwords,
with no metadata and no protection information, whatever the namespace's format. The
Reporting Options filter, Partial Report, the zone state transitions and the open and
active resource limits are the back end's, and the statuses it reports for them (SCT
1, SC B8h to BFh, and the generic ones) reach the CQE unchanged.

A Receive is a device-to-host transfer of (NUMD + 1) x 4 bytes from offset 0 of its
tag's data slot, through PRPs or SGLs as PSDT says. Its back-end completion with
success starts it as it starts a Read, and carries in bits 95:32 the length in bytes
of the report that the back end wrote to the slot. The block writes that many bytes
from the slot to the host buffer and zeros to every byte of the buffer past them, so a
report shorter than the buffer never shows what the slot held before. A length at or
above the transfer length moves the whole transfer from the slot. The CQE follows
every write response of the transfer, as for a Read, and a back-end completion with an
error moves nothing and completes the command with that status.

A Send with Zone Send Action 10h, Set Zone Descriptor Extension, is a host-to-device
transfer of ZDES x 64 bytes into its tag's data slot from offset 0. It moves its data
as a Write without metadata does: it reserves ZDES 64-byte blocks of credit, is
rolled back and fetched again in staging on a data error, and gets one data-done
descriptor. Every other Send moves no data and gets no data-done descriptor.

Every Send follows the placement rule of Zone Append, because its effect on a zone
cannot be taken back: the back end completes a Set Zone Descriptor Extension only
after its data-done descriptor, carries out a Send only when its completion will be a
success, and never carries one out after it has received its abort-tag descriptor or
the abort-SQ descriptor of its SQ (see Completions under Back end). A Send is placed
in the cycle in which ``s_cpl`` takes its back-end completion with success, and from
then on Abort answers not found, a timeout does not mark it and SQ deletion leaves its
success. An Abort that marks a Send whose completion has not arrived is answered only
at that completion (see Abort).

Abort, timeout, SQ deletion and CC.EN otherwise treat a Receive as a Read, a Set Zone
Descriptor Extension as a Write and every other Send as a Flush. The CQE of a Zone
Management command has dwords 0 and 1 equal to 0. Its status follows the table in
Completions and interrupts for the kind it is treated as.

The block puts no order between a Zone Management command and any other command on
the same zone. The back end orders them: a Reset Zone and Zone Appends to that zone,
or a Set Zone Descriptor Extension and a Zone Append to the same empty zone, take
effect in the order in which the back end carries them out, and their CQEs may come
in either order.

Copy
~~~~

Copy (19h) copies up to 256 source ranges of a namespace to one destination range of
the same namespace, starting at SDLBA. The data pointer describes a host buffer that
holds the source range entries, and no user data crosses the host port. The block
reads and checks the entries, has the back end read the ranges into the command's
data and metadata slots, checks and rebuilds the protection information in buffer
DRAM, and then has the back end write the slots to the destination. Firmware enables
Copy and each entry format in COPY_CTRL, and gives each namespace its limits in the
Copy table (see Firmware registers).

.. list-table:: Copy fields of the SQE
   :header-rows: 1

   * - Field
     - Where
   * - SDLBA, the first destination LBA
     - CDW10 and CDW11
   * - NR, the number of ranges, 0-based
     - CDW12 [7:0]
   * - Descriptor format (0 or 1)
     - CDW12 [11:8]
   * - PRINFOR: PRACT [3] and PRCHK [2:0] of the source
     - CDW12 [15:12]
   * - STCR, the storage tag check of the source
     - CDW12 [24]
   * - STCW, the storage tag check of the destination
     - CDW12 [25]
   * - PRINFOW: PRACT [3] and PRCHK [2:0] of the destination
     - CDW12 [29:26]
   * - FUA
     - CDW12 [30]
   * - Destination LBST and ILBRT, LBAT and LBATM
     - As for a Write (see Protection information)

The block ignores Limited Retry (CDW12 [31]) and every other field of Command Dwords
12 to 15. The range entries are (NR + 1) x 32 bytes in format 0 and (NR + 1) x 40
bytes in format 1, with no gap between entries, read through PRPs or SGLs as PSDT
says. Multi-byte fields are little endian, except the storage and reference field of
format 1, which is big endian (byte 26 holds its most significant byte).

.. list-table:: Source range entry, format 0 (32 bytes) and format 1 (40 bytes)
   :header-rows: 1

   * - Bytes
     - Field
   * - 15:8
     - SLBA, the first LBA of the range
   * - 17:16
     - NLB, 0-based
   * - 27:24
     - Format 0: expected storage and reference field (32 bits, as for 16b Guard)
   * - 29:28, 31:30
     - Format 0: expected application tag ELBAT and its mask ELBATM
   * - 35:26
     - Format 1: expected storage and reference field (80 bits with 32b Guard, bits
       47:0 with 64b Guard)
   * - 37:36, 39:38
     - Format 1: ELBAT and ELBATM

Other bytes are ignored. The expected storage tag of a range is the upper STS bits of
its storage and reference field, and its expected initial reference tag EILBRT is the
rest.

Format 0 is used on a namespace without protection information or with 16b Guard, and
format 1 on a namespace with 32b or 64b Guard. Admission checks a Copy in the order of
the admission table, with these rows in the places shown there: the opcode is
refused unless COPY_CTRL enables Copy (0/01h); the descriptor format must be 0 or 1,
must suit the namespace as above and must be enabled in COPY_CTRL (0/02h); NR must not
exceed the namespace's MSRC (1/83h Command Size Limit Exceeded); and the pointer
checks take the entries' length as the transfer. On a namespace with PI type 1 to 3
these checks follow, in order:

.. list-table:: Admission of protection information of a Copy
   :header-rows: 1

   * - Case
     - Status
   * - PRACT of PRINFOR differs from PRACT of PRINFOW
     - 0/02h Invalid Field in Command
   * - STCR set and STS is 0
     - 1/81h Invalid Protection Information
   * - STCW set and STS is 0
     - 1/81h Invalid Protection Information
   * - PI type 1, PRINFOW PRCHK [0] set, and ILBRT is not SDLBA modulo 2^w
     - 1/81h Invalid Protection Information

A namespace with PI type 0 ignores PRINFOR, PRINFOW, STCR and STCW.

A Copy that passes admission sends no descriptor yet. The block serves Copies in
admission order, two at a time, and a later Copy waits for one of them to finish.
A Copy then goes through four steps: list, source, verify and destination.

In the list step the block reads the entries and checks each one in list order. The
first failing check completes the Copy with its status and no descriptor:

.. list-table:: Checks of a range entry, in order
   :header-rows: 1

   * - Check
     - Status
   * - NLB + 1 exceeds the namespace's MSSRL
     - 1/83h Command Size Limit Exceeded
   * - SLBA + NLB + 1 exceeds the namespace size
     - 0/80h LBA Out of Range
   * - PI type 1, PRINFOR PRCHK [0] set, and EILBRT is not SLBA modulo 2^w
     - 1/81h Invalid Protection Information
   * - The sum of NLB + 1 over this and every earlier entry exceeds the namespace's
       MCL
     - 1/83h Command Size Limit Exceeded

After the last entry, SDLBA plus that sum must not exceed the namespace size (0/80h).
The entries are read with reads of up to 512 bytes on ``m_axi`` ID 21, paced as every
other read. An entry read that returns SLVERR, DECERR or poison restarts the list step
once from its first byte, and a second such failure completes the Copy with 0/04h
Data Transfer Error. A PRP list or SGL segment line is read again once as for any
command, and a second failure of it completes the Copy with 0/04h. Any other data
pointer error found while walking the pointers completes it with the status that
the pointer checks give a Write without metadata. A failing entry check, found
before a failed read in list order, decides the status, and a failed entry read after
it is not logged.

In the source step the block sends one range descriptor per entry, in list order, and
then the Copy's source command descriptor (see Descriptors under Back end). The back
end reads the ranges in order into the tag's slots, so that sector k of the Copy (k
counted from 0 across the ranges in list order) lies at data offset k times the LBA
size and at metadata offset k times the metadata entry size (8 or 16 bytes). It
answers with one completion. An error status completes the Copy with that status.

The verify step runs only on a namespace with PI type 1 to 3, after a successful
source completion. The block reads the data and metadata slots over ``m_dram`` and
checks sector k of range r, its j-th sector, as PRINFOR asks, against range r's
fields: the reference tag against EILBRT + j modulo 2^w (types 1 and 2) or EILBRT
(type 3), the application tag against ELBAT in the bits set in ELBATM, and with
STCR set the storage tag against the range's expected storage tag. It then builds the
destination tuple of sector k:

* With PRINFOW PRACT set, the tuple is generated from the guard over the sector's
  data, LBAT, LBST and the reference tag ILBRT + k modulo 2^w (types 1 and 2) or
  ILBRT (type 3).
* With PRINFOW PRACT clear, the source tuple is kept, and it is checked as PRINFOW
  asks against the command's fields: the guard, the application tag against LBAT in
  the bits set in LBATM, the reference tag against ILBRT + k modulo 2^w (types 1 and
  2) or ILBRT (type 3), and with STCW set the storage tag against LBST.

Each check has the enable, the escapes and the status of the table of checks of one
sector in Protection information. The first failing sector decides, and within a
sector the source checks come first. The destination tuples are written over the
metadata slot, and the step ends only when every tuple write has its write response.
A failing check completes the Copy with the check's status, and a DRAM read or write
that returns SLVERR or DECERR with 0/04h Data Transfer Error, in both cases once
every DRAM read and write of the step has its response. On a namespace with PI type 0
the step reads nothing, and plain metadata is copied by the back end unchanged.

In the destination step the block sends the destination command descriptor. The back
end writes the slots to SDLBA onward, data and metadata, and its completion's status
is the Copy's. Dwords 0 and 1 of a Copy's CQE are 0.

A Copy's descriptors leave in the order above. A Copy neither reserves nor consumes
credit. Its command timeout counts only while one of its two command descriptors is
at the back end, from the cycle the back end takes that descriptor on ``m_desc`` to
its completion, so a Copy that waits for its turn, is in its list or verify step, or
has a descriptor still held at ``m_desc``, cannot time out.

Abort, timeout and SQ deletion stop a Copy at the step it is in, and it completes with
the stop's status (see Abort, and SQ deletion under Admin commands):

.. list-table:: Stops of a Copy
   :header-rows: 1

   * - Step
     - What follows the stop
   * - Waiting for its turn
     - Completes without entering the list step
   * - List
     - No new entry read starts. The walk of its PRPs or SGL runs to its end, and the
       Copy completes once every read it issued has returned.
   * - Source, before the source command descriptor
     - The range descriptors and the source command descriptor are sent as a group
       that a stop does not split. The Copy then waits as below.
   * - Source or destination, command descriptor sent
     - An Abort or a timeout sends the abort-tag descriptor. The Copy completes once
       the back end's completion of that command descriptor has arrived.
   * - Destination, descriptor not yet in the descriptor output queue
     - The destination descriptor is dropped, and the Copy completes at once.
   * - Verify
     - No new DRAM read or tuple write starts. Completes once every DRAM read and
       write it issued has its response.

A Copy gets at most one abort-tag descriptor, and never before its source command
descriptor. An abort-tag that follows the source completion reaches a command that
the back end has completed, which it ignores. CC.EN clear drops every Copy with the
rest of the work.

Abort
-----

Firmware answers an Abort admin command by writing (SQ ID, CID) to ABORT_REQ. Only one
request is open at a time. The block first waits for every SQE of that SQ that was
reserved for fetch but not yet admitted or dropped when the request arrived. An
admitted SQE among them with the same CID is a match. SQEs fetched later are not
matched, so a reused CID is safe. The block then looks the command up and answers in
ABORT_ANS. An SQ ID above 128 is looked up at once and is not found.

Found means that the command was marked stopped before its completion was picked for
posting, and it then completes with Command Abort Requested (0/07h) in place of any
other status. The answer and the CQE therefore always agree. A command whose
completion was already picked is answered not found, and so are a command that was
admitted unindexed and a placed Zone Append or Zone Management Send (see Completions
and interrupts).

A Zone Append or a Send is the exception, because the back end can place it until the
abort-tag descriptor reaches it. When the lookup marks a Zone Append or a Send whose
back-end completion has not arrived, the command is stopped as below, but ABORT_ANS is
written only once that completion has reached the block. If the completion is a
success, the command is placed, the Abort answers not found, and the command completes
with success (a Zone Append with its LBA). Otherwise the Abort answers found and the
CQE carries 0/07h. A Zone Append or a Send whose completion has already arrived is
answered at once, not found when it is placed and found otherwise. A quiesce ends a request that waits for a completion without an
answer, as it ends any open request.

In addition, a found command whose completion events have not all arrived is
stopped. A Write in a host-to-device stream stops its data as under SQ deletion, and
its data-done descriptor carries 0/07h, unless it has already failed or its data-done
is already being sent. A Write found before it has entered a stream is stopped in the
same way when it enters one, so it writes no data to DRAM. A DRAM write burst of the command that starts in the cycle of
the stop is still written, and no later one is. An abort-tag descriptor is sent for
the command. A Read that is moving its data in a device-to-host context issues no
host write burst after the stop, except one whose address was already issued, waits
for the write responses of the bursts it has sent, and then completes. An address
counts as issued once the block's host port has queued it. The port queues at most
one write address behind the one waiting on ``m_axi``, so at most one burst of the
Read can be presented after its stop, in the cycle after the burst ahead of it is
taken. A Read that
has not yet entered a context, whether or not its back-end completion has arrived,
never enters one. Stops are ignored
while a quiesce runs.

The lookup uses a table of 512 sets of 4 ways keyed by (SQID, CID), with 8 overflow
entries. Each command admitted without an admission error is inserted. The set is
CID[8:0] ^ {CID[15:9], 2'b00} ^ {SQID, 1'b0} ^ {2'b00, SQID[0], SQID[7:2]}. The first
free way of the set is used, else the first free overflow entry. When both are full
the command is admitted unindexed and an error-log entry (code 41h) is written.
Insertion never waits. The entry is removed when the tag is freed.

Data pointers
-------------

PRP1 may have any dword-aligned offset. Host pages are 4 KiB. A transfer covers
ceil((PRP1[11:0] + offset + length) / 4,096) pages. With one page PRP2 is unused, with
two it is the second page, and with more it is a list pointer. The last entry of a
list page (byte 0xFF8) is a pointer to the next list page exactly when more entries
are needed after it. Within MDTS at most one chain occurs.

Page entries other than PRP1, and chain pointers, must have bits 11:0 clear,
and a PRP2 list pointer must have bits 2:0 clear. Otherwise the command fails with
PRP Offset Invalid at the first page that needs the bad pointer, so pages before it
may already have moved. A bad PRP2 list pointer fails the command at the first page
of its walk, so none of its data moves.

List entries are read with one-beat reads of an aligned 64-byte line on ID 24, in
order, ahead of need. A walk that starts at a nonzero offset (a move) skips entries
arithmetically and reads only the lines it needs. A list read that returns SLVERR,
DECERR or poison is retried once. A second failure fails the command with Data
Transfer Error at the first page that needs an entry of that line, and the pages
before it move normally. A failed list read of a command that has already ended is
dropped without a log entry.

Scatter gather lists
~~~~~~~~~~~~~~~~~~~~

PSDT 01b and 10b select an SGL for the data. SGL1 (SQE bytes 24 to 39) holds the
first descriptor. Each descriptor is 16 bytes: address [63:0], length [95:64] and the
identifier in byte 15, type [7:4] and subtype [3:0]. The subtype must be 0 (address).

.. list-table:: SGL descriptors
   :header-rows: 1

   * - Type
     - Name
     - Where it may stand
     - Meaning
   * - 0h
     - Data Block
     - SGL1, any place of a segment
     - Host bytes at the address, of any byte alignment and any length
   * - 1h
     - Bit Bucket
     - As Data Block, Reads only
     - Bytes of the command's data that are not written to the host
   * - 2h
     - Segment
     - SGL1, or the last place of a Segment
     - The next segment, at the address, of length bytes
   * - 3h
     - Last Segment
     - SGL1, or the last place of a Segment
     - The final segment, which holds no Segment or Last Segment descriptor

The command's data is laid out over the Data Block and Bit Bucket descriptors in
order. A zero-length Data Block or Bit Bucket is skipped. A Segment whose last place
holds a Data Block or Bit Bucket ends the SGL there. The walk ends as soon as the
command's length is covered, and descriptors past that point are not checked, so an
SGL may describe more data than the command. They may still be read as part of a
64-byte line. A Data Block is cut into
page requests at 4 KiB host boundaries. Segments are read on ID 24 with one-beat
reads of aligned 64-byte lines, ahead of need and with the same retry rule as PRP
lists.

An SGL error fails the command with the status below at the point where the walk
reaches the bad descriptor, so data described before it may already have moved. The
command then completes with that status. A descriptor that breaks several rules gets
the status of the first row that applies. A Bit Bucket in a Write or in a Copy's range
list is an error even when its length is 0, and so is one that the walk of a
host-to-slot move passes before the move's offset.

.. list-table:: SGL errors
   :header-rows: 1

   * - Case
     - Status
   * - A type other than 0h to 3h, a subtype other than 0, a Segment or Last Segment
       descriptor anywhere other than SGL1 or the last place of a Segment, or a Bit
       Bucket in a Write, in a host-to-slot move or in a Copy's range list
     - 0/11h SGL Descriptor Type Invalid
   * - A Segment or Last Segment of length 0 or of a length that is not a multiple
       of 16
     - 0/0Eh Invalid Number of SGL Descriptors
   * - A Segment or Last Segment whose address is not a multiple of 8
     - 0/16h SGL Offset Invalid
   * - The SGL ends (after the last descriptor of a Last Segment, or after a Data
       Block or Bit Bucket in SGL1) before the command's length is covered
     - 0/0Fh Data SGL Length Invalid

Metadata pointer
~~~~~~~~~~~~~~~~

On a namespace with metadata, a command's metadata is one entry per sector in host
memory, of the namespace's metadata size (8 or 16 bytes). With PSDT 00b and 01b, MPTR is the address of a contiguous
buffer. It must be dword aligned with PSDT 00b and may have any byte alignment with
PSDT 01b. With PSDT 10b, MPTR is the qword-aligned address of a metadata SGL segment
of one descriptor, which must be a Data Block whose buffer is then used the same way.
That descriptor is read on ID 24 before any data of the command moves, with the list
retry rule. Another type, or a nonzero subtype, fails the command with SGL Descriptor
Type Invalid, and a length shorter than the metadata fails it with 0/10h Metadata SGL
Length Invalid. A longer one is accepted.

Firmware reports SGLS in Identify Controller as 000F_0001h: SGLs with byte
alignment, Bit Bucket descriptors, byte-aligned metadata buffers, SGLs longer than
the data, and metadata SGL segments. Keyed, transport and offset descriptors are not
supported.

Host memory traffic
-------------------

Each requester has its own ID on ``m_axi``, so its data returns in order and its
writes complete in order.

.. list-table:: ``m_axi`` ID map
   :header-rows: 1

   * - ID
     - Use
   * - 0 to 7
     - SQE fetch reads, one ID per fetch slot
   * - 8 to 15
     - Write data and metadata reads, host-to-device streams 0 to 7
   * - 16 to 19
     - Read data and metadata writes, device-to-host contexts 0 to 3
   * - 20
     - CQE writes and MSI-X messages
   * - 21
     - Copy range entry reads
   * - 24
     - PRP list, SGL segment and metadata SGL reads

.. list-table:: Host read and write sizes
   :header-rows: 1

   * - Transfer
     - Size
     - Boundary never crossed
   * - SQE fetch read
     - 1 to 8 entries (up to 512 bytes)
     - End of the queue, 4 KiB
   * - PRP list, SGL segment or metadata SGL read
     - One beat
     - 64 bytes
   * - Write data or metadata read
     - Up to 512 bytes, at most 8 outstanding per stream
     - 512 bytes
   * - Read data or metadata write
     - Up to 64 beats
     - 4 KiB
   * - CQE write
     - One beat, strobes select the 16 bytes of the entry
     - 64 bytes
   * - MSI-X message
     - One beat, strobes select the 4 bytes of the message
     - 64 bytes

A fetch takes at most the arbitration burst (2 to the power of ARB [2:0], capped at
8) of the queue's entries, or 8 for the admin queue. The admin queue is served first.
With round robin selected, every I/O queue then takes its turn. With weighted round
robin selected, the urgent class comes next, and the high, medium and low classes
share the rest in rounds. In each round a class gets its weight plus one fetches,
high is served before medium and medium before low while they have fetches left, and
a new round starts when no class that has work has any left. The order among the
queues of one class is round robin, and tests must not depend on it further.

An urgent-class fetch uses slot 7 when it is free and otherwise the lowest free slot
from 0 to 6. Any other fetch uses the lowest free slot from 0 to 6, and slot 7 only
when all of them are busy. At most 7 fetches that are not of the
urgent class are outstanding, so one slot is always left for the urgent class. Reads
of urgent-class fetches are issued before any other waiting read. The fetch reads of
one SQ may be issued out of entry order, and SQEs are still admitted in queue order
per queue, urgent-class entries first.

Because CQE writes and MSI-X messages share ID 20, a message never passes the CQE it
announces. Every data write of a command has its write response before the
command's CQE write starts. The address of a Read data write is issued only once all
of its data has been read from DRAM, so its strobes are not forced to zero.

Reads are paced by a token bucket that gains one beat per cycle up to PACE_DEPTH.
Each read is charged its beats. A normal read waits until the bucket holds its
beats, and normal reads take turns in round robin with no bypass by a shorter read.
A read longer than PACE_DEPTH is issued when the bucket is full. An urgent-class
fetch read is issued at once, even if that drives the bucket negative. No read or
write address is issued while ``cfg_bus_master_en`` is low, except in the cycle it falls.

SQE reads that return SLVERR, DECERR or poison are retried once. A second failure
drops the SQEs of that read, which then yield no CQE, and sets CSTS.CFS.

Host-to-device data
-------------------

A Write enters one of eight host-to-device streams once its command descriptor has
been taken, so its data-done descriptor never reaches the back end before the
command. Which stream, and so which ID from 8 to 15, a Write uses is free, except
that while weighted round robin is selected and an urgent-class SQ exists, stream 7
carries only urgent-class commands. Each stream reads its pages in order.

A page request is one host page of a PRP, or one piece of an SGL Data Block cut at
4 KiB host boundaries, so it may be as short as one byte. A page is committed to
buffer DRAM only when every beat of it, and of the metadata read that carries the
tuples of the sectors it completes, has arrived without poison, SLVERR or DECERR,
and, with PRACT clear, every sector it completes has passed its checks. A failure
discards the uncommitted data of the stream, drops every beat still in flight on
the stream, and reads the pages from the last commit boundary again, with their
metadata. A failure on a page that is already on its second attempt fails the command
with Data Transfer Error, or with the end-to-end status of a failed check. No byte of
a failed page reaches buffer DRAM or counts against credit, and no tuple of it
reaches the metadata slot, except a protected sector that commits on its own as
described below.

On a namespace with metadata and PRACT clear, the stream reads, ahead of each page's
data and on the same ID, the host metadata entries of the sectors whose last byte
lies in that page. A sector that spans several pages is checked when its last page
arrives. An attempt of a page counts as the failure found first: a read error when its
beat arrives, a failed check two cycles after the sector's last beat, and the check
when both are found in the same cycle. The beats still in flight on the stream are
then dropped unexamined.

With PRACT clear on a namespace with protection information, a commit covers whole
sectors. The bytes of a sector that lie in earlier pages are held in staging until the
page that holds the sector's last byte has passed, so no byte of a sector reaches
buffer DRAM or counts against credit before the sector has passed its checks. When
a page fails, the stream reads again from the first byte of the sector that is held,
through every page request in between, and the sector is checked over the data of the
new reads only. Every page request from that byte up to the one that failed is then on
its second attempt, so a failure of any of them fails the command, and a failed check
counts against the page that holds the sector's last byte. This holds however many
page requests the sector spans.

A stream stages at most 4 KiB. When the page that holds a sector's last byte ends more
than 4 KiB past the sector's first byte, the sector is committed on its own once its
last byte has arrived and it has passed its checks, and the rest of that page commits
when the page passes. If that page then fails, the sector stays in buffer DRAM and the
stream reads again from the sector's end. With 4 KiB sectors this happens to every
sector that a host page cuts. You can therefore rely on the following:

* A sector whose check fails on both attempts has no byte of its data or its entry in
  buffer DRAM, and the blocks of the Write's data-done descriptor count none of it.
* After a refetch that passes, buffer DRAM holds the sector as the host holds it on
  the second read, whichever page held the bad byte on the first.

A Write that has failed or been stopped writes no more of its data to buffer DRAM.

Device-to-host data
-------------------

A Read is handed to one of four device-to-host contexts when its back-end completion
arrives with success. A Read whose back-end completion has an error completes at once
with that status. Which context, and so which ID from 16 to 19, a Read uses is free,
except that while weighted round robin is selected and an urgent-class SQ exists,
context 3 carries only urgent-class commands.

The first error while a Read is in its context sets its status. A write error that
arrives after the context has moved on gives Data Transfer Error if no error came
before. A Read whose page fails sends no write for that page or any later page.

Bytes described by a Bit Bucket are read from the data slot and not written to the
host. On a namespace with metadata and PRACT clear, the command's metadata entries
are written to the host's metadata buffer with the context's ID, in bursts split at
4 KiB host boundaries, with byte strobes where the buffer is not 64-byte aligned.
Those writes count among the command's data writes, so its CQE follows their write
responses. The order of data and metadata writes of one Read is free.

Back end
--------

Descriptors
~~~~~~~~~~~

When several descriptors wait, they are sent in this order: quiesce, abort SQ, abort
tag, data done, command.

.. list-table:: Descriptor fields (``m_desc_data``)
   :header-rows: 1

   * - Bits
     - Field
     - Types
   * - 3:0
     - Type: 1 command, 2 data done, 3 abort tag, 4 abort SQ, 5 quiesce, 6 range
     - all
   * - 13:4
     - Tag
     - command, data done, abort tag, range
   * - 21:14
     - Index of the range in the Copy's list, from 0
     - range
   * - 21:14
     - Opcode
     - command
   * - 25:22
     - NSID minus 1
     - command
   * - 26
     - FUA (0 for Flush)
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
   * - 112
     - The namespace has metadata
     - command
   * - 113
     - The metadata entry of a sector is 16 bytes (0: 8 bytes, or no metadata)
     - command
   * - 115:114
     - PI format (0 16b Guard, 1 32b Guard, 2 64b Guard), 0 with PI type 0
     - command
   * - 122:116
     - STS, 0 with PI type 0
     - command
   * - 123
     - PI remap: a Zone Append with PIREMAP set on a namespace with PI type 1 or 2
     - command
   * - 95:32
     - SLBA (ZSLBA for Zone Append, 0 for Flush, SLBA as the SQE gives it for Zone
       Management)
     - command
   * - 111:96
     - NLB, 0-based (0 for Flush)
     - command
   * - 110:96
     - Zone Management only: transfer length in dwords, 0-based (NUMD for a Receive,
       ZDES x 16 - 1 for a Set Zone Descriptor Extension, 0 for other Sends)
     - command
   * - 127:111
     - Zone Management only: Command Dword 13 bits 16:0
     - command
   * - 124
     - Copy only: step, 0 source and 1 destination
     - command
   * - 39:32
     - Copy source only: NR, in place of the SLBA
     - command
   * - 95:32, 111:96
     - SLBA and NLB (0-based) of the range
     - range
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

Bits not listed for a type are 0. A Zone Management command's descriptor carries its
transfer length and Command Dword 13 in bits 127:96 in place of the NLB, metadata, PI
format, STS and PI remap fields, which it does not send; its FUA is 0, and its 4 KiB
LBA and PI type bits describe the namespace as for every command. A Copy's command
descriptors carry opcode 19h and the namespace's fields as a Write does. Its source
descriptor has NR in bits 39:32, 0 in bits 95:40, the total NLB of its ranges
(0-based) in bits 111:96, FUA 0 and step 0. Its destination descriptor has SDLBA, the
same NLB, the Copy's FUA and step 1. The descriptor is
128 bits wide for every opcode. Every Write and every Set Zone Descriptor Extension
gets exactly one data-done descriptor.

A command gets at most one abort-tag descriptor, from its timeout or from a found
Abort, whichever comes first. It is never sent before the command descriptor of its
tag, and admin commands and commands completed at admission never get one. A pending
abort-tag is dropped when the tag is freed, but one already presented on ``m_desc``
is not withdrawn. The back end can therefore receive an abort-tag for a command it has
just completed, and it must ignore it. Such a descriptor still precedes any new
command descriptor on that tag.

A tag is freed when the CQE write of its command is issued, that is, queued by the
host port (see Abort). The next command descriptor on that tag can therefore reach the
back end before the CQE has reached host memory, but never before an event that the
CQE waits for, such as the command's completion from the back end, the data-done
descriptor of a Write or the write response of one of its host data writes.

Completions
~~~~~~~~~~~

``s_cpl_data`` carries the tag [9:0], a quiesce flag [10], a status {SCT, SC}
[26:16], and in bits 95:32 the assigned LBA of a Zone Append or the report length in
bytes of a Zone Management Receive. ``s_cpl_ready`` is high
whenever the block is out of reset. The back end must keep these rules:

* It answers every command descriptor with exactly one completion.
* A Read's successful completion means its data (and, with protection information,
  its tuples) is in the tag's slots.
* A Write's completion may come before or after its data-done descriptor. The command
  completes when both have arrived.
* A Zone Append's completion comes after its data-done descriptor. The back end
  places the data, assigns the LBA and advances the write pointer only when that
  data-done reports success, and it then completes with success and the assigned
  LBA, the first LBA written. A data-done with an error leaves the zone unchanged.
  Once it has received the abort-tag descriptor of a Zone Append that it has not
  completed, it must not place it.
* A Receive's successful completion means its report is in the tag's data slot from
  offset 0, and it carries the report's length in bytes, which may be shorter than
  the transfer.
* A Send's completion comes after its data-done descriptor when it has one (Set Zone
  Descriptor Extension). The back end carries out a Send only when it completes it
  with success, and a success means the action was carried out. A Set Zone Descriptor
  Extension whose data-done reports an error is not carried out. Once it has
  received the abort-tag descriptor of a Send that it has not completed, or the
  abort-SQ descriptor of its SQ, it must not carry it out.
* With PI remap set, the tuples in the metadata slot carry reference tags counted
  from ILBRT for the ZSLBA. The back end adds (assigned LBA - ZSLBA) to each
  reference tag, modulo 2^w, and leaves the guard, application tag and storage tag
  as they are.
* A Copy's range descriptors belong to the next command descriptor of their tag,
  which is its source descriptor. The source's successful completion means that every
  range is in the tag's slots as Copy describes, and the destination's that the slots
  are written to the destination. Either may end with an error status.
* After a quiesce descriptor it answers with a completion whose quiesce flag is set.
  No completion of an earlier tag follows it.

The block ignores bits 95:32 of every completion but those of a Zone Append and of a
Receive.

Buffer-DRAM slots
~~~~~~~~~~~~~~~~~

Each tag owns a 128 KiB data slot at DATA_BASE + tag x 128 KiB and a 4 KiB metadata
slot at META_BASE + tag x 4 KiB. Byte x of a command's data is at offset x of its
data slot, and the metadata entry of sector i is at offset i times the entry size (8
or 16) of its metadata slot. No burst on ``m_dram`` crosses a 4 KiB boundary.

.. list-table:: ``m_dram`` traffic
   :header-rows: 1

   * - Transfer
     - ID
     - Size
   * - Write data to the data slot
     - 0
     - Up to 16 beats, within one 4 KiB block of the DRAM address
   * - Write tuples to the metadata slot
     - 1
     - One beat per 64-byte block. Strobes cover the entries present, which fill the
       block except in the command's last block.
   * - Read data from the data slot
     - c (context 0 to 3)
     - Up to 64 beats, within one 4 KiB block of the DRAM address
   * - Read tuples from the metadata slot
     - 4 + c
     - The command's whole metadata in one burst, before its data
   * - Copy verify: read data and tuples, in sector order
     - 8
     - One beat of tuples, then up to 64 beats of the data of its sectors
   * - Copy verify: write tuples to the metadata slot
     - 2
     - One beat per 64-byte block, strobes as for Write tuples

A DRAM write that returns SLVERR or DECERR fails its Write with Data Transfer Error,
and a DRAM read that does so fails its Read with Data Transfer Error.

Credit
~~~~~~

The block counts the 64-byte blocks it has written to DRAM for Write commands, data
and metadata alike, in a 32-bit consumed count that only ``rst_n`` resets. A Write
reserves ceil(bytes/64) data blocks, plus ceil(sectors x entry size / 64) metadata
blocks when its namespace has metadata, with or without protection information and
with PRACT set or clear. It enters a host-to-device stream only when
``be_credit_limit`` minus the consumed count minus the blocks reserved by other
commands, as a signed 32-bit difference, covers its reservation. Because the limit is
absolute, a lost or repeated update of it changes nothing.

The data-done descriptor of a Write carries the blocks consumed and the status. It is
sent when the last block has drained and every DRAM write response of the command is
back, or, for a command that failed or was stopped, when its remaining committed data
has been skipped and every DRAM write response of it is back. The reservation left
over is then released.

Protection information
----------------------

A namespace may have protection information of type 1, 2 or 3 with 512-byte or
4 KiB sectors, in one of the three formats of the NVM Command Set. The tuple of a
sector is all of its metadata and lies in a separate metadata buffer, so the metadata
entry of such a namespace is its tuple, whatever the metadata size field holds.

.. list-table:: Protection information formats
   :header-rows: 1

   * - Format
     - Tuple
     - Guard
     - Storage and reference field
     - STS
   * - 16b Guard
     - 8 bytes
     - CRC-16 of T10 DIF: polynomial 8BB7h, initial value 0, not reflected, no final
       XOR
     - 32 bits
     - 0 to 32
   * - 32b Guard
     - 16 bytes
     - CRC-32C: polynomial 1EDC6F41h, reflected, initial value and final XOR
       FFFFFFFFh
     - 80 bits
     - 16 to 64
   * - 64b Guard
     - 16 bytes
     - CRC-64 of NVMe: polynomial AD93D23594C93659h, reflected, initial value and
       final XOR all ones
     - 48 bits
     - 0 to 48

The check values of the three guards over the ASCII string "123456789" are D0DBh,
E3069283h and AE8B14860A799888h. The guard covers the sector's data in byte order,
from byte 0 of the first beat. A tuple holds the guard, the 16-bit application tag
and the storage and reference field, in that order, each big endian. With 16b Guard
these are bytes 0-1, 2-3 and 4-7, with 32b Guard bytes 0-3, 4-5 and 6-15, and with
64b Guard bytes 0-7, 8-9 and 10-15. The storage tag is the upper STS bits of the
field, and the reference tag is the rest, so its width w is the field's width minus
STS.

A namespace entry with PI type 1 to 3 is treated as not valid, so its commands
complete with 0/0Bh Invalid Namespace or Format, when its PI format is 3 or its STS
lies outside the range of its format. A namespace with PI type 0 ignores the PI
format and STS, and its metadata size is the metadata size field. Such a namespace
with metadata size 3 is treated as not valid.

A command takes these fields from its SQE:

.. list-table:: Protection information fields of a Read or Write
   :header-rows: 1

   * - Field
     - Where
   * - Initial storage and reference field, LBST in its upper STS bits and ILBRT
       below
     - 16b Guard: CDW14. 32b Guard: bits 79:64 from CDW2 [15:0], 63:32 from CDW3 and
       31:0 from CDW14. 64b Guard: bits 47:32 from CDW3 [15:0] and 31:0 from CDW14.
       Other bits of CDW2 and CDW3 are ignored.
   * - LBAT and LBATM
     - CDW15 [15:0] and [31:16]
   * - STC, the storage tag check
     - CDW12 [24]
   * - PIREMAP, Zone Append only
     - CDW12 [25]
   * - PRINFO: PRACT [3] and PRCHK [2:0]
     - CDW12 [29:26]

Admission checks these fields of a Read, Write or Zone Append on a namespace with PI
type 1 to 3 after every other check of the admission table, in the order below. A
Zone Append's SLBA is its ZSLBA. A namespace with PI type 0 ignores PRINFO, STC and
PIREMAP, and PIREMAP is ignored on every opcode but Zone Append.

.. list-table:: Admission of protection information
   :header-rows: 1

   * - Case
     - Status
   * - PI type 1, PRCHK [0] set, and ILBRT is not SLBA modulo 2^w, in every format
     - 1/81h Invalid Protection Information
   * - STC set and STS is 0
     - 1/81h Invalid Protection Information
   * - Zone Append with PI type 1 and PIREMAP clear, or with PI type 3 and PIREMAP set
     - 1/81h Invalid Protection Information

Sector i of a command (i from 0) has the expected reference tag ILBRT + i modulo
2^w for types 1 and 2, and ILBRT for type 3. The storage tag is never incremented.

With PRACT set, the host's buffers hold data only. On Writes the block generates each
sector's tuple from the guard over its data, LBAT, LBST and the expected reference
tag, and writes it to the metadata slot. On Reads it checks the tuples from the
metadata slot and strips them, so the host receives data only.

A check of a sector compares, in this order and each only where the bit named is
set:

.. list-table:: Checks of one sector
   :header-rows: 1

   * - Check
     - Enabled by
     - Status of a mismatch
   * - The guard, whole, against the guard computed over the sector's data
     - PRCHK [2]
     - 2/82h End-to-end Guard Check Error
   * - The application tag against LBAT, in the bits set in LBATM
     - PRCHK [1]
     - 2/83h End-to-end Application Tag Check Error
   * - The reference tag against the expected reference tag, types 1 and 2 only
     - PRCHK [0]
     - 2/84h End-to-end Reference Tag Check Error
   * - The storage tag against LBST
     - STC, with STS not 0
     - 2/88h End-to-end Storage Tag Check Error

An application tag of FFFFh turns off every check of the sector for types 1 and 2.
For type 3 only an application tag of FFFFh together with an all-ones storage and
reference field does.

With PRACT clear, the host's metadata buffer holds the tuples (see Metadata pointer).
On Writes the block checks each host tuple against the guard it computes over the
sector's data and stores the tuple unchanged in the metadata slot. On Reads it
checks the tuples of the metadata slot in the same way and writes them unchanged to
the host's metadata buffer.

A Read whose check fails completes with the status of the mismatch. The first
failing sector decides, and within a sector the first failing check in the table
above. The Read's data is still written to the host, because a failed Read's buffer
is undefined. A Write whose check fails rolls its page back as for poison, and a
second failure of the page fails the command with the status of that check.

A namespace with PI type 0 and metadata of 8 or 16 bytes moves the metadata between
the host's metadata buffer and the metadata slot in both directions without checks.

Completions and interrupts
--------------------------

Every fetched command yields exactly one CQE, on the CQ its SQ is bound to, except
the SQEs of a fetch read that failed twice and the SQEs that Delete SQ drops before
they reach admission. The CQE holds dwords 0 and 1, the SQ head,
the SQ ID, the CID, the phase tag and the status. Dword 0 of an admin command comes
from firmware. A Zone Append that completes with success carries its assigned LBA,
bits 31:0 in dword 0 and 63:32 in dword 1. Every other dword 0 and 1 is 0. The SQ head
is one past the last entry of that SQ that was handed to admission, in queue order.
It does not point past an entry that has not arrived, so the host never sees a slot as
free before its SQE has been read.

.. list-table:: CQE status
   :header-rows: 1

   * - Command
     - Completes when
     - Status
   * - Read, Receive
     - Its last write response is back, or its back-end completion has an error
     - The back-end error, else the first data error, else success
   * - Write, Zone Append, Set Zone Descriptor Extension
     - Its back-end completion has arrived and its data-done descriptor has been sent
     - The first that is not success, in arrival order
   * - Flush, Send other than Set Zone Descriptor Extension
     - Its back-end completion arrives
     - The back-end status
   * - Admin
     - Firmware writes CPL_STATUS
     - The status from firmware
   * - Failed admission check
     - At once
     - The status of the check

A data-done descriptor counts as sent, and as arrived for the status order, in the
first cycle it is offered on ``m_desc``, where it stays until the back end takes it.
A back-end completion taken on ``s_cpl`` at the end of that cycle counts as arriving
first.

Two statuses override the table. A command marked stopped by Abort completes with
Command Abort Requested, unless it is a placed Zone Append or Send. Otherwise an I/O
command whose completion is picked while its SQ is marked deleting completes with
Command Aborted due to SQ Deletion, unless it is a placed Zone Append or Send.

A Zone Append or a Zone Management Send is placed in the cycle in which ``s_cpl``
takes its back-end completion with success. Nothing overrides its success, neither an
Abort or timeout that stopped it earlier nor SQ deletion, and a later Abort answers
not found and sends no abort-tag descriptor. An Abort or timeout that stopped it
before that cycle can still send an abort-tag descriptor after it, which the back end
ignores because it has completed the command. A Zone Append or a Send completes with
0/07h only when an Abort stopped it and its back-end completion is not a success (see
Abort). A timed-out Send whose completion is not a success completes with the first
error in arrival order, as every timed-out command does.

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

A CQE written while its vector is closed (masked, or MSI-X disabled or the function
masked) brings no message of its own. It makes its vector pending, which sets the PBA
bit while the vector stays closed, and the one message sent when the vector opens
covers it. A close also withdraws the per-CQE messages of the vector that still wait
in the block, however briefly the vector closes. Those whose CQEs were written after
the vector's last message make it pending as well and share that one message, and the
others are dropped, so the PBA bit is set only for CQEs written since the vector's last
message. Any message that goes out clears its vector's PBA bit, a withdrawn message
and the coalescing count, because it covers the CQEs behind them. A message sent for
the vector's PBA bit, for a withdrawn message or by the coalescing rule, or sent while
the vector has its PBA bit set or a withdrawn message, also covers the per-CQE messages
of the vector that still wait in the block, and those are not sent. The vector's state counts at the edges given in the table of
messages held back by a closing change, and a CQE whose address is first shown on
``m_axi`` within four cycles of such an edge can count as written on either side.

Error log and status codes
--------------------------

Each error event writes an 8-byte entry to the 32-entry error-log FIFO: code [7:0],
queue ID [15:8], tag [25:16] and information [63:32]. The queue ID of an entry about
a command is its SQ ID, except for code 40h, whose queue ID is 0.

Each unit keeps one event until it can enter the log, so while firmware does not read
the log it holds 32 entries and up to one waiting event per unit. An event of a unit
whose earlier event still waits is lost and counted, and the count is written to the
log as an entry with code 7Fh, queue ID and tag 0, and the number of events lost since
the previous such entry in its information field. The count saturates.

Codes 11h, 30h and 50h set CSTS.CFS, which only ``rst_n`` clears. The information of
codes 22h, 24h and 25h is the command's status as its first error or stop has set it,
so a Read that Abort stopped before its check failed logs 007h.

.. list-table:: Error cases
   :header-rows: 1

   * - Case
     - Effect
     - Status in the CQE
     - Code
     - Information
   * - Doorbell of a queue that does not exist
     - Write ignored
     - None
     - 01h
     - Value written
   * - Doorbell value out of range
     - Write ignored
     - None
     - 02h
     - Value written
   * - SQE read error or poison, first time
     - Read retried
     - None
     - 10h
     - Fetch slot [16:14], first entry index [13:0]
   * - SQE read error or poison, second time
     - SQEs dropped, CSTS.CFS set
     - None
     - 11h
     - As for 10h
   * - PRP list, SGL segment or metadata SGL read error or poison
     - Retried once, then the command fails
     - 0/04h Data Transfer Error
     - 12h, 13h
     - Low 32 bits of the list line address
   * - Copy range entry read error or poison, first time
     - List step restarted
     - None
     - 14h
     - Low 32 bits of the read's host address
   * - Copy range entry read error or poison, second time
     - Command fails
     - 0/04h Data Transfer Error
     - 15h
     - As for 14h
   * - Write data read error or poison, first time
     - Page rolled back and read again
     - None
     - 20h
     - Low 32 bits of the page's host address
   * - Write data read error or poison, second time
     - Command fails
     - 0/04h Data Transfer Error
     - 21h
     - As for 20h
   * - Write PI check failure, first time
     - Page rolled back and read again
     - None
     - 26h
     - Status of the check
   * - Write PI check failure, second time
     - Command fails
     - 2/82h, 2/83h, 2/84h or 2/88h
     - 27h
     - Status of the check
   * - Host write error on Read data or metadata
     - Command fails
     - 0/04h Data Transfer Error
     - 22h
     - Status
   * - DRAM write error, also in a Copy's verify step
     - Command fails
     - 0/04h Data Transfer Error
     - 23h
     -
   * - DRAM read error, also in a Copy's verify step
     - Command fails
     - 0/04h Data Transfer Error
     - 24h
     - Status
   * - PI check failure on a Read
     - Command fails, data still sent
     - 2/82h, 2/83h, 2/84h or 2/88h
     - 25h
     - Status
   * - PI check failure in a Copy's verify step
     - Command fails
     - 2/82h, 2/83h, 2/84h or 2/88h
     - 28h
     - Status
   * - CQE write error
     - CSTS.CFS set
     - None
     - 30h
     - Write response [17:16] and CID [15:0]. The queue ID field holds the command's SQ
       ID and the tag field is 0.
   * - MSI-X write error
     - Logged only
     - None
     - 31h
     - Write response
   * - Back-end command timeout
     - Data stopped, abort-tag descriptor, tag kept until the back end completes it
     - The first error in arrival order, else 0/06h Internal Error
     - 40h
     - Cycles since the back end took the command descriptor
   * - Command admitted unindexed
     - Abort cannot find it
     - None
     - 41h
     - CID
   * - Context memory parity error
     - CSTS.CFS set. In queue context, fetching also stops until CC.EN is cleared, and
       a doorbell whose check hits the error is ignored.
     - None
     - 50h
     - Diagnostic only
   * - Admission check failed
     - Completed at once
     - Status of the check
     - 60h
     - Status
   * - Events lost
     - None
     - None
     - 7Fh
     - Number lost

Command timeouts are checked by a sweep that reads one tag every SWEEP_INTERVAL
cycles, or every three cycles when SWEEP_INTERVAL is below 3, so a full sweep takes
1,024 of these periods. A new SWEEP_INTERVAL takes effect when the period running at
its write ends. After a timeout the sweep waits until the timeout's error-log entry
has been taken. A command's age counts from the cycle in which the back end takes its
command descriptor on ``m_desc``, and a command whose back-end completion has arrived is no longer checked. A
command is therefore found at most one full sweep plus one period after its age
reaches CMD_TIMEOUT, while the error log has room. A timed-out command gets an abort-tag descriptor (see
Descriptors), and its tag stays in use until the back end completes it. Its data is
stopped as for a found Abort: a Write in its stream writes no more data to DRAM and
its data-done carries 0/06h Internal Error unless an earlier error set its status,
and a Read never enters a device-to-host context. The command completes with the
first error status in arrival order, and with 0/06h Internal Error when every event
reports success.

Enable, disable and shutdown
----------------------------

When CC.EN is written to 1 while CSTS.RDY is 0, the admin queues are loaded from AQA,
ASQ and ACQ (admin CQ on vector 0, interrupts enabled) and CSTS.RDY rises.

When CC.EN is written to 0, the block quiesces in this order:

1. Fetching stops at once, and no new write burst (CQE, MSI-X or data) starts on
   ``m_axi`` or ``m_dram``. No fetch read, write burst or descriptor other than the
   quiesce descriptor is first shown later than the edge after the one at which the
   CC write's response is first shown. A Write data or PRP list read whose address was
   already waiting inside the block (for example for pacing tokens) can still be
   issued, and its data is dropped.
2. A burst whose address was accepted still sends all its data beats. Where its data
   will not come, the beats carry zero strobes.
3. Reads still in flight are dropped as they return, and every outstanding write
   response on both masters is awaited.
4. A quiesce descriptor carrying the consumed-credit count tells the back end that
   every tag is dead. Its quiesce completion ends the back-end side.
5. Queue state, the tag pool, the CID table, the credit reservations and the CQ
   reservations are reset, and then CSTS.RDY falls.

Firmware state tied to commands is dropped when the quiesce starts. The mailbox is
emptied, and an admin command that arrives while the quiesce runs is dropped and
counted in QSC_DROP. A queue operation in progress ends with QOP_STATUS status 6 (Cancelled) and
sets done. A move in progress ends with no MOVE_DONE result, and move results not yet
read are discarded. An open Abort request ends with no answer. MOVE_CMD, ABORT_REQ and
QOP_STATUS read not busy once the quiesce completes, and QSC_DROP records what was
dropped.

Firmware completions and move, queue operation and Abort requests are taken only
while CC.EN and CSTS.RDY are 1, CC.SHN is 00b and no quiesce has started. A request
written at any other time (before CSTS.RDY rises, while a quiesce runs, after it, or
after a shutdown) is ignored, and its register keeps its busy bit and fields. No admin
command reaches the mailbox before CSTS.RDY rises, so firmware has no request to write
then.

No host read or write starts after CSTS.RDY has fallen. The consumed count is not reset,
because the back end's limit is counted from the hardware reset.

While a quiesce runs, the block takes and drops every command, data-done and abort
descriptor that has not yet been sent, and drops all back-end completions other than
the quiesce completion.

Writing CC.SHN to a nonzero value while enabled sets CSTS.SHST to 01b, runs the same
sequence and then sets CSTS.SHST to 10b with CSTS.RDY still 1. The block stays
quiesced until you clear CC.EN, which makes CSTS.RDY fall. The next write of CC.EN to
1 clears CSTS.SHST and enables the block again.

Requests that meet on one resource
----------------------------------

.. list-table:: Outcomes
   :header-rows: 1

   * - Requests
     - Outcome
   * - SQ tail doorbell and a fetch of that SQ in one cycle
     - The fetch uses the tail from before the doorbell, and the next fetch decision
       of that SQ sees the doorbell. No entry is fetched twice or left behind.
   * - CQ head doorbell and a CQE post on that CQ in one cycle
     - Both applied. The next fullness check uses the new head.
   * - Two CQ head doorbells of one CQ in consecutive beats
     - The second is checked against the head that the first left
   * - Two BAR0 writes to one register in one burst
     - Applied in beat order
   * - BAR0 read and write of one register in one cycle
     - The read returns the old value, because it takes the register in the cycle its
       read beat is formed
   * - Reads and writes in flight on BAR0 at the same time
     - Order is free
   * - MSI-X table write and a message of that vector in one cycle
     - The message goes first and uses the old address and data
   * - MSI-X table read and earlier table writes
     - The read waits for every table write beat accepted before it, so it never
       returns a half-written entry
   * - PBA set and clear of one vector in one cycle
     - The bit stays set
   * - IRQ_STATUS event and a firmware clear in one cycle
     - The cause stays set
   * - ABORT_ANS read and a new answer in one cycle
     - The new answer stays valid
   * - Delete SQ and a doorbell to that SQ
     - The doorbell is accepted and has no effect
   * - Delete SQ and the SQE being handed to admission
     - The SQE may still be admitted, and it then completes like any other command
   * - Credit limit update and a drain in the same cycle
     - Both applied. The credit check in that cycle uses the old values.
   * - Back-end completion and data-done of one Write in one cycle
     - The back-end completion counts as first. The data-done's cycle is the first cycle
       it is offered on ``m_desc``.
   * - Abort and the completion of the same command
     - See Abort. The CQE always agrees with the answer.
   * - Abort stop and the data-done of the same Write
     - A data-done already being sent keeps its status. The CQE still carries 0/07h.
   * - Delete SQ and a completion of that SQ
     - A completion picked before the SQ is marked deleting keeps its status
   * - Abort and the fetch of the same command
     - See Abort. Each SQE of that SQ reserved when the request arrives is matched.
   * - Command timeout and the completion of the same tag
     - A tag freed in the cycle of its check is not timed out
   * - CC.EN clear and a CQE waiting for write responses
     - The CQE is dropped. Its data writes complete.
   * - Several commands ready to complete
     - The order of their CQEs is free and does not follow the order of their events.
       Once the last event of a command other than an Asynchronous Event Request has
       arrived, at most 1,040 other CQEs are posted before its own CQE.
   * - Two Zone Appends to one zone
     - The back end decides their order, and their CQEs may come in either order
   * - A Zone Management command and other commands on its zone
     - The back end decides their order. A Reset Zone racing Zone Appends, or a Set
       Zone Descriptor Extension racing a Zone Append to an empty zone, takes effect
       where the back end carries it out, and the CQEs may come in either order.
   * - Abort of a Zone Management Send and its back-end completion with success
     - As for a Zone Append: placed when ``s_cpl`` takes the completion, Abort answers
       not found and the CQE carries success
   * - Abort of a Zone Append and its back-end completion with success
     - The command is placed in the cycle in which ``s_cpl`` takes the completion. The
       Abort answers not found, even one that stopped it earlier, and the CQE carries
       success and the LBA. An abort-tag descriptor already queued or shown can still
       reach the back end after the completion, and the back end ignores it.
   * - ZASL write and the admission of a Zone Append
     - The command is checked against the old or the new limit

Limitations
-----------

The block does not support the following. The first two are refused at admission
as the table under I/O commands shows, and you must not use the others.

* PSDT 11b.
* Broadcast Flush (NSID FFFFFFFFh).
* Keyed, transport and offset SGL descriptors.
* Per-CQ pending lists. Completions are posted through one path, and the CQ entry
  reservation is what keeps a full CQ from holding it. Only a completed Asynchronous
  Event Request, which holds no reservation, waits apart from that path.
* Extended-LBA formats, NVM subsystem reset, pin-based and MSI interrupts, and memory
  page sizes other than 4 KiB.
* A count of lost error-log entries in ELOG_STATUS. Lost entries are counted in the
  log itself (code 7Fh).

Protocol models
---------------

The host-to-device page protocol and the staging pointer rules were model-checked
before the staging RTL was written, and the two-cycle page commit was checked in a
third model once the tuple checks were added. ``make model`` runs the three models,
outside CI.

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
   * - ``staging_commit``
     - The pipeline model's command and segment on a protected namespace with
       PRACT clear. The command has two sectors of three beats, so its first two
       pages end inside a sector, and the tuple of the first sector crosses a host
       boundary and arrives in two metadata beats. Every page is committed two
       cycles after its last clean beat, with up to two failures shared between
       poisoned data or metadata beats and failed checks, and every same-cycle
       combination of arrival, check result, drain, read issue, metadata block
       write and stop.
     - No error in 755 states, each of the eleven cover points reached

The models check that no failed beat is drained or counted as credit, that every
committed beat is drained exactly once and in order, that each command gets exactly
one data-done and one completion, that credit is never used beyond what the back end
has authorized, and that no state other than the finished one is stuck. The commit
model also checks that every staging entry is owned by exactly one side (free,
written and not yet committed, or committed and not yet drained), that a write lands
only on a free entry, and that a commit takes only written entries whose beats
passed their checks. It checks that nothing of a discarded page is committed, kept
in staging or counted as credit, and that a data block is credited when it drains
and the metadata block when it is written, each exactly once and data blocks in
order. It also checks that the beats of a sector are committed only after the check
of that sector, even when the check completes in a later page, and that the tuple
of a sector reaches the metadata slot in the commit of its sector or not at all. The
deliberate faults in ``dv/model/faults.tsv`` break each of these checks in a copy
of the model, and ``make -C dv/model faults`` requires every copy to fail with the
expected error.

In the commit model a page's last clean beat waits in two check stages, and the
result of the check of the beat in the second stage arrives with the next cycle's
events. A failure in the cycle of a commit, a poisoned beat of the next page or a
failed check, cancels the commit, and the write pointer reloads the boundary before
it. A failure one cycle later finds the commit landed and reloads the new boundary.
Both orders are reached, and no failed or dropped beat is committed or drained.

Each read in the commit model carries, ahead of its data and on the same ID, the
metadata beats of the sectors that end in it, and they fill the stream's host
metadata block. A sector is checked two cycles after its last beat is written, and
a page commit moves the boundary to the last sector end in the page. The part of a
page that ends inside a sector is therefore committed with the page that completes
the sector, and a later rollback refetches from that sector end, which can lie
inside a page. A tuple is stored in the metadata slot in the commit of its sector,
and the metadata block is written, and counted as credit, once every tuple in it is
stored. A stop before then leaves the block unwritten, and data-done counts only the
blocks written.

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

The models leave out several streams sharing the drain, the checkpointed protection
state (the checks of a sector are one result at its last beat), wrap of the 32-bit
credit counters, and Abort's CID lookup. The commit model also leaves out the byte
level of the data, and with it the carry of a page that ends inside a beat. It
leaves out namespaces with PRACT set or with metadata and no protection information,
commands of more than one metadata block, and the credit limit and reservations that
admit a command, which the page protocol model checks. It counts failures since the
boundary last moved rather than marking the failing page as retried, so a second
failure on another page of the same attempt stops the command earlier than the
design does.
