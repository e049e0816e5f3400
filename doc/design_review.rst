Design review
=============

The architecture plan was reviewed before design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it and reported the
faults they could show. A second reading of the plan added cases R1 to R5. A later
review of the changes made after the first release (SGL, host metadata with PRACT
clear, the two-cycle page commit, the stops of Abort and timeout, the AER holding
FIFO and the quiesce's drop of firmware work) added cases L1 to L5. A review of the
change that drives every output of the large units from their registers, so that no
path runs from an input straight to an output, added cases P1 to P7. A review of the
32b and 64b Guard formats with storage tags added cases G1 to G4, and a review of Zone
Append added cases Z1 to Z6 and Z20 to Z23. A review of Zone Management Send and
Receive added cases ZM1 to ZM4, and a review of Copy added cases C1 to C5. Each row
gives the failing case, its severity, the fix now in the design, and the test or run
that covers it. For L1 to L5 the Fix column gives what the specification requires in that case, as
the tests found it, and says where a test fails.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - O1
     - A picked SQ is picked again before its new head is written back, so its
       entries are fetched twice. A doorbell between the fetch's read and its head
       write-back is lost against a stale compare, so entries wait forever.
     - high
     - The picked SQ is masked until write-back. "Has work" is recomputed at
       write-back against the current tail, and a same-cycle doorbell wins.
     - ``many_queues`` and ``queue_sizes`` (an entry fetched twice shows as a second live CID, a lost one as a missing CQE), with the queue context checker's masked-pick assertion
   * - O2
     - Firmware's completion of Identify is posted while the data write is still
       outstanding on another ID, so the CQE passes its data.
     - high
     - Moves report done only after every write response, and firmware completes
       the command after move-done.
     - ``admin_moves`` (Identify with slow write responses)
   * - O3
     - One full CQ holds about 1,016 parked commands and their tags, so every other
       SQ stops.
     - high
     - One CQ entry is reserved per fetched SQE, so a full CQ stops only its own SQs.
     - ``cq_full``
   * - O4
     - Admin data moved into a slot consumes credit that no data-done reports, so
       writes stop after enough admin moves.
     - high
     - Admin moves neither reserve nor consume credit.
     - ``admin_moves`` (full-length Writes under a credit window of one command after admin moves)
   * - O5
     - Eight tags held for the urgent class in round-robin mode cap the block at
       1,016 commands.
     - high
     - Tags are held back only while WRR with urgent is selected and an urgent SQ
       exists.
     - ``inflight_1024``
   * - O6
     - An Abort that misses the lookup is answered "not aborted", and the held
       window then aborts the command at admission, or a newer command reusing the
       CID.
     - medium
     - The Abort waits for the fetch reads of that SQ outstanding at the request,
       matches only their SQEs, and answers after that.
     - ``ctag_unit`` Abort cases, ``abort_race`` (the request from 40 cycles before to 40 cycles after the SQE read returns, then the CID reused at once) and ``abort_states`` (answer and completion status agree in every state)
   * - E1
     - A back-end abort of the second Write in a stream skips the first Write's
       undrained beats, and the aborted Write's beats in flight land as the next
       command's data.
     - high
     - The stop is recorded against the command's pages, its beats in flight are
       dropped by count, and the read-side skip waits for the drain to reach it.
     - ``h2d_unit`` cases that stop the second command of a stream while the first drains and one of its pages is refetched
   * - E2
     - An SQ deleted with a fetch read outstanding drains to zero, is re-created,
       and then the stale SQEs are admitted.
     - high
     - The in-flight count includes reserved tags of outstanding fetch reads, whose
       SQEs are dropped on return, and no retry is issued for a deleting SQ.
     - ``sq_delete`` (deletion with commands mid-transfer) and ``sq_recreate`` (deletion with a slow fetch read outstanding, re-creation on the same ID at once)
   * - E3
     - CC.EN cleared with Writes in progress never reports their consumption and
       leaves stale reservations, so after a few clears no full-length Write can
       start.
     - high
     - The quiesce descriptor carries the consumed count, and reservations are reset
       with the tag pool.
     - ``credit_tight`` and ``cc_en_toggle`` (CC.EN cleared in mid-write, then full-length Writes)
   * - E4
     - After reset, parity is checked on never-written context entries, and MSI-X
       mask bits held in a RAM read random.
     - high
     - Written bits in registers gate every parity check. Mask bits and PBA are
       registers.
     - the random-start tests (``top_*_random_init``) and ``admin_bringup`` (reset values of the vector controls)
   * - E5
     - CC.EN cleared with a host write burst half sent stops its data beats, the
       bridge never returns a response, and CSTS.RDY never falls.
     - high
     - Only new bursts stop. An accepted burst sends all its data beats, and the
       DRAM reads feeding it are kept.
     - ``cc_en_toggle``, ``perf_disable`` and ``cc_en_burst`` (CC.EN cleared with the address only, part of the data, and the last beat sent with the response outstanding)
   * - B1
     - Under saturation the held urgent tags queue behind hundreds of transfers, so
       the ninth urgent command waits tens of thousands of cycles.
     - high
     - Urgent commands go to the head of both data queues, with one stream and one
       device-to-host context kept for them while an urgent SQ exists.
     - ``perf_urgent`` (a series of urgent commands with all 127 other queues saturated)
   * - B2
     - Urgent reads outside the token bucket add to a backlog that grows with each
       one, past the 450-cycle budget.
     - high
     - Urgent reads are charged to the bucket and may drive it negative.
     - ``perf_urgent``
   * - B3
     - With PRP1 offset 20h and 512-byte sectors, 448 bytes of a sector are committed
       before its guard is known.
     - high
     - The boundary advances only at page ends, and a tuple is written only once the
       page holding its sector's last byte has committed (see R3).
     - ``h2d_poison`` and ``pi_types`` (failures in protected pages, checked for DRAM and credit)
   * - B4
     - Strided CIDs fill one set of the CID table and a blocked insertion stops
       admission, including urgent entries.
     - medium
     - Insertion never waits. An entry that does not fit is admitted unindexed and
       logged, and an Abort of it answers "not found".
     - ``cid_set_fill`` (sixteen strided CIDs in one set, urgent commands admitted meanwhile, Aborts of the unindexed ones)
   * - R1
     - The CQE's SQ head is the fetch head. With a fetch read outstanding or retried,
       the host sees slots as free, refills them, and the late read returns the new
       SQEs, so commands are lost and others run twice.
     - high
     - A second head per SQ advances in queue order over SQEs received without
       error. It is the CQE's SQ head, and the fetch head is used only for
       arbitration.
     - every top-level test (the scoreboard checks each CQE's SQ head against the entries fetched) and ``sqe_retry`` (slots refilled at once from each SQ head, with slow, poisoned and retried SQE reads)
   * - R2
     - A failed Write sends data-done while its DRAM writes are still outstanding.
       The tag is reused and a late burst overwrites the new command's data, and the
       consumed count is too low.
     - high
     - A failed or stopped Write first skips its remaining committed beats and
       collects every DRAM write response. Only then is data-done sent with the final
       count, and the tag freed.
     - ``h2d_unit`` DRAM-error and stop cases, ``error_mix`` (DRAM write errors)
   * - R3
     - With protection information the boundary moves at checked sector ends, so
       3,584 bytes of a page whose last beat fails twice are already in DRAM and
       counted.
     - high
     - The boundary moves only at page ends, with the running guard checkpointed
       there. With PRACT clear, a host tuple is checked at the page holding its
       sector's last byte, and a mismatch rolls that page back like poison.
     - ``h2d_poison`` (poison in the last beat of a protected 4 KiB page), ``meta_poison`` and ``pract_clear`` (the same with PRACT clear, and tuple mismatches once and twice), ``h2d_unit`` tuple check cases
   * - R4
     - Asynchronous Event Requests hold every admin CQ reservation, so no later admin
       command is fetched.
     - high
     - The request returns its admin CQ reservation when it enters the mailbox and
       leaves the admin count when firmware pops it. Its completion waits apart for
       an entry that is neither filled nor reserved.
     - ``aer_admin`` (admin CQs of 2 and 4 entries with requests outstanding), ``ctag_unit`` held completions, ``qctx_aer_unit`` (the admin CQ is never over-committed)
   * - R5
     - ``rst_n`` alone in mid-traffic leaves the bridge expecting data beats and the
       back end's credit total far ahead of the reset consumed count.
     - high
     - The specification requires the bridge ports, the DRAM port and the back end to
       be reset together with the block.
     - ``hw_reset`` (the testbench resets the bridge, DRAM and back-end models with the block)
   * - L1
     - A 128 KiB Write fails at its fifth page by a second poison, a second tuple
       mismatch, an Abort, a timeout or the deletion sweep. The stream keeps its room
       bit low until the walk's last page has arrived, but the walker sends no page
       while room is low, so the stream hangs and no later Write can take it.
     - high
     - Once a command has failed for good, its stream keeps the room bit high until
       the walk's last page has arrived and drops those pages unread, and the failed
       command counts as finished for the stream's next intake. In every case the next
       Write took the same stream and completed, with no byte of the failed page in
       DRAM or credit. The microarchitecture's sentence on the room bit was corrected
       to this behavior.
     - ``h2d_review_unit`` (every cause, with the seven other streams held), ``failed_write_same_stream`` (every cause but the tuple mismatch)
   * - L2
     - A Write waiting for a stream while all eight are busy is aborted or times out.
       If the stop is lost, the Write later enters a stream, reserves credit and
       writes its data to DRAM after its abort descriptor.
     - medium
     - A Write found before it has entered a stream is stopped when it enters one and
       writes no data to DRAM, and a timeout stops it in the same way. The Write read
       no host data, wrote no DRAM, sent a data-done of zero blocks with 0/07h or
       0/06h, and left no credit reserved, and all eight streams took Writes
       afterwards.
     - ``write_stop_waiting``
   * - L3
     - Firmware deletes an SQ with commands in flight and the host then clears CC.EN.
       A lost done pulse would refuse every later queue operation, and a deletion
       counted as busy would keep CSTS.RDY from falling.
     - high
     - A queue operation in progress ends with QOP_STATUS status 6 and sets done, and
       QSC_DROP records it. CSTS.RDY fell within 430 cycles of the clear (the limit is
       8,000), and queue creation, deletion and traffic worked after the next enable.
     - ``delete_sq_disable`` (the clear 2, 60 and 600 cycles into the deletion)
   * - L4
     - The tag unit sees the stop a cycle late and pushes an admin SQE into the
       mailbox in the cycle in which the quiesce empties it, so firmware sees a
       command after the drop, or the drop count misses it.
     - medium
     - The mailbox takes no entry from the first quiesce cycle until the clear, and
       every admin command that arrives in that time is dropped and added to the
       QSC_DROP count. Before this fix an SQE pushed in the first quiesce cycle was
       discarded without being counted. No push reached the second or third quiesce
       cycle at any SQE arrival, at the top level or in the tag unit's bench, and the
       register unit's checker asserts that the mailbox stays empty while a quiesce
       runs.
     - ``mailbox_quiesce`` (the SQE's arrival swept from 10 cycles before to 14 after the clear), ``ctag_review_unit`` (the tag unit pushes an SQE taken one cycle before the stop in the first quiesce cycle and drops a later one)
   * - L5
     - With 512-byte Data Blocks a page is eight beats, and page N commits in the cycle
       in which a poisoned beat of page N+1 arrives. A reload to the old boundary with
       the commit landing, or the reverse, would drain failed or stale entries to DRAM
       and count them as credit.
     - high
     - A failure takes precedence over a commit in the same cycle. The commit of page N
       is cancelled, the write pointer reloads to the boundary before page N, and both
       pages are read again, with only page N+1 marked as retried. With the poisoned
       beat from one to five cycles after page N's last beat, once and twice, every
       DRAM beat was written once with the right data, and the credit used equalled the
       beats written.
     - ``h2d_review_unit`` (commit against rollback and second failure)
   * - P1
     - The AER grant leaves a register one cycle after the reservation, while the tag
       unit still holds its request. If the queue context unit took a second entry in
       the grant's cycle, each completed AER would leak one admin CQ entry, and the
       admin SQ would stop once none is left.
     - high
     - The take that reserves the entry also restarts the eight-cycle settle, so no
       second take can follow in the grant's cycle. The queue context checker asserts
       one grant for each request and that every grant was asked for.
     - ``qctx_aer_unit`` (a reset and a stop swept over cycles 0 to 12 of one
       request), ``aer_admin``
   * - P2
     - The admin SQ mask now follows a registered copy of the AER request, so the
       arbiter can still pick the admin SQ in the request's first cycle. If that pick
       reserved its CQ entry after the grant's room check, one free entry would be
       given twice and a CQE would overrun the host's head.
     - high
     - A pick in the request's first cycle reaches its fetch request six cycles later,
       and the earliest take is in the eighth cycle, so the settle still covers it. The
       checker asserts that the admin SQ is not eligible in any cycle after a request.
     - ``qctx_aer_unit``, ``aer_admin``
   * - P3
     - Registering only MSI-X Enable would let one configuration write that clears
       Enable and Function Mask together show the interrupt logic a pair of values
       that never existed, and a pending vector could send its message while
       disabled.
     - medium
     - Both bits are registered in the same stage where they enter ``smb_cq``.
     - ``msix_enable_mask`` (both bits changed alone and in one cycle, with PBA bits
       pending)
   * - P4
     - A ready of the Read intake that took the urgent bit from a register would, in
       the cycle after an urgent record left, offer the reserved context to a normal
       Read, and an urgent Read would then wait behind a 128 KiB transfer.
     - high
     - The reserved context is offered only to a record that was already offered as
       urgent in the cycle before, which holds because the tag unit keeps an offered
       record until it is taken. The device-to-host checker asserts that the reserved
       context takes only urgent records.
     - ``wrr_urgent``, ``perf_urgent``
   * - P5
     - A firmware move ready that needs room in both move FIFOs lets host-to-slot moves
       held behind a Write that waits for credit block a slot-to-host move, and a
       second move command holds the APB bus for that time.
     - medium
     - ``fwm_ready`` has one bit for each direction, from that direction's FIFO level,
       and the register unit takes a move on the bit that its registered direction
       selects.
     - ``ctag_unit`` (slot-to-host moves taken while the host-to-slot move FIFO is
       full; the test fails on a ready that needs both)
   * - P6
     - Reset gates of the buffer-DRAM port placed in ``smb_top`` would be in no unit
       that is laid out, so their paths from ``rst_n`` to the ports would never be
       placed, timed or proved.
     - medium
     - The gates sit in ``smb_hif``, next to those of ``m_axi``, and are laid out and
       proved with it.
     - ``make pnr`` (the ``smb_hif`` row), the host port checker's DRAM gate
       assertion, and the top-level reset checker in ``reset_random`` and
       ``hw_reset``
   * - P7
     - The Read's write address loses its quiesce term. A registered address shown in
       the first cycle of a quiesce must not be taken, or a new bus transaction would
       start while ``qsc_stop`` is high.
     - medium
     - The host port takes no write address while ``qsc_stop`` is high, and its
       checker asserts it. The address stays withdrawn when its own Read is stopped.
     - ``cc_en_toggle``, ``shutdown``, ``read_stop_aw_held``
   * - G1
     - The metadata slot grows to 4 KiB while its base keeps a 2 KiB alignment. With
       the base at 0x800, a 128 KiB Read of 512-byte sectors on a 64b Guard namespace
       reads its 4,096 bytes of tuples in one burst from 0x800 to 0x17FF, across a
       4 KiB boundary, and a DRAM that wraps returns another tag's tuples.
     - high
     - META_BASE is 4 KiB aligned (bits 11:0 read 0), so each slot lies in one 4 KiB
       block. A checker on ``m_dram`` asserts that no burst crosses 4 KiB, and the
       device-to-host checker asserts the metadata read's address and length.
     - ``pif_g1_full_length`` (128 KiB Reads and Writes of 16-byte tuples on several
       tags at once, with the ``m_dram`` checker), ``pif_g1_meta_base``
   * - G2
     - A 4 KiB page of 512-byte sectors brings 128 bytes of 16-byte host tuples, in up
       to three host beats at an MPTR such as page offset 0x03C, but each stream holds
       64 bytes. Tuples 4 to 7 overwrite tuples 0 to 3, so correct data fails with
       2/82h, or with PRCHK 0 wrong tuples are stored.
     - high
     - The host metadata block of each stream holds 128 bytes in two halves and is read
       with one or two host reads.
     - ``pif_g2_mptr_offsets`` (offsets 0, 0x03C and 0xFFC, byte offsets with SGL
       metadata, every PRCHK value, 16-byte plain metadata), ``h2d_unit``
   * - G3
     - With a wider CRC given more pipeline stages, a bad guard in sector 7 is known
       only after page 0 has committed, because the commit lands two cycles after the
       last clean beat and the checkpoint is two stages deep. The page's bytes reach
       DRAM and credit.
     - high
     - Every format folds a whole beat into its guard in the cycle after the staging
       write, so the check result arrives two cycles after the write in every format.
       The stream checker asserts that latency.
     - ``pif_g3_bad_guard_boundary`` (a bad guard in the last sector of a page and in
       a sector cut by a page, for each format, once and twice), ``pif_split_sector``
       (a fault in either part of a sector cut by a page, held until checked),
       ``h2d_unit`` (the commit cases per format)
   * - G4
     - The new admission check of a type 1 reference tag would apply to 32b and 64b
       Guard while 16b Guard kept its data-path 2/84h, so the same command completes
       differently by format.
     - medium
     - A type 1 command with PRCHK [0] set whose ILBRT is not SLBA modulo 2^w completes
       with 1/81h in every format, 16b Guard included. The reference model follows the
       rule.
     - ``pif_g4_admission``, ``pif_admission``, ``ctag_unit``
   * - Z1
     - CAP.CSS says NVM command set only, so a host enables with CC.CSS 000b and
       never sends a Zoned Namespace Command Set opcode, while admission accepts 7Dh
       whatever CC.CSS holds.
     - high
     - CAP.CSS is 41h. Zone Append is admitted only while CC.CSS is 110b and otherwise
       completes with 0/01h.
     - ``zone_css``, ``zone_regs``, ``zone_admission``, ``regs_unit``
   * - Z2
     - Zone Management Send and Receive complete with 0/01h, so a full zone can never
       be reset and the host cannot read a zone report.
     - high
     - Both commands are built. The back end carries them out, and the block checks
       them at admission, carries Command Dword 13 in the descriptor and moves a
       report or a descriptor extension (ZM1 to ZM4).
     - ``zone_send`` (a zone filled by appends, reset by the host and appended to
       again), ``zone_report``
   * - Z3
     - The back end completes a Zone Append with success and an LBA before its
       data-done, and a page then fails twice, so the zone holds a hole that the host
       does not know about.
     - medium
     - The back end completes a Zone Append only after its data-done and places it
       only when that data-done reports success. A checker on the back-end ports
       asserts the rule, and a deliberate environment fault makes it fire.
     - ``zone_mix``, ``zone_staging_retry``, checker fault of an early answer
   * - Z4
     - Both events of a Zone Append are in with success while its CQE waits, and an
       Abort, an SQ deletion or a timeout then turns its status into 0/07h, 0/08h or
       0/06h although the data is placed. The host's retry writes the data twice.
     - medium
     - A Zone Append is placed once ``s_cpl`` takes its successful back-end
       completion. From then on an Abort answers not found, a timeout does not mark it,
       and deletion leaves its status. An Abort found before that is answered as Z23
       gives.
     - ``zone_placed_stop``, ``ctag_unit`` (``za_placed``)
   * - Z5
     - With small zones the range check of SLBA + NLB gives 0/80h on the last zone only,
       and the same append on another zone gets 1/B8h from the back end.
     - low
     - A Zone Append checks only that ZSLBA lies below the namespace size. Crossing a
       zone is reported by the back end.
     - ``zone_small_zones``, ``zone_admission``
   * - Z6
     - A ZASL write during the admission of a Zone Append has no stated outcome.
     - low
     - The specification states that the command is checked against the old or the new
       limit.
     - ``zone_zasl_race``
   * - Z20
     - The host-to-device push keys on descriptor opcode 01h, so a Zone Append moves no
       data and never completes.
     - high
     - The push follows the Write kind that travels beside the descriptor. The tag unit
       checker asserts one host-to-device push per Write kind descriptor taken.
     - ``zone_exactly_once``, ``zone_append``, ``ctag_unit``
   * - Z21
     - Two appends to one zone are placed at once by the back end, and the first then
       fails twice in staging, so the write pointer moved past LBAs that hold no data.
     - medium
     - The back-end rule of Z3. The back-end agent places an append only after a
       successful data-done.
     - ``zone_staging_retry``, ``zone_mix``
   * - Z22
     - An Abort or SQ deletion after both events of a Zone Append have arrived throws
       away the LBA of placed data.
     - low
     - The placed rule of Z4, with a flop per tag that marks a Zone Append.
     - ``zone_placed_stop``, ``ctag_unit`` (``za_placed``)
   * - Z23
     - An Abort found before a Zone Append's back-end completion answers found and the
       CQE carries 0/07h, although the back end, which had not yet received the
       abort-tag descriptor, placed the data.
     - medium
     - The Abort still stops the append at once, but its answer waits for the back-end
       completion. A success answers not found and the append completes with success
       and its LBA, and any other status answers found with 0/07h.
     - ``zone_abort_race``, ``ctag_unit`` (``za_placed``, ``za_abort_wait``)
   * - ZM1
     - A Receive for 128 KiB with four zones left makes the back end write 320 bytes,
       and the whole slot was moved, so the host saw what the tag last held.
     - high
     - The back end's completion carries the report's length, and the block writes
       zeros past it.
     - ``zone_report`` (short reports at several lengths, the slot filled with a
       marker before reuse, the zero tail checked)
   * - ZM2
     - A Reset Zone or a Set Zone Descriptor Extension completes at the back end, and
       an Abort found earlier answers found with 0/07h although the zone changed.
     - medium
     - Every Send takes the placement rule of Zone Append. The back-end port checker
       asserts the back end's side for Sends.
     - ``zone_send_race``, ``ctag_unit``, the checker on ``smb_top``
   * - ZM3
     - A Set Zone Descriptor Extension completes with success before its data-done,
       and a Zone Append placed between them makes the extension impossible to apply.
     - medium
     - A Send completes only after its data-done, and its success says it was
       applied.
     - ``zone_send_race`` (an extension racing an append to the same empty zone),
       ``zone_extension``, the checker on ``smb_top``
   * - ZM4
     - Widening the descriptor for the new fields would change ``m_desc`` for every
       back end.
     - low
     - The descriptor keeps 128 bits. The dword count and Command Dword 13 take the
       NLB, metadata and PI fields that these commands leave free.
     - ``zone_mgmt_admission`` and ``zone_report`` (each descriptor checked against
       its SQE), ``ctag_unit``
   * - C1
     - A Copy's verify step ended before its tuple writes were done. The destination
       descriptor left while tuple writes still waited in the buffer-DRAM write path,
       so the back end could store source reference tags, and a stopped Copy freed
       its tag with a tuple write in flight that landed in the next command's
       metadata slot.
     - high
     - The verify step ends only when every tuple write has its response, a DRAM
       error ends the Copy with Data Transfer Error, and a stopped Copy completes
       only after its DRAM reads and writes have their responses.
     - ``copy_slots`` (the back-end agent compares the metadata slot with the model
       when it takes the destination descriptor, write responses delayed),
       ``copy_stops`` (a stop mid-verify with delayed write responses and the tag
       reused at once), ``copy_verify_unit``
   * - C2
     - A source range's type 1 reference tag was checked only on the data. A range
       whose EILBRT is not the low bits of its SLBA, with the reference tag check
       asked for, failed after a media read with 2/84h, where the NVM Command Set
       gives 1/81h without one.
     - medium
     - The list step checks each entry and gives 1/81h, and admission checks STCR and
       STCW.
     - ``copy_pi`` (the rule on the first, a middle and the last range in each
       format), ``ctag_unit``
   * - C3
     - A Copy waiting in its own queue timed out. With hundreds of Copies outstanding
       and two served at a time, a late Copy reached its list step after the command
       timeout had passed.
     - medium
     - A Copy ages only while one of its command descriptors is at the back end.
     - ``copy_queue`` (many Copies behind a slow back end with a short timeout, and
       one Copy that the back end never answers)
   * - C4
     - The metadata offset of a Copy's sector was ambiguous. Read as the range entry
       size (40 bytes), it would spread tuples over the next tags' slots.
     - low
     - Sector k's metadata lies at k times the metadata entry size.
     - ``copy_slots`` and ``copy_basic`` (the back-end agent lays out and checks the
       slots as the specification gives)
   * - C5
     - A Copy within MCL could get 1/83h from the slot limit.
     - low
     - MCL saturates at one data slot of sectors, and the block checks totals against
       MCL alone.
     - ``regs_unit`` (MCL saturation), ``copy_limits`` (a Copy at exactly MCL)
