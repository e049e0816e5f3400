# Samburu-NVMe

Samburu-NVMe is the NVMe 2.0 host-interface controller of a PCIe Gen5 x4
data-center SSD. It sits between the AXI bridge of the PCIe controller and the SSD
back end, serves the admin queue pair and 128 I/O queue pairs, holds up to 1,024
commands in flight, and moves data over a 512-bit path at 400 MHz. Host data of a
Write is checked as it lands in a cut-through staging FIFO, and a failed page is
discarded in one cycle, before buffer DRAM or the back end's credit sees any of it.

```
 s_axi (BAR0)                                            s_apb (firmware), fw_irq
     |                                                              |
 +---v--------------------------------------------------------------v---+
 | smb_regs    CC/CSTS, doorbells, MSI-X table and PBA, mailbox, moves  |
 +---+------------------------------------------------------------------+
     | doorbells, queue operations
 +---v------+  picks  +---------+        +-----------+  SQEs  +----------+
 | smb_qctx |<------->| smb_arb |        | smb_fetch |------->| smb_ctag |
 | queues   |-------------------------->| 8 reads   |        | tags,    |
 +---+------+  fetch requests            +-----+-----+        | join     |
     |                                         |              +--+--+--+-+
     | CQ context                              |       Writes    |  |  | completions
 +---v------+  CQEs, MSI-X                     |   +-------------+  |  |
 |  smb_cq  |-------------+                    |   |  Reads  +------+  |
 +----------+             |                    |   v         v         v
                          |         +----------+--------+ +------+  +--------+
                          |         | smb_h2d staging,  | |smb_  |  | smb_be |<--> m_desc, s_cpl,
                          |         | rollback, drain   | |d2h   |  | credit |     be_credit_limit
                          |         | (smb_pi)          | |(pi)  |  +--------+
                          |         +----+--------+-----+ +-+--+-+
                          |              |        |  m_dram |  |
                          |              |        +---------+--|--> buffer DRAM
                          |   smb_dptr PRP walkers             |
 +------------------------v--------------v--------------------v----+
 | smb_hif   host port: read arbitration and pacing, write ordering |---> m_axi
 +------------------------------------------------------------------+
   smb_copy: Copy range lists, the two back-end steps, the verify step over m_dram
   smb_err: CC.EN quiesce and shutdown, CSTS.CFS, error log, command timeouts
```

## Release 1.5.3

This README describes release 1.5.3 of the block. It mends the MSI-X messages of
`smb_cq`, which could send a second message for CQEs that an earlier message had
covered, and adds no feature:

- A CQE written while its vector is closed no longer waits in the queue of per-CQE
  messages. It makes its vector pending at once, so every CQE written while a vector
  is masked shares the one message sent when it opens. Such a CQE used to queue
  behind a message of another vector that waited for the host, miss its park in the
  PBA, and go out after the unmask although the PBA message had covered it.
- A message sent for a PBA bit or a withdrawn message, or a per-CQE message that
  clears one, covers the per-CQE messages of its vector that still wait, and these
  are dropped.
- A close of the vector, even for one cycle, withdraws its waiting per-CQE messages,
  which then share one message. A withdrawn message whose CQE an earlier message
  covered is dropped, so the PBA bit stands only for CQEs written since the vector's
  last message.
- A vector is not parked while its own message is under way, and a coalescing time
  that runs out as its message is confirmed sets no pending bit. Each used to leave a
  PBA or pending bit behind a message that had covered its CQEs.
- `smb_err` samples a tag's live bits with the timeout sweep's read, so that the whole
  design keeps its synthesis margin (Measured results). No timeout changes.

New tests fail on the RTL of release 1.5.2 and pass on this one: `msix_unmask_queued`
(the reported case, on vectors 0 to 3), `msix_unmask_held_cqe` (a vector opened while
its CQE waits behind a held CQE of another vector), `msix_close_edges` (a vector
closed while its messages wait, with three more windows described under Known issues)
and seeds 121, 125 and 143 of `msix_enable_mask`, now in the regression. The
scoreboard bounds each vector's messages by the CQEs that owe one, and the checker of
`smb_cq` counts a message when its address is confirmed, because a withdrawn message
is read again. Eight mutant rows were drawn over the changed lines.

Release 1.5.2 mended faults of release 1.5.1. The PRP walkers start no page record
during a quiesce, `smb_h2d` counts a stream that is about to close in its idle, and a
Write of an SQ that is being deleted is marked failed within the 32 cycles of the
specification.

Release 1.5.1 mended faults of release 1.5. A completion whose events have all
arrived is posted within a bounded number of other CQEs, a host-to-slot move that
ends in the last line of a host page completes, firmware requests are taken only
while the controller is enabled and ready, a buffer-DRAM read error stops a Read,
the error-log entries 26h and 27h carry the status of the check, a command's
timeout age and a Write's entry into a stream count from the handshake on `m_desc`,
a move whose PRP1 is not dword aligned fails with 0/13h, and a stopped Write starts
no further tuple burst.

Release 1.5 added the data path of the Copy command (19h) of the NVM Command Set in a
new unit, `smb_copy`, and release 1.4 Zone Management Send and Receive. Their
behaviour is unchanged apart from the timeout age of a Copy, which now counts from
the handshake of its command descriptor.

On the RTL of this release:

