Functional coverage
===================

The top-level testbench carries covergroups that record which commands, errors and
events its tests have produced. They are defined in ``dv/tb/tb_cov.svh`` and sampled by
the agents, the scoreboard and a watch on ``rst_n`` and on the firmware's Abort
registers, never from RTL signals, so a bin counts only what the testbench drove or
observed at the ports.
Every covergroup uses coverpoints with explicit bins and plain crosses, because
Verilator, which measures the coverage, ignores ``binsof`` and returns 0 from
``get_coverage()``. The covergroups also compile and run in the simulator of
``make test``, which does not report them.

``make coverage`` builds the testbench with Verilator's user coverage, runs every test
of ``dv/tests.list`` and merges the coverage data of all runs. The report gives the line
and branch coverage of the RTL by file and by unit, the cover points of the checkers
that were never hit, the hit and total bins of each covergroup and every missed bin.
A missed bin that no test can reach is listed in ``dv/verilator/unreachable_bins.list``,
and a cover point that no test of the regression reaches is listed in
``dv/verilator/unreached_covers.list``, each with its reason, and the report marks them
so.

The target fails, and the report ends by naming each unit, cover point or bin at
fault, when any of these holds:

- The tests cover less than 90% of the lines or of the branches of a unit, or of the
  RTL as a whole.
- A cover point is never hit, or a covergroup bin is missed, and it is not listed.
- A listed cover point or bin is hit, or is not found in the coverage data.
- A line of ``dv/verilator/exclusions.list`` or of either list has no reason.
- The coverage data holds no RTL lines, cover points or covergroup bins.

Because a listed cover point that a test comes to hit fails the target, you remove its
line in the same commit as that test.

Covergroups
-----------

.. list-table::
   :header-rows: 1
   :widths: 22 28 50

   * - Covergroup
     - Sampled at
     - Bins
   * - ``cg_command``
     - The CQE of every admitted Read and Write
     - Opcode by data pointer (PRP1 only, PRP2, PRP list, chained PRP list, SGL Data
       Block in SGL1, SGL segments, SGL with a Bit Bucket), by protection (none,
       8-byte metadata, types 1 to 3 with PRACT set and clear), by sector size and by
       length (one block, up to 4 KiB, up to 32 KiB, below 128 KiB, 128 KiB).
       Protection by sector size, and data pointer by the page offset of the first
       host byte (zero, nonzero).
   * - ``cg_status``
     - Every CQE
     - Opcode (Read, Write, Flush, admin) and status class (success, admission,
       data pointer, transfer, protection, back end, aborted)
   * - ``cg_host_read_error``
     - Every host read beat with poison, SLVERR or DECERR
     - Kind by target (SQE, data, PRP list or SGL segment, metadata), target, kind and
       position in the 4 KiB page (first, middle, last beat) by attempt (first, or a
       read issued after an earlier error on the same page or line)
   * - ``cg_host_write_error``
     - Every host write response with SLVERR or DECERR
     - Kind by target (Read data, Read metadata, CQE, MSI-X message)
   * - ``cg_backend_error``
     - Back-end completions with an error, DRAM error responses, and the CQE of a
       command that got an abort-tag descriptor without an Abort request and did not
       complete with Command Abort Requested (a command timeout)
     - The state of the command at the event
   * - ``cg_queue``
     - Every CQE
     - Event (CQE posted, CQ full, CQ wrap with phase flip, SQ wrap) by queue size (2,
       3 to 63, 64 to 16,383, 16,384 entries)
   * - ``cg_doorbell``
     - Every doorbell write, classified by the reference model
     - Valid SQ tail and CQ head, queue not created, value above the size, CQ head
       past the posted entries
   * - ``cg_abort``
     - Every answer read from ABORT_ANS
     - The state of the command when its request was written to ABORT_REQ, and the
       answer
   * - ``cg_control``
     - Every CC.EN clear and CC.SHN write of the host driver, and every fall of
       ``rst_n``
     - Event by traffic phase (idle, commands outstanding with no data moving, host
       data reads outstanding, host data writes outstanding, both)
   * - ``cg_msix_cqe``
     - Every CQE on a CQ with interrupts enabled
     - Mask (unmasked, vector masked, function masked or MSI-X disabled) by
       coalescing (off, on)
   * - ``cg_msix_message``
     - Every MSI-X message
     - Cause (per CQE, coalesced by count, coalesced by time, pending bit after an
       unmask)
   * - ``cg_pi``
     - The CQE of every admitted Read and Write on a namespace with protection
       information
     - Format (16b, 32b, 64b Guard) by PI type by PRACT by opcode by sector size
   * - ``cg_pi_fail``
     - The CQE of every Read and Write on a protected namespace that completes with
       2/82h, 2/83h, 2/84h, 2/88h or 1/81h
     - Format by failed check (guard, application tag, reference tag, storage tag,
       Invalid Protection Information), and that by opcode
   * - ``cg_plain_meta``
     - The CQE of every admitted Read and Write on a namespace with metadata and PI
       type 0
     - Entry size (8, 16 bytes) by opcode by sector size
   * - ``cg_zone_append``
     - The CQE of every Zone Append
     - PI type by PIREMAP by PRACT, and the admission status (admitted, 0/01h, 0/02h,
       0/0Bh, 0/13h, 0/80h, 1/81h)
   * - ``cg_zone_status``
     - The CQE of every Zone Append with a zone status
     - Zone Boundary Error, Zone Is Full, Read Only, Offline, Too Many Active Zones and
       Too Many Open Zones
   * - ``cg_zone_stop``
     - An Abort request, a timeout's abort-tag descriptor or an abort-SQ descriptor
       that meets a placed Zone Append, and the CQE of one aborted before placement
     - Abort, timeout and SQ deletion after its placement, and an Abort found before it
   * - ``cg_zm_send``
     - The CQE of every Zone Management Send that reached the back end
     - Each Zone Send Action with Select All clear, and each but Set Zone Descriptor
       Extension with Select All set
   * - ``cg_zm_receive``
     - The CQE of every Zone Management Receive that reached the back end
     - Report Zones and Extended Report Zones by Reporting Options filter (00h to 07h
       and 10h), and by Partial Report and outcome (a report shorter than the buffer,
       one that fills it, a back-end error)
   * - ``cg_zm_stop``
     - An Abort, a timeout, an SQ deletion or a CC.EN clear that stops a Zone
       Management command
     - Each stop for a Receive, a Set Zone Descriptor Extension and another Send
   * - ``cg_copy``
     - The CQE of every Copy that completes with success or with the status the Copy
       model predicted
     - Entry format (0, 1) by range count (1, 2 to 16, 17 to 255, 256), and the step
       whose check decided the status (admission, list, source, verify, destination,
       none)
   * - ``cg_copy_stop``
     - An Abort, a timeout, an SQ deletion or a CC.EN clear that stops a Copy in
       ``copy_stops``
     - Each stop in each step (waiting for its turn, list, source, verify,
       destination). A Copy can time out only while a command descriptor of it is at
       the back end, so the timeout bins of the waiting, list and verify steps are
       listed as unreachable.

The command states are taken from what the agents have seen of the command. An error
on a CQE write, an MSI-X message or an SQE read is sampled with ``cg_host_write_error``
and ``cg_host_read_error`` like any other.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - State
     - Meaning
   * - ``not_fetched``
     - The SQE has not been read
   * - ``fetch_in_flight``
     - The SQE read has been issued and its data has not returned
   * - ``fetched``
     - The SQE has returned and no command descriptor has been sent
   * - ``read_at_backend``
     - A Read whose descriptor has been sent and whose back-end completion has not arrived
   * - ``read_moving``
     - A Read whose back-end completion has arrived and whose CQE has not
   * - ``write_queued``
     - A Write whose descriptor has been sent and whose data has not been read from the host
   * - ``write_moving``
     - A Write whose data reads have started and whose data-done has not been sent
   * - ``write_done``
     - A Write whose data-done has been sent and whose CQE has not
   * - ``completed``
     - The CQE has been written
   * - ``admin``
     - An admin command

Result
------

The figures below come from the 78 top-level runs of ``dv/tests.list`` in Verilator
(every ``tb_top`` line except the run with the SRAM macro models, which repeats
``prp1_rw`` with seed 1), merged, with the covergroups as first committed. All 78 runs
passed. The unit benches hold no covergroups.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Covergroup
     - Bins
     - Hit
     - Missed
   * - ``cg_command``
     - 100
     - 96
     - 4
   * - ``cg_status``
     - 11
     - 11
     - 0
   * - ``cg_host_read_error``
     - 44
     - 41
     - 3
   * - ``cg_host_write_error``
     - 11
     - 3
     - 8
   * - ``cg_backend_error``
     - 12
     - 9
     - 3
   * - ``cg_queue``
     - 24
     - 20
     - 4
   * - ``cg_doorbell``
     - 7
     - 7
     - 0
   * - ``cg_abort``
     - 12
     - 12
     - 0
   * - ``cg_control``
     - 23
     - 13
     - 10
   * - ``cg_msix_cqe``
     - 11
     - 9
     - 2
   * - ``cg_msix_message``
     - 4
     - 4
     - 0
   * - Total
     - 259
     - 225
     - 34

In that run an abort-tag descriptor counted as a command timeout whenever the stop
model of the recovery tests had not requested an Abort of the command, so the Aborts
that ``sgl_abort`` writes to ABORT_REQ itself were counted as timeouts (the
``read_moving`` and ``write_queued`` bins of ``cp_timeout``).

Missed bins
-----------

After that run the covergroups were changed in three ways: Aborts are taken from the
firmware's ABORT_REQ and ABORT_ANS accesses, so every Abort counts and none counts as
a timeout, resets are taken from ``rst_n`` itself, with the phase of the cycle before,
and ``cg_host_write_error`` gained the MSI-X target (14 bins). Eight tests were added
for the missed bins (``dv/tb/tb_tests_cov.svh``). Seven passed in the simulator of
``make test`` and ``queue_max_wrap`` failed (see below).