| Check | Result |
|---|---|
| `.ci/run` in a clean clone with an empty HOME | Run on be55b88 on eight cores with nothing else running: every stage passed in 49 minutes (2,933 s). A run on two cores of 648a255, whose RTL differs only in comments, was stopped at 101 minutes with every stage but `make coverage` passed, so `.ci/run` does not fit the 120-minute limit on two cores (Known issues). Of the later commits, 7a44fda moves the CQE wait and PBA reads that the three new MSI-X tests each carried into one base class without changing a check, and their seven rows were rerun and pass. 9fbc958 drops a register of `smb_err` that only copied the timeout sweep's live sample, after which its 69 timeout, abort, stop, reset and MSI-X rows were rerun and pass, and `make synth`, the layout of `smb_err` with its equivalence and `make gls` were run again (below). The others change only the documents and two RTL comments. |
| `make test` | 240 simulations, all passed, the new MSI-X tests and seeds among them (1,557 s on eight cores). No test is listed as a known issue. Every target is met (Measured results). |
| `make coverage` | 99.5% of lines and 98.5% of branches, every unit over its 90% goal (`smb_cq` at 100% of both, the lowest `smb_qctx` at 95.5% of branches), 45 of 46 cover points (the checker's `c_dst_drop`, a dropped destination descriptor, is never hit and is listed with its reason in `dv/verilator/unreached_covers.list`), and 578 of 582 covergroup bins, the four missed listed as unreachable. The target fails on a unit below 90% and on a missed cover point or bin that is not listed with its reason. |
| `make formal` | Every proof passes except the listed 8-entry staging proof, which stays undecided at its 120-second limit in CI. |
| `make mutants` | Of the 112 rows, 89 killed, 13 proved equivalent, 2 waived and 8 listed as known issues in `dv/mutants/open.tsv` (M100 to M107, Known issues). The seven checker faults each make their assertion fire. The longest equivalence proofs, M04 and M113, took 242 s and 230 s of their 600. |
| `make synth` | On the RTL of this release: every design keeps the 250 ps synthesis margin, `smb_h2d` alone by 1.3 ps, `smb_regs` alone by 2.7 ps, `smb_err` alone by 6.6 ps and the whole design by 21.6 ps. |
| `make pnr` | `smb_cq` and `smb_err` route with no DRC violation and meet setup at WC and hold at BC at 2,500 ps, `smb_cq` on its first layout of this release and `smb_err` on both of its layouts. The other units keep their passing layouts of earlier releases. |
| Equivalence | The routed netlists of `smb_cq` and `smb_err` are proved equal to their RTL. The other units keep the proofs of their earlier layouts. |
| `make gls` | On the RTL of this release, the synthesized `smb_top` netlist passes `prp1_rw` and leaves reset from unknown state with every control output known. |
| `make soak` | On the RTL of this release, seeds 7000 to 7119 on four jobs: 119 passed, and `zone_admission` seed 7036 failed on the testbench's own aim (Known issues). |
| MSI-X seeds | On the final message logic, before the `smb_err` change: `msix_enable_mask` seeds 1 to 300, `msix_vector_mask` 1 to 60, and `msix_mask`, `coalesce`, `msix_coalesce_mask`, `msix_unmask_queued`, `msix_unmask_held_cqe`, `cc_en_toggle` and `reset_random` 1 to 10 each: 430 passed. |

None of the known issues below is a data corruption or a hang.

## Features

- NVMe 2.0 controller registers with a 4-byte doorbell stride, the admin queue and
  128 I/O queue pairs of up to 16,384 entries, physically contiguous queues.
- Round robin, and weighted round robin with the urgent class and the arbitration
  burst, one pick per cycle through a two-level tree.
- Eight SQE fetch reads in flight with one slot kept for urgent queues, in-order
  release per queue, retry of a failed SQE read.
- 1,024 tags, admission checks (opcode, namespace, LBA range, MDTS of 128 KiB,
  PRP offsets, metadata pointer alignment, protection information fields), a command
  descriptor for every Read, Write and Flush.
- PRP1, PRP2 and PRP lists with chaining, walked ahead of the data.
- SGL data pointers: Data Block, Bit Bucket, Segment and Last Segment descriptors,
  blocks of any byte address and length, segments fetched ahead of the data, every
  SGL error status, and metadata SGL segments.
- Eight host-to-device streams with a 32 KiB cut-through staging SRAM. Poison, SLVERR
  or DECERR on a Write's data or metadata, or a failed tuple check, reloads the
  stream's write pointer in one cycle, the page is read again once, and a second
  failure fails the command. With PRACT clear on a protected namespace, a sector is
  held in staging until it has passed its checks, over any number of page requests.
  Credit is reserved for a whole command and consumed only by committed data.
- Four device-to-host contexts, host bursts split at 4 KiB, CQEs only after every
  data write response.
- End-to-end protection information of types 1 to 3 on 512-byte and 4 KiB sectors,
  in the 16b, 32b and 64b Guard formats of the NVM Command Set (CRC-16 of T10 DIF,
  CRC-32C and the CRC-64 of NVMe, each over a whole 512-bit beat per cycle), with
  storage tags of every size the format allows, the storage tag check and the
  reference tag wrapping within its width. With PRACT set, tuples are generated on
  Writes and checked and stripped on Reads. With PRACT clear, the host's tuples are
  fetched with each page and checked on Writes, and checked and returned on Reads.
  Namespaces with 8-byte or 16-byte metadata and no protection information move
  their metadata unchecked.
- Zone Append of the Zoned Namespace Command Set on zoned namespaces, with CC.CSS
  110b: ZSLBA alignment to a power-of-two zone size, the Zone Append size limit
  (ZASL), PIREMAP with protection information, data moved and checked as for a
  Write, and the LBA that the back end assigns returned in CQE dwords 0 and 1. Once
  the back end has placed a Zone Append, Abort, timeout and SQ deletion no longer
  change its success. An Abort that finds a Zone Append before its back-end
  completion stops it at once but is answered at that completion, so the answer
  always says whether the data was placed.
- Zone Management Send and Receive on zoned namespaces, carried out by the back end:
  every Zone Send Action (Close, Finish, Open, Reset, Offline and Set Zone Descriptor
  Extension, with Select All) and Report Zones and Extended Report Zones with every
  filter and Partial Report. The block checks both commands at admission, passes
  Command Dword 13 and the dword count in the 128-bit descriptor, writes a report to
  the host with zeros past the length that the back end returns, and moves a
  descriptor extension as a Write without metadata. Every Send is placed as a Zone
  Append is, so Abort, timeout and SQ deletion never report a carried-out Send as not
  done.
- Copy of the NVM Command Set, with up to 256 source ranges in descriptor format 0 or
  1 through PRPs or SGLs, the limits MSRC, MSSRL and MCL per namespace, every range
  entry check in list order, one restart of the list on a failed entry read, and on
  protected namespaces the source check and the destination tuples (generated or kept
  and checked) done in buffer DRAM at about one beat per cycle. Abort, timeout and SQ
  deletion stop a Copy in each step, and no tuple write of a stopped Copy outlives it.
- CQ entry reservation per fetched SQE, MSI-X messages with masking, the PBA and
  interrupt coalescing. A message whose vector closes before its write address is
  shown on the host port is withdrawn and left pending in the PBA.
- Admin commands through a firmware mailbox, firmware data moves of any dword offset
  and length through PRPs or SGLs, and firmware completions. Asynchronous Event
  Requests hold no admin CQ entry.
- Abort of a command by (SQ ID, CID) through a CID table, which stops the data of a
  Read or a Write. SQ deletion with drain.
- CC.EN clear and CC.SHN quiesce, which also drop the firmware's pending work, fatal
  status on parity and SQE or CQE write errors, an error log for firmware, and
  back-end command timeouts that stop the command's data.

The ports, registers and every externally visible rule are in
`doc/interface.rst`. The units and their memories are in
`doc/microarchitecture.rst`. `doc/design_review.rst` lists the faults found in the
architecture and the test that covers each. `sw/smb_regs.h` is the register header
for host and firmware software. `tools/README.rst` says which tool runs each step.

## Running

```
make lint      # Verilator -Wall and slang on the shipped build
make elab      # synthesis reads the design and refuses latches, loops,
               # undriven and multiply driven nets
make test      # unit and top-level regression, with the target measurements
make coverage  # the same benches in Verilator, line and branch coverage of the RTL
make mutants   # the mutant table of deliberate faults, each on a copy of the design
make formal    # proofs of the staging rollback, the drain and the tag pool
make formal-seg  # the 8-entry staging proof with its full 600-second limit
make synth     # synthesis of the whole design and each unit at the slow corner
make pnr       # each unit synthesized, placed, routed and proved equal to its RTL
make gls       # the synthesized netlist in simulation, from unknown state
make soak      # the random top-level tests on fresh seeds
make model     # protocol models
```

CI runs `.ci/run`, which installs what it needs and runs `make lint`, `make elab`,
`make test`, `make coverage`, `make formal` and `make mutants` in two lanes side by
side. The proof lane runs `make formal` and then `make mutants` on half of the cores at
normal priority, because proofs and mutant runs have wall-clock limits. The regression
lane runs lint, elab, `make test` and `make coverage` on all cores at a lower
priority, so it takes what the proof lane leaves idle. Each stage writes its own log
under `build/ci/`, and `.ci/run` prints each stage's wall time as it ends and every
log at the close. The simulator compiles each bench once for the regression and
reuses the build for its other tests and seeds (`tools/README.rst`), and a mutant's
top-level test stops at its first printed error. The regression prints
`N passed, N failed` and fails on any failing test that is not listed in
`dv/known_issues.list`. `make formal` likewise fails on any proof that does not pass
and is not listed in `dv/formal/known_issues.list`. `make lint` also fails on any RTL
file that the formatter (Verible, default settings) would change. `make synth`,
`make pnr`, `make gls`, `make soak` and `make model` run outside CI.

Wall time of each stage in the CI runs of release 1.5.3, in seconds, each in a clean
clone on an otherwise idle machine. The two-core run was pinned to two cores of the
eight and stopped at 101 minutes, during `make coverage`. A lane's stages follow one
another, and the two lanes overlap.

| Stage | Lane | Eight cores | Two cores |
|---|---|---|---|
| `make lint` | regression | 16 | 17 |
| `make elab` | regression | 3 | 2 |
| `make test` | regression | 1,557 | 3,899 |
| `make coverage` | regression | 1,357 | stopped after about 2,140 |
| `make formal` | proof | 120 | 341 |
| `make mutants` | proof | 708 | 2,057 |
| `.ci/run` whole | | 2,933 | stopped after 6,056 |

## Measured results

Figures from `make test` (the `perf_*` tests of the top-level testbench, host read
latency 320 cycles, a host that takes one beat per cycle, a back end that answers at
once):

| Target | Required | Measured | Test |
|---|---|---|---|
| 128 KiB sequential reads, bytes per cycle | at least 40 | 63.0 | `perf_seq` |
| 128 KiB sequential writes, bytes per cycle | at least 40 | 63.9 | `perf_seq` |
| The same on a 64b Guard namespace with PRACT clear, reads and writes | at least 40 | 60.9, 54.7 | `perf_seq` |
| The same with one SGL Data Block per command, reads and writes | at least 40 | 63.0, 64.0 | `perf_sgl` |
| The same with one SGL Data Block per 4 KiB, reads and writes | at least 40 | 63.0, 62.7 | `perf_sgl` |
| 512-byte reads over 64 queues, cycles per completed command | at most 24 | 12.0 | `perf_small` |
| PRP1-only urgent command with all 127 other queues saturated, doorbell to descriptor, cycles (worst of 16) | at most 450 | 377 | `perf_urgent` |
| CC.EN clear with at least 900 commands in flight and data moving both ways, cycles to CSTS.RDY low (worst of 3 clears) | at most 8,000 | 378 | `perf_disable` |

The verify step of a 128 KiB Copy on a 64b Guard namespace (256 sectors of 512 bytes,
PI type 1, PRINFOW PRACT set) reads 2,112 beats of data and tuples in 2,139 cycles
from the source completion to the destination descriptor, 0.987 beats per cycle
(`copy_rate`, in `make test`). The requirements set no target for it.

No host write follows CSTS.RDY falling in `perf_disable`. The urgent bound is derived
stage by stage in `doc/urgent_bound.rst`, after the worst-case delay reasoning of the
InfiniBand link-layer paper cited there: 348 cycles of fixed path and at most 73
cycles of waiting under saturation, 421 in all, against the 450-cycle target.
`perf_urgent` measures 347 cycles on an idle controller, one more than before the
command descriptor left `smb_ctag` from a register.

Figures from `make synth` (ASAP7 slow corner, one 400 MHz clock, the SRAM arrays
mapped to the platform's register-file macros). The constraints ask synthesis for a
setup margin of 250 ps beyond the clock's 50 ps uncertainty, kept free for the wires
and clock tree of the layout, so the slack below is what remains after that margin.
Slack is synthesis's estimate with wires, clock tree and port buffers. The ports are
timed against a virtual copy of the clock, so a port path gets no credit for the depth
of the clock tree. Every unit is also synthesized alone under the same constraints,
where a port path carries the full port delay of 1,000 ps at each end:

| Design | Cells | Flops | Macros | Slack beyond the 250 ps margin (ps) |
|---|---|---|---|---|
| `smb_top` | 901,020 | 169,818 | 281 | +21.6 |
| `smb_regs` | 17,248 | 4,193 | 14 | +2.7 |
| `smb_qctx` | 97,967 | 20,845 | 4 | +12.2 |
| `smb_arb` | 11,001 | 1,048 | 0 | +16.7 |
| `smb_fetch` | 5,718 | 1,030 | 8 | +20.6 |
| `smb_ctag` | 229,424 | 33,344 | 107 | +41.2 |
| `smb_dptr` | 111,070 | 27,019 | 24 | +50.5 |
| `smb_h2d` | 190,324 | 41,032 | 36 | +1.3 |
| `smb_d2h` | 62,879 | 10,454 | 48 | +9.7 |
| `smb_pi` | 17,120 | 718 | 0 | +16.7 |
| `smb_cq` | 30,999 | 6,292 | 8 | +41.1 |
| `smb_be` | 1,846 | 525 | 0 | +31.6 |
| `smb_err` | 52,580 | 8,126 | 4 | +6.6 |
| `smb_hif` | 9,103 | 2,106 | 0 | +21.1 |
| `smb_copy` | 63,891 | 10,782 | 28 | +22.6 |

Every design keeps the margin, on the RTL of release 1.5.3 in one run of `make synth`
on eight cores. The worst path of the whole design runs inside the join of `smb_ctag`,
from its AER output flag into its LBA output register. On the first RTL of the new MSI-X logic, the whole design missed
the margin by 9.6 ps, the same in two runs on eight threads, on a path inside `smb_err`
from the timeout sweep's read tag through the issue-time memory's output select into
the age subtraction. That read tag also drove the 1,024-way selects of each tag's
live bits. `smb_err` now samples those bits with the sweep's own tag in the read cycle,
and the whole design keeps the margin. The group of the join's pick in `smb_ctag` is
chosen a cycle ahead of the tag, and `smb_ctag` alone keeps +41.2 ps, from the mailbox
pop tag input into the tag pool's in-flight count. `smb_copy` alone keeps +22.6 ps,
its worst path running from a range memory's read row into a bank's step register.
The thinnest units alone are `smb_h2d` (+1.3 ps), from its page record input into a
stream's retry flag, `smb_regs` (+2.7 ps), from its `s_apb_paddr` input into the APB
read data, `smb_err` (+6.6 ps), from its `cmd_issue_tag` input into the abort-pending
bits, and `smb_d2h` (+9.7 ps), from an input port. In the whole design these inputs
come from registers or a short select, so the full port delay is not spent there. The
three guards of `smb_pi` run side by side on every beat.
`build/synth/report.txt` lists the worst paths of every
design.

## Layout

`make pnr` takes each unit alone through synthesis, placement and routing in the
stock OpenROAD flow on the ASAP7 platform, and proves each routed netlist equal to
the unit's RTL, with the register-file macros compared at their pins. `make pnr
PNR_UNITS=smb_be` lays out one unit, and `make pnr-table` prints the table again
from the reports already in `build/pnr/`. The units are laid out one at a time on
four cores (`PNR_CORES`).

Every unit uses the settings of `syn/config.mk` and the constraints of
`syn/smb_top.sdc`. The layout signs off at 2,500 ps with the clock's 50 ps
uncertainty and without the synthesis margin: setup at the slow corner (WC), hold
at the fast corner (BC). Every port has a maximum delay of 1,000 ps and a minimum
delay of 50 ps against a virtual copy of the clock, which follows the arrival of
the clock tree. The reset is untimed until placement has buffered it and is timed
from clock tree synthesis on. After the clock tree, hold is repaired to a margin
of 20 ps with a larger buffer budget than the flow's default, because the 50 ps
hold uncertainty leaves most registers with an enable short of hold at the fast
corner.

Each macro keeps a halo of 5 um beside its pin face and 2 um elsewhere. Before
global routing, `syn/macro_pin_keepout.tcl` keeps vias from M3 and M5 off a 48 nm
strip along every pin face, so the router enters each pin along M4 from outside
the macro. The 128x64 register file has its M4 supply stripes 24 nm behind its
signal pins, and a via dropped into a pin left spacing faults against them.

A unit passes when every net is routed, the router reports no DRC violation,
neither slack is negative in either path group (the clock's and the port
clock's) and the equivalence check ends in a proof. A missing report fails its
row. The table below comes from `make pnr` (`syn/pnr_table.py`). Release 1.5.3
changed the RTL of `smb_cq` and `smb_err`, so those two were laid out on the RTL of
release 1.5.3, on three and two cores. `smb_cq` passes on its first layout, and
`smb_err` on both of its layouts, the second on its final RTL.
`smb_dptr`, `smb_h2d` and `smb_be` keep their layouts of release 1.5.2, `smb_regs`,
`smb_ctag` and `smb_d2h` theirs of release 1.5.1, `smb_copy` and `smb_hif` theirs of
release 1.5, `smb_pi` and `smb_qctx` theirs of release 1.1, and `smb_arb` and
`smb_fetch` theirs of release 1.0. The RTL of each of these units did not change
since, apart from the register FIFO of release 1.3.1, whose new read multiplexer
serves only FIFOs whose depth is not a power of two, and the only such FIFOs are in
`smb_ctag`. The definitions they share gained the Copy fields in release 1.5, which
none of them uses, and the count of event sources, which only `smb_err` reads.
`smb_top` itself, whose wiring changed, is not laid out whole. It is covered by
`make synth` and `make gls`. Cells exclude fillers, area includes the macros, and time
is the wall time of synthesis, layout and the equivalence check on a shared machine,
so the times compare poorly between rows.

| Unit | Cells | Area (um2) | Macros | Setup WC (ps) | Hold BC (ps) | DRC | Unrouted | Equivalence | Time (s) | Result |
|---|---|---|---|---|---|---|---|---|---|---|
| `smb_be` | 4,153 | 453.4 | 0 | 252.6 | 19.4 | 0 | 0 | proved | 45 | pass |
| `smb_pi` | 24,746 | 2,987.4 | 0 | 169.3 | 18.6 | 0 | 0 | proved | 619 | pass |
| `smb_arb` | 13,474 | 1,367.8 | 0 | 591.3 | 18.8 | 0 | 0 | proved | 174 | pass |
| `smb_fetch` | 15,495 | 3,289.3 | 8 | 42.4 | 14.5 | 0 | 0 | proved | 186 | pass |
| `smb_hif` | 28,737 | 2,773.5 | 0 | 72.2 | 10.1 | 0 | 0 | proved | 63 | pass |
| `smb_regs` | 42,892 | 6,185.3 | 14 | 21.6 | 12.5 | 0 | 0 | proved | 97 | pass |
| `smb_cq` | 50,737 | 8,048.9 | 8 | 56.7 | 17.6 | 0 | 0 | proved | 739 | pass |
| `smb_d2h` | 134,981 | 27,429.9 | 48 | 176.2 | 4.9 | 0 | 0 | proved | 365 | pass |
| `smb_err` | 73,318 | 9,300.9 | 4 | 135.5 | 16.9 | 0 | 0 | proved | 223 | pass |
| `smb_dptr` | 185,249 | 24,186.7 | 24 | 188.8 | 17.3 | 0 | 0 | proved | 389 | pass |
| `smb_qctx` | 145,781 | 18,797.0 | 4 | 411.4 | 17.1 | 0 | 0 | proved | 483 | pass |
| `smb_h2d` | 371,668 | 52,929.2 | 36 | 87.0 | 27.7 | 0 | 0 | proved | 1,596 | pass |
| `smb_copy` | 127,206 | 19,707.1 | 28 | 224.9 | 7.8 | 0 | 0 | proved | 540 | pass |
| `smb_ctag` | 436,718 | 74,522.8 | 107 | 17.0 | 8.6 | 0 | 0 | proved | 1,847 | pass |

Every unit routes with no DRC violation, meets setup at WC and hold at BC, and is
proved equal to its RTL, at full size. `smb_hif` now carries the
buffer-DRAM write data of two clients, and its 5,564 pins need a core utilization of 7%
(`syn/config.mk`) for enough die edge. The first layout of `smb_copy` missed hold at BC
by 30.6 ps on paths from its `rst_n` and `qsc_stop` inputs straight to two readies,
and its RTL now drives them from registers and the count of a FIFO, after which the
second layout passes. On the RTL of release 1.5 both layouts of `smb_ctag` failed hold at
BC on paths from registers to output ports: the first by 190.2 ps (to
`aer_return_valid`), with 50 router DRC violations and an input-to-memory path from
`cpe_tag` that missed by 31 ps, and the second, after the Copy completion was
registered before that memory, by 170.8 ps (to `cpl_dw0`), with no DRC violation. In
both, the virtual port clock, which takes the latest arrival of the clock tree, arrives
more than 250 ps after the launching registers' clock, a spread the layouts of
release 1.4 did not have. On the RTL of release 1.5.1, whose join chooses its group a
cycle ahead of the tag, the first layout of `smb_ctag` meets setup (+17.0 ps) and hold
(+8.6 ps) with no DRC violation. The cause of the earlier spread was not studied
further. On the RTL of release 1.4 the
first layout of `smb_ctag` met setup (+20.1 ps) but missed hold at BC by 11.9 ps, on
paths inside the join from a tag's place flag to its placed flag, which lost up to 32
ps of the 20 ps hold repair margin in routing (proved equal). `syn/config.mk` now
repairs hold to 40 ps before routing in `smb_ctag` as in `smb_h2d`, and the second
layout, in the table, meets setup and hold and is proved equal, but the router leaves
one cut spacing violation on V3 beside a macro obstruction. After two layouts the
unit is listed in the known issues with this result. In release 1.2 `smb_ctag` missed setup at WC
by 40.7 ps after two layouts, on paths from the read pointers of the flop FIFOs that
hold its transfer records and descriptors through their read multiplexers to the
output ports (`d2hq_valid`, `d2hq_xfer`, `cmd_desc`), and from `d2h_done_tag` into
the join's per-tag registers, each lengthened by hold repair at the fast corner. In
release 1.3 those outputs come from registers behind 3-entry FIFOs, the Read
data-done is registered before the join decodes its tag, and the join leaves reset
from a register, and the unit passes on its first layout.

In release 1.3.1 the first layout of `smb_h2d` routed with one cut spacing violation
on V3 and missed hold at BC by 4.0 ps, on paths from the metadata unit's tuple
registers into the tuple memory's macros, which lost up to 24 ps of the 20 ps hold
repair margin in routing. With hold repaired to 40 ps before routing it passes, as it
does on the RTL of release 1.4.

The virtual port clock takes the earliest arrival of the clock tree at a launching
port and the latest at a capturing one. A path from an input port straight to an
output port must therefore be longer than the spread of the tree at the fast corner
and shorter than the port budget less that spread at the slow corner, and in the
large units, whose trees spread 230 to 300 ps, no such path can do both. The first
layouts of `smb_d2h` (two attempts), `smb_qctx`, `smb_h2d` and `smb_ctag` failed on
exactly these paths, most of them from `rst_n` to a ready, with every register path
met. The RTL was changed, not the constraints: no output of `smb_qctx`, `smb_dptr`,
`smb_h2d`, `smb_ctag` or `smb_d2h` now depends combinationally on an input (static
timing of each synthesized unit finds no such path, and `smb_err` had none). Their
valids and readies between units come from registers and are low from the second
cycle of a reset through the first cycle after it. The reset gates of the buffer-DRAM
port moved into `smb_hif`, and the block's own ports still show no valid or ready in
any reset cycle, which a checker on `smb_top` asserts. `doc/design_review.rst` (P1 to
P7) lists the cases that this change was reviewed against. With it, `smb_d2h` passed
on its third layout and `smb_qctx` and `smb_h2d` on their second. The second layout
of `smb_ctag` met setup and hold but left 52 router DRC violations, and its third
passed on the RTL of release 1.0. In release 1.1 `smb_ctag` had the thinnest margins
of the table, 14.9 ps of setup slack and 0.9 ps of hold slack.

`smb_err` passes on its third layout. The first, with the 2 um halo, left 315
violations on M4 at the pin face of one macro. The second, with the 5 um halo
alone, left 672, 89 of them shorts, spread over the pin faces of all four macros,
and the flow stopped at its final report because extraction refused the shorts.
The via keep-out cleared them all.

No unit was taken at reduced size, because the large units take their sizes from
the shared definitions and not from parameters.

The proofs of `smb_hif` and `smb_regs` let an x of the RTL stand for any value,
because the reference of each holds an x constant.

`make gls` simulates the synthesized `smb_top` netlist from unknown state with the
kit's cell models and the register-file models of `dv/models/`. It runs the
top-level test `prp1_rw` and `dv/gls/tb_reset_x.sv`, which holds the reset for 16
cycles and checks that every valid, ready and interrupt output is known in reset
and for 64 cycles after it, and that CSTS and the firmware's CTRL_STATUS read 0.
The netlist run of `prp1_rw` leaves out the testbench's two probes into the design's
hierarchy (`SMB_NETLIST`), which the flattened netlist does not have. Both pass on the
RTL of release 1.5.3. Synthesis of `smb_top` took 71 s on four threads, `prp1_rw` 29 s
and the reset bench 1 s.

## Verification

The top-level testbench in `dv/tb/` is class-based SystemVerilog with a host-memory
agent, a back-end agent with a buffer-DRAM model and credit driver, an MSI-X sink, a
host driver, a firmware model and one transaction-level reference model, which also
lays out SGLs and host metadata buffers and predicts where a failing command's data
stops (`dv/tb/README.rst` lists its checks and tests). `smb_h2d`, `smb_dptr`,
`smb_pi`, `smb_ctag`, `smb_d2h` (with the walkers of `smb_dptr`), the admin CQ entries of Asynchronous Event Requests, the RAM
wrapper, the Zone Append registers of `smb_regs`, the list and verify steps of
`smb_copy`, the buffer-DRAM arbitration of `smb_hif` and `smb_be` have benches of their
own in `dv/unit/`, and every unit has a bound checker in
`dv/checkers/`, as does `smb_top` for the reset rule at its ports. Each checker is
disabled by `rst_n` as the clock edge sampled it, held in a register of its own that
is loaded at the falling edge, so the simulator and Verilator read the same value at
the rising edge. Its checks run at the last edge before a reset, where the block
still works normally, and no check or cover point counts an edge that samples reset
low. Two cover points of the `smb_top` checker show both edges in the reset tests:
traffic at the last edge before a reset, and a BAR0 or APB access at the first edge
after one. `make test` runs 240 simulations, three of them from a random initial
state. Among them are random SGL shapes, every SGL error, PRACT clear with each check and its escape values, plain
metadata, Abort in every state of a command and racing its fetch, strided CIDs that
fill a set of the CID table, SQ deletion and re-creation with a fetch read
outstanding, each reset alone in mid-traffic with an access on every port in the first
cycle after it, 24 resets of one cycle and longer at random moments in mid-traffic
with a BAR0 and an APB access in the first cycle after each, CC.EN cleared at every
phase of a host write burst and while stopped Reads and Writes wait for PRP list lines
that return during the quiesce, 16,384-entry queues held full and wrapped, and the cases
of the design review's later round (`doc/design_review.rst`, L1 to L5): a 128 KiB
Write failing at its fifth page by each cause and followed on the same stream, Writes
stopped while they wait for a stream, a queue deletion running when CC.EN clears,
admin commands arriving in the first quiesce cycles, and a page commit meeting a
poisoned beat of the next page.

The protection information formats have tests of their own (`dv/tb/tb_tests_pif.svh`
and `tb_tests_pif_review.svh`). The reference model computes each guard bit by bit,
independently of the design, and `guard_check_values` holds the three against their
check values over "123456789". `pif_checks` runs every format, PI type, sector size,
PRACT value, PRCHK value and STC in both directions, with storage tag sizes at 0 and
at each format's limits, every tuple fault and escape, and the rollback, refetch and
second failure of Writes. `pif_wrap` wraps the reference tag at its width,
`pif_meta16` moves 16-byte plain metadata, `pif_admission` and `pif_g4_admission`
check the 1/81h rule in every format, and `pif_mix` mixes namespaces of all formats
at random. The review cases G1 to G3 and the requirements' corner cases with 64b
Guard (poison in the last beat of a protected 4 KiB page, a PRP list chaining on its
last entry with a nonzero PRP1 offset) have the tests that `doc/design_review.rst`
names, and `pif_split_sector` breaks sectors that a host page cuts, in every format,
with the bad byte in either page, and checks that nothing of a failed sector reaches
DRAM, credit or the data-done and that a good second read heals it. It does the same
over SGL Data Blocks of 16 to 64 bytes, which spread a 512-byte or 4 KiB sector over
up to about a hundred page requests, with the bad byte in the first, a middle and the
last block, and fails different pages of one such sector on successive passes: an
earlier page failing after a later one fails the command, and a page past the failed
one takes a third pass. `msix_vector_mask` masks a vector over BAR0 while its messages wait behind a
long Read. `msix_unmask_queued`, `msix_unmask_held_cqe` and `msix_close_edges` close
and open vectors while their CQEs and messages wait behind those of other vectors,
and the scoreboard bounds every vector's messages by the CQEs that owe one. `elog_cqe_reuse` fails a CQE write whose tag is reused before the
error returns.

Zone Append has tests of its own (`dv/tb/tb_tests_zone.svh` and
`tb_tests_zone_review.svh`). The back-end agent keeps a write pointer per zone,
places an append only after its successful data-done, remaps its reference tags, and
answers with the LBA, and the reference model predicts every admission status and
the CQE's dwords 0 and 1. `zone_append` runs every sector size, metadata size, PI type
and format with PIREMAP and PRACT set and clear, through PRPs and SGLs, and compares
the stored tuples. `zone_admission` checks every admission status of a Zone Append
with the ZASL edges, `zone_mix` mixes appends to several zones with Reads, Writes,
poison and SLVERR on several queues and checks that each write pointer moved only by
the successful appends, `zone_status` passes the back end's zone statuses to the CQE,
and `zone_regs` reads CAP, ZASL and the zone words. The review cases Z1 to Z23 have
the tests that `doc/design_review.rst` names, among them `zone_placed_stop` (Abort,
SQ deletion and a timeout after placement while the CQE is held at the host port) and
`zone_abort_race`, which releases the back end's completion of a Zone Append at every
offset from 20 cycles before to 20 cycles after the Abort request and checks that the
answer, the CQE and the zone's write pointer agree.
A checker on the back-end ports of `smb_top` asserts the back end's rule for Zone
Append, and two deliberate environment faults make it fire.

Zone Management has tests of its own as well (`dv/tb/tb_tests_zm.svh` and
`tb_tests_zm_race.svh`). The back-end agent now keeps every zone's state, write
pointer and descriptor extension, carries out each Zone Send Action with the Zoned
Namespace Command Set's transitions and errors, Select All included, and builds
Report Zones and Extended Report Zones with every filter and Partial Report. It fills
a Receive's slot with a marker before it writes the report, and the scoreboard
expects the report followed by zeros in the host buffer. The reference model predicts
every admission status and keeps a mirror of the zones written apart from the agent.
`zone_mgmt_admission` checks each admission row and edge of both commands,
`zone_report` reads reports of NUMD from 0 to MDTS through PRPs and SGLs, `zone_send`
runs every action and resets a zone that appends filled, `zone_extension` moves
extensions with host read errors once and twice and under a tight credit window,
`zone_send_race` sweeps Abort, timeout and SQ deletion across the completion of a
Reset Zone and of an extension and races extensions against appends,
`zone_receive_stop` aborts, times out and deletes the SQ of Receives at each step, and
`zone_mgmt_cc_en` clears CC.EN with Zone Management commands in flight. `zone_mix`
now runs Receives and Sends beside its appends. The port checker holds the back end
to the placement rule for Sends, and two more deliberate environment faults make
those assertions fire.

Copy has tests of its own (`dv/tb/tb_copy.svh` holds its model, and the tests are in
`tb_tests_copy.svh`, `tb_tests_copy_pi.svh`, `tb_tests_copy_stop.svh` and
`tb_tests_copy_cov.svh`). The back-end agent takes the range descriptors and both
command descriptors, reads the ranges from its media into the tag's slots, compares
the metadata slot with the model's destination tuples when it takes the destination
descriptor, and writes the slots to the destination. The reference model predicts
every status in the specification's order, the range descriptors and the
destination's data and tuples. `copy_basic` runs 1, 2 and 256 ranges in both formats
and sector sizes through PRPs and SGLs across host pages, `copy_limits` every limit at
and past its edge with the first failing entry at the first, a middle and the last
place, and `copy_list_errors` poison, SLVERR and DECERR on entry reads and list lines,
once and twice. `copy_pi` runs every format, PI type, PRINFOR and PRINFOW, STCR and
STCW, the escapes and each mismatch kind in the source and destination checks, and
`copy_slots` delays the DRAM write responses (C1, C4). `copy_stops` stops Copies by
Abort, timeout, SQ deletion and CC.EN clear in each step, reuses a stopped Copy's tag
at once, and holds `m_desc` while stops meet the handover to the destination step.
`copy_queue` queues 40 Copies behind a slow back end with a short timeout (C3),
`copy_step_errors` fails the source and the destination step, and `copy_mix` mixes
Copies with Reads, Writes and Zone Appends with errors. The list and verify steps also
have unit benches, with models of their own written from the specification, and the
DRAM arbitration of `smb_hif` and the descriptor merge of `smb_be` have benches as
well.

Coverage from the Verilator runs of `make test` (the exclusions with their reasons in
`dv/verilator/exclusions.list`), from the `.ci/run` of release 1.5.3 that the release
table names: 99.5% of lines and 98.5% of branches, against a goal of 90% that every
unit must meet on its own. `smb_ctag` reaches 99.0% and 97.6%, `smb_copy` 98.5% and
97.5%, and the lowest is `smb_qctx` (95.5% of branches). 45 of the 46 cover points of
the checkers are hit, among them a retried SQE read, a stalled SQE release in
`smb_fetch`, a Read stop that withdraws a host write address the host port has not
taken, and placed, failed and aborted Sends at the back-end ports. The one missed,
`c_dst_drop`, is listed with its reason, and `make coverage` fails on any other.

The testbench also carries covergroups, sampled by its agents and scoreboard, over
command shapes, injected errors, back-end errors and timeouts by command state, queue
events, doorbell checks, Abort, CC.EN, CC.SHN and reset by traffic phase, and MSI-X
masking and coalescing. `make coverage` reports their bins over all runs. The first
measured run hit 225 of 259 bins, and `doc/coverage.rst` gives every missed bin with
its reason and the tests added since for it. On the RTL of release 1.4, 532 of 533
bins are hit, every bin of the Zone Management covergroups (each Send action with and
without Select All, each Receive action by filter and outcome, and each stop of each
kind) among them. On the RTL of release 1.5.3, 578 of 582 bins are hit, and the four
missed are listed as unreachable in `dv/verilator/unreachable_bins.list`. The first
missed bin is unreachable (a DRAM write error after data-done, which
waits for every DRAM write response). The protection information adds bins of format by PI type by PRACT by
direction by sector size, and of each check failure per format.

`make soak`, outside CI, runs the random top-level tests (those that `dv/tests.list`
runs under two or more seeds, 23 of them) on fresh seeds, 200 runs by default, and
prints each failure with its test and seed. On the RTL of release 1.0 with three jobs,
a first run of 60 (seeds 1797823398 to 1797823457) gave 59 passed and 1 failed: seed
1797823446 of `many_queues` flagged a host read that the block had shown before bus
mastering fell and the host had held. The reference model then counted a request
from its acceptance, and now counts it from the cycle its address was first shown,
after which that seed passes. After that change, 200 runs (seeds 1797900000 to
1797900199) gave 200 passed and 0 failed. `make soak` was not run on the RTL of
release 1.1. On the RTL of release 1.3.1, 200 runs on two jobs (seeds 1798000000 to
1798000199) gave 200 passed and 0 failed.

`make formal` runs SymbiYosys on three harnesses: the staging stream at full size, with
8-byte and with 16-byte host metadata entries, and with an 8-entry segment, the drain with 16-bit data, and the tag pool with 8 tags and
3 queues, its detach port included (`dv/formal/README.rst`). Proved without a bound:
that a tag is never handed out while in use and a reserved tag is ready within three
cycles (k-induction of length 5 with invariants that place every tag in exactly one
place), the tag counts and the per-queue in-flight counts match a model, every drain
property, the drain order and the skip targets included (k-induction of length 4), and
in the staging stream the boundary moves only at a commit, two cycles after a clean
page end, and then to the position the stream held after that page, a failure in the
cycle of a commit cancels that commit, the written entry is the write pointer, and at
most eight reads are in flight (k-induction of length 3). Proved only to a bound: the
staging pointer order, occupancy, reload, clean start and drop properties, and that a
commit adds only entries written since the last failure by live beats (16 cycles at
full size, far short of a full turn of the 64-entry segment). The 8-entry staging
proof, whose bound of 20 cycles would cover a full turn of the segment with a rollback
and a drop count in flight, does not decide its step 14 within 600 seconds, and its
inductive form with a stronger invariant set stays undecided, as does PDR, so it is
the one listed known issue of `make formal`. Every property and invariant is also a
concurrent assertion in a random simulation bench. Each proof runs under a 600-second
limit, except that `make formal` stops the 8-entry proof at 120 seconds (`make
formal-seg` gives it 600), and a time-out or an undecided result fails the target
unless the proof is listed in `dv/formal/known_issues.list`. The 8-entry proof stays
undecided at either limit, so CI spends 120 seconds on it. `make formal` took 183
seconds on two jobs and 340 seconds on one in the CI runs of release 1.4. The 16-byte proof (`bmc-stage-16`)
lets the entry size of each command be chosen freely and is bounded at 14 cycles. The
staging harness ties the sector commit of protected streams low, so that commit rule
is checked by the write unit bench, `pif_split_sector` and the commit model only.

The 8-entry staging proof found a real fault: a read that closes a command inside an
entry could end one entry past the drain's room, and its partial last beat, written at
once, overwrote an entry the drain had not read. The stream now keeps such a read
inside the room.

`make model` runs three Murphi models in Rumur (the Debian package `rumur`), outside CI
(interface specification, Protocol models): the page protocol with credit and
quiesce, the staging pointers, and the staging pointers with the page commit two
cycles after the last clean beat, where a poisoned beat or a failed check cancels a
commit in its cycle. The commit model also carries metadata reads, sectors that a page
boundary cuts and credit. All three finish with no error, each in under a minute, and
`make -C dv/model faults` applies eight deliberate faults to copies of the commit
model and requires each copy to fail with its expected error.

`make mutants` applies the 112 deliberate faults of `dv/mutants/mutants.tsv`, each to
a copy of the design. The first 30 were drawn across the twelve units, six more were
drawn over the RTL lines changed for release 1.1 (`dv/mutants/draw.py --since`),
three of them in control logic, six over the lines changed for release 1.2, three of
them in control logic, and sixteen for release 1.3: ten drawn over the changed lines
of `smb_ctag`, two chosen by hand in its Abort hold (the answer of a held Zone Append
and the completion it waits for), and four drawn over the changed lines of `smb_h2d`,
six for release 1.3.1, drawn over the changed lines of `smb_dptr` and `smb_h2d`,
three of them in control logic, and six for release 1.4, drawn over the changed lines
of `smb_ctag`, `smb_d2h` and `smb_regs` (all six fell in `smb_ctag`), three of them in
control logic, ten for release 1.5, drawn over the lines changed for Copy, eight of
them in `smb_copy` and five in control logic, sixteen (M84 to M99) over the mends of
release 1.5.1, and eight (M100 to M107) chosen by hand over the idle terms of the
quiesce in `smb_dptr`, `smb_h2d`, `smb_d2h` and `smb_err`, and eight (M108 to M115)
drawn over the lines of `smb_cq_irq` changed for its message queue, four of them in
control logic. The runner runs the test named for each fault and
stops a top-level test at its first printed error, which the testbench never takes
back, and repeats the equivalence proof of
every survivor listed in `dv/mutants/equivalent.tsv` (proofs in `dv/mutants/equiv/`).
When the large modules were split, each row followed its line, with the same text,
into the module that now holds it, and no row left the table, and for each later
release each row again followed its text to its new line. Of the rows of release 1.1,
M34 (the admission busy flag) first survived its test, and the tag unit bench now
checks that the unit is not idle while a command is in admission. M35 and M39 are
proved equivalent. Of the rows of release 1.2, M42 (an Abort mark refused whenever
another tag is admitted in its cycle) first survived, and the tag unit bench now
requires an Abort of an indexed command whose events are still open to be found. Of
the rows of release 1.3, M50 and M55 (the registered Read data-done and Read push not
cleared by a reset alone) first survived, and the tag unit bench now sends both events
in the first cycle of a reset and checks that the unit reads idle from the second. M49
(the reset value of the device-to-host offer flag, read only with its valid flag) is
proved equivalent. M59 (the reset value of the metadata unit's start flag) survived
release 1.3 without a finished proof and is now proved equivalent in two steps: a
proof on the whole write unit that it writes, commits and discards a stream only
after that stream's own start, and a miter of the metadata unit and its mutated copy
that assumes that guarantee (both by induction). Of the rows of release 1.3.1, five
are killed by `dptr_unit` and `h2d_unit`, and M67 (the force-chain flag of a walker
set at its restart) is proved equivalent: the restart also sets the walker's setup
flag, and a walker in setup asks for no list line until the setup reloads the force
flag. Of the rows of release 1.4, M73 (the write enable of the report-length memory
set by reset) first survived, because the stray write lands on a tag whose next
Receive writes the entry again before reading it. The tag unit checker now asserts
that the memory is written only in the cycle after a back-end completion, and
`ctag_unit` kills all six. Of the rows of release 1.5, M75 (a spurious check stage
after a list starts) and M80 (a verify step that ends with a read error still in its
pipeline) first survived, and the list and verify benches now start a walk at once
and fail a read after a stop. M78 (the sector count of the verify step's range walk
starting at all ones) is proved equivalent by induction beside a shadow count, because
the walk already ends at the last sector of the last range. M05 and M68 kept their
faults on lines that changed for Copy (spacing in one, a new `!s1_copy` term in the
other), and their text follows the new lines. Of the rows over the mends of release
1.5.1, M87 (a refetch that ignores a mid-page boundary) and M96 (an idle flag that
ignores the move-done queue of `smb_ctag`) first survived. `move_last_line` now
poisons the last slot-line read of six moves once, so the refetch must resume mid-page,
and the tag unit bench checks that the unit is not idle while a move-done or a Copy
completion waits. All sixteen are killed. The eight rows over the quiesce idle terms
survive and are listed with their reasons in `dv/mutants/open.tsv` (Known issues).
Of the rows over the message queue, M112 (a covered mark that is never set) first
survived, and `msix_unmask_held_cqe` now opens a vector while its CQE waits behind a
held one, so that the vector's PBA message must cover the message queued for that CQE.
M113 (one more pass of the marking loop, which writes past the last entry's marks) is
proved equivalent, with the coalescing state cut in both copies so that the proof stays
well inside its limit, and the other six are killed. The rows followed their text
through the later changes of the message logic.
M23 is proved by induction on the mutated copy: the live flag of the Abort lookup,
which the mutant sets early, agrees with the design's value whenever the lookup reads
it. The waived mutants, M26 and M28, change reset values in `smb_qctx` that no reader
can see before they are overwritten: the medium-class bit of an SQ is read only once
the SQ is created, and the admin CQ size only once the admin queue is loaded.

`make mutants` then applies the deliberate faults of `dv/mutants/checker_faults.tsv`,
each a one-line change of a copy of the design or of the testbench, and requires each
test to stop on the assertion named in its row rather than on another check. Two of
them break the back-end agent's Zone Append rule (an append answered before its
data-done, and one placed after its abort-tag), and the checker on `smb_top` stops
each. Two more break the same rules for Zone Management Sends through
`zone_send_race` (an extension answered before its data-done, and a Send carried out
after its abort-tag), and one removes the zero fill of a report from `smb_d2h`, which
the checker on `smb_d2h` stops in `d2h_unit`. The last two show that the walker
assertions `a_walk_closed` and `a_walk_hold` can fire: one fault leaves pages in
flight out of the walker's busy flags, and the other withdraws every idle walker's
offer whenever any walk is taken. Both assertions state the walker's own side of the
walk handshake: no walker is offered while the checker's model holds its walk open,
and an offered walker stays offered until a walk takes it. The requesters' side, a
request held until taken, is checked by the h2d and d2h checkers.

## Known issues

Work on the block may land with known issues. These are the ones open now:

- Three of the MSI-X mends of release 1.5.3 have no test in the project that fails on
  the RTL of release 1.5.2: a vector parked in the cycle its own message starts, a
  vector parked while its message waits for the host and confirmed in that cycle, and
  a coalescing time that runs out in the cycle a message of the vector is confirmed.
  `msix_close_edges` aims a round at each of them from the ports and reaches the
  coincidence as far as the ports show it, but passes on the old RTL too. The windows
  were found by reading the RTL. A bench of `smb_cq` and the MSI-X table alone, which
  is not part of the project, showed each of them before the mend, and after it ran
  21 random runs of up to 400,000 cycles, with vector masks, one-cycle pulses, MSI-X
  Enable and Function Mask changes, coalescing changes and quiesces, and found no
  extra or lost message.

- No top-level test reaches the case where a stop drops a Copy's destination
  descriptor before the descriptor queue takes it, so the checker's cover point
  `c_dst_drop` is never hit in `make coverage`. It is listed with that reason in
  `dv/verilator/unreached_covers.list`. The drop was run only in a directed bench of
  `smb_copy` alone that is not part of the project.
- Eight mutant rows drawn over the idle terms that keep a quiesce from clearing a busy
  unit (M100 to M107, listed in `dv/mutants/open.tsv`) survive `quiesce_list_return`.
  Each term is one of several safeguards, the four idle cycles that the quiesce waits
  for among them, and no test shows the effect of one alone. `quiesce_list_return`
  itself fails on the RTL of releases 1.5 and 1.5.1.
- The abort-tag descriptors of `smb_err` are picked as the join used to pick
  completions, the lowest pending tag of a group first. Every pending abort-tag holds
  its tag until the back end completes it, so a tag cannot be pending again before
  it has gone out, and no test has shown one wait long. This was found by reading the
  RTL and was not changed.

- `.ci/run` does not fit the 120-minute limit on two cores. A run of release 1.5.3
  pinned to two cores was stopped at 101 minutes, with lint, elab, `make test`
  (3,899 s), `make formal` (341 s) and `make mutants` (2,057 s) passed and
  `make coverage` through 73 of its 240 tests, after about 35 minutes, most of them
  spent building its Verilator benches. At that rate the whole run would take about
  2 hours 45 minutes. Release 1.4 took 86 minutes on two cores, and the regression
  and the mutant table have grown since. On eight cores the run takes 49
  minutes.

- The Copy list walker of `smb_dptr` is built as a group of two walkers of which one is
  used, because the walker modules need a power-of-two count. This costs about 4,800
  flops in the unit.
- A stopped Copy's pointer walk runs to its end, reading its remaining PRP list or SGL
  segment lines, although no more range entries are read.

- Zone Management descriptors carry no SQ ID or CID. The scoreboard matches each to the
  oldest waiting command with the same opcode, namespace, SLBA, length and Command
  Dword 13 on the one SQ whose SQE has been read, and fails a run when such commands
  wait on two SQs, because their tags could be swapped. The tests never send such twins
  on different SQs: `zone_mgmt_cc_en` leaves the second out, and `zone_mix` and
  `zone_report` queue it on the first one's SQ. Zone Append descriptors are still
  matched among appends that already have their CQE or were cancelled, so an append
  stopped before its descriptor could take the descriptor of a later one with the same
  length (found by reading the testbench, not seen in a run).
- `zone_admission` fails on seeds that give namespace 4 an STS of 29 to 32 (seed 6161,
  which is not in the test list, found by `make soak`). With 16b Guard its reference tag
  then has 3 bits or fewer, so the case "type 1 with ILBRT not the ZSLBA" can use an
  ILBRT equal to the ZSLBA in those bits and expects 0/181h where success is correct.
  This is not a fault of the block, and `make soak` can draw it about once in eight
  seeds of that test.
- The back end's rule that it never carries out a Send after the abort-SQ descriptor
  of its SQ is checked by an observer in the testbench, not by the checker on the
  back-end ports, because no descriptor carries the SQ of a command.

- There are no per-CQ pending lists. A completion for a full CQ would hold the
  completion pipeline, which cannot happen while every fetched command holds a CQ
  reservation. Completed Asynchronous Event Requests, which hold none, wait apart.
- Mutants M26 and M28 are waived with their reasons. Neither has a test that catches
  it or a finished equivalence proof.
- The staging pointer order, occupancy, reload and drop properties, and the commit of
  only fresh entries, are proved only to 16 cycles at full size. The proof with an
  8-entry segment, whose bound of 20 cycles covers a full turn of the segment with a
  rollback and a drop count in flight, does not decide step 14 within 600 seconds
  (`make formal-seg`), and its inductive form and PDR stay undecided after two
  attempts (`dv/formal/known_issues.list`). `make formal`, which CI runs, stops it at
  120 seconds, because it stays undecided either way.
- The protocol model of the two-cycle commit takes one command with one metadata
  block on a protected namespace with PRACT clear. It leaves out the byte carry of a
  page that ends inside a beat, PRACT set, plain metadata and the credit limit (which
  the page protocol model checks), and it stops a command at the second failure since
  the boundary last moved rather than at a page's second attempt.
- A stopped Read may present one host write address that was queued at the host port
  before its stop. The testbench infers "queued" from the address appearing in the
  cycle after the previous handshake, so a burst taken after the stop and shown in
  that cycle would not be flagged.
- The CQ and MSI-X writes of `smb_cq` leave at most one every two cycles, because a
  write address is confirmed against the vector's mask in the cycle after the host
  port takes it. The completion targets are still met (Measured results).
- The staging proof with 16-byte host metadata entries (`bmc-stage-16`) is bounded at
  14 cycles, two fewer than the 8-byte proof, to finish within its limit, and the
  bound on a page's host metadata is checked in that proof only.
- The staging proofs tie the sector commit of protected streams low, so the rule that
  a cut sector commits only after its check, and the walk restart of a sector whose
  page records were freed, are checked by the write unit bench, the walker bench,
  `pif_split_sector` and the commit model, and not by a proof of the RTL. The commit
  model does not carry the walk restart.
- `make formal` accepts any failure of a proof listed in
  `dv/formal/known_issues.list`, a counterexample as well as a time-out, so a new
  counterexample of the 8-entry staging proof would not fail it.
- A buffer DRAM write error of `smb_h2d` that arrives while an earlier one still waits
  behind stream events for the error log is not logged and not counted as lost (found
  by reading the RTL, no test shows it). The command's status still reports it.
- In `dv/formal/faults.list`, which `make -f dv/formal/Makefile faults` applies outside
  CI, the fault for `p_reload_fill` removes the fill reload of a stop. The rollback's
  fill reload has no planted fault of its own, because its line is also part of another
  line of the staging stream and cannot be matched alone. Only the five rows that were
  rewritten to follow their lines, and three unchanged rows, were run after the change;
  each made its property fail.