All 86 top-level runs were then repeated in Verilator with the changed covergroups and
the new tests. 85 passed and ``queue_max_wrap`` failed as its known issue. They hit
257 of 262 bins, with every bin of ``cg_command``, ``cg_control``,
``cg_host_write_error`` and ``cg_msix_cqe``. The five missed bins are the unreachable
``cg_backend_error.cp_dram_write.write_done``, the three bins of 16,384-entry queues
below, and ``cg_host_read_error.position_x_attempt.first_beat_x_second``, which the
first run hit and this one did not. That bin is reachable and depends on the random
choices of the tests, which changed with the testbench.

The scoreboard of ``queue_max_wrap`` was then corrected (a tag may carry a new command
once its CQE write is issued), and the test passed. Its run in Verilator, merged with
a full ``make coverage`` run of the other tests, hits 260 of 262 bins, every bin of
``cg_queue`` included. The two missed bins are the unreachable DRAM write error after
data-done and the second-attempt poison on a first beat.

Each missed bin of the first run, with its reason and the test added for it:

.. list-table::
   :header-rows: 1
   :widths: 35 45 20

   * - Bins
     - Reason
     - Test
   * - ``cg_backend_error.cp_dram_write.write_done``
     - Cannot be reached. Data-done is sent only after every DRAM write response of
       the command (interface specification, Protocol models), so a DRAM write error
       always finds its Write before its data-done.
     - None
   * - ``cg_backend_error.cp_backend_abort.write_done``,
       ``cg_backend_error.cp_timeout.write_done``
     - The back-end agent answers an aborted Write within 150 cycles of its
       descriptor, before its data-done, and no timeout test holds a Write at the back
       end after its data-done.
     - ``error_states``
   * - ``cg_command.prot_x_sector``: ``type2_pract_x_lba4k``,
       ``type2_checked_x_lba4k``, ``type3_pract_x_lba512``, ``type3_checked_x_lba512``
     - The namespace table of the firmware model has type 2 only on 512-byte and type 3
       only on 4 KiB sectors.
     - ``pi_formats``
   * - ``cg_control``: ``cp_phase.to_host`` and nine crosses of CC.EN clear, CC.SHN
       and ``rst_n`` with a phase
     - Tests that reset in mid-traffic drive ``rst_n`` themselves, which was not
       sampled, and no test clears CC.EN or writes CC.SHN while only Read data is
       moving, or while idle.
     - ``control_phases``
   * - ``cg_host_read_error``: ``slverr_x_sqe``, ``decerr_x_sqe``, ``sqe_x_second``
     - ``sqe_retry`` poisons SQE reads once, and no test fails an SQE read twice.
     - ``sqe_fatal``
   * - ``cg_host_write_error``: ``cp_kind.decerr``, ``cp_target.cqe``,
       ``cp_target.metadata`` and five crosses
     - Write errors are injected only as SLVERR on Read data writes.
     - ``host_write_errors``
   * - ``cg_msix_cqe``: ``vector_masked_x_on``, ``function_masked_x_on``
     - ``msix_mask`` masks vectors that do not coalesce.
     - ``msix_coalesce_mask``
   * - ``cg_queue.event_x_size``: ``cq_full_x_entries_64_to_16383``,
       ``cq_full_x_entries_16384``, ``cq_wrap_x_entries_16384``,
       ``sq_wrap_x_entries_16384``
     - No test holds a CQ of 64 entries or more full, and the 16,384-entry queues of
       ``queue_sizes`` take 500 commands. The three bins of 16,384 entries need more
       than 16,384 commands on one queue pair. ``queue_max_wrap`` holds such a CQ
       full and wraps both queues. It failed in the run above because its scoreboard
       kept a tag in use until the CQE of its command reached host memory. The design
       frees the tag when the CQE write is issued, and the CQE data can still wait
       behind a Read data burst on ``m_axi``, so once the tag pool ran empty the tag
       carried a new command first. The interface specification now states this
       order, the scoreboard follows it, and the test passes in the simulator. The
       Verilator coverage run has not been repeated since.
     - ``cq_held_full`` (64 entries), ``queue_max_wrap``

Random-seed soak
----------------

``make soak`` runs the random top-level tests on fresh seeds, outside CI. A test is
random when ``dv/tests.list`` runs it under two or more seeds. The runs take these
tests in turn, each on the next seed, 200 runs in all by default, and print each test
and seed as it finishes. You set the parallel jobs with ``JOBS``, the number of runs
with ``SOAK_RUNS`` and the first seed with ``SOAK_SEED`` (the time by default). The
logs are kept in ``build/soak/``, and every failure is listed with its test, seed and
first error line before the closing ``N passed, N failed``. A failure found this way
is added to ``dv/tests.list`` as a fixed-seed test, and to ``dv/known_issues.list``
with its reason until it is fixed.

The first soak, with ``JOBS=3`` on a shared machine, was stopped after 75 of its 200
runs for lack of time. Those 75 runs took seeds 1797799208 to 1797799282, every one
of the 20 random tests three or four times, and all passed. The machine finished
about two runs a minute, so the full 200 runs take close to two hours there.
