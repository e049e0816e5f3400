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
   smb_err: CC.EN quiesce and shutdown, CSTS.CFS, error log, command timeouts
```

## Features

- NVMe 2.0 controller registers with a 4-byte doorbell stride, the admin queue and
  128 I/O queue pairs of up to 16,384 entries, physically contiguous queues.
- Round robin, and weighted round robin with the urgent class and the arbitration
  burst, one pick per cycle through a two-level tree.
- Eight SQE fetch reads in flight with one slot kept for urgent queues, in-order
  release per queue, retry of a failed SQE read.
- 1,024 tags, admission checks (opcode, namespace, LBA range, MDTS of 128 KiB,
  PRP offsets), a command descriptor for every Read, Write and Flush.
- PRP1, PRP2 and PRP lists with chaining, walked ahead of the data.
- Eight host-to-device streams with a 32 KiB cut-through staging SRAM. Poison, SLVERR
  or DECERR on a Write's data reloads the stream's write pointer in one cycle, the
  page is read again once, and a second failure fails the command. Credit is
  reserved for a whole command and consumed only by committed data.
- Four device-to-host contexts, host bursts split at 4 KiB, CQEs only after every
  data write response.
- End-to-end protection information of types 1 to 3 on 512-byte and 4 KiB sectors
  with PRACT set: tuples generated on Writes, checked and stripped on Reads.
- CQ entry reservation per fetched SQE, MSI-X messages with masking, the PBA and
  interrupt coalescing.
- Admin commands through a firmware mailbox, firmware data moves and completions.
- Abort of a command by (SQ ID, CID) through a CID table. SQ deletion with drain.
- CC.EN clear and CC.SHN quiesce, fatal status on parity and SQE or CQE write errors,
  an error log for firmware, back-end command timeouts.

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
make synth     # synthesis of the whole design and each unit at the slow corner
make model     # protocol models (not part of CI)
```

CI runs `.ci/run`, which installs what it needs and calls `make lint`, `make elab`,
`make test`, `make coverage`, `make formal` and `make mutants`. The regression prints `N passed, N failed` and
fails on any failing test that is not listed in `dv/known_issues.list`.

## Measured results

Figures from `make test` (the `perf_*` tests of the top-level testbench, host read
latency 320 cycles, a host that takes one beat per cycle, a back end that answers at
once):

| Target | Required | Measured |
|---|---|---|
| 128 KiB sequential reads, bytes per cycle | at least 40 | 63.0 |
| 128 KiB sequential writes, bytes per cycle | at least 40 | 63.9 |
| 512-byte reads over 64 queues, cycles per completed command | at most 24 | 12.0 |
| PRP1-only urgent command, doorbell to descriptor, cycles (worst of a series) | at most 450 | 374 |
| CC.EN clear with 900 commands in flight, cycles to CSTS.RDY low | at most 8,000 | 261 |

Figures from `make synth` (ASAP7 slow corner, one 400 MHz clock, the SRAM arrays
mapped to the platform's register-file macros). Slack is synthesis's estimate with
wires, clock tree and port buffers, and every unit is also synthesized alone under the
same constraints, where a port path carries the full port delay:

| Design | Cells | Flops | Macros | Worst slack (ps) |
|---|---|---|---|---|
| `smb_top` | 561,105 | 108,226 | 223 | +54 |
| `smb_regs` | 12,812 | 3,001 | 14 | +21 |
| `smb_qctx` | 95,385 | 19,660 | 4 | +4 |
| `smb_arb` | 10,744 | 1,019 | 0 | +5 |
| `smb_fetch` | 5,840 | 1,022 | 8 | +13 |
| `smb_ctag` | 154,498 | 23,585 | 107 | +47 |
| `smb_dptr` | 41,636 | 10,412 | 12 | +17 |
| `smb_h2d` | 98,191 | 23,840 | 34 | +57 |
| `smb_d2h` | 39,413 | 9,334 | 40 | +24 |
| `smb_pi` | 3,712 | 605 | 0 | +10 |
| `smb_cq` | 28,239 | 5,823 | 0 | +25 |
| `smb_be` | 1,250 | 281 | 0 | +27 |
| `smb_err` | 50,638 | 7,032 | 4 | +46 |
| `smb_hif` | 8,054 | 2,063 | 0 | +24 |

The worst path of the whole design runs from the quiesce stop register in `smb_err`
to the completion pick of `smb_ctag` (+54 ps). The thinnest unit margins are in
`smb_qctx`, from a doorbell's queue number to the posted-entry count of a CQ (+4 ps),
and in `smb_arb`, from the last pick to the second-candidate flags of a group (+5 ps).
`build/synth/report.txt` lists the worst paths of every design. Place and route
(`make pnr`) is not set up yet.

## Verification

The top-level testbench in `dv/tb/` is class-based SystemVerilog with a host-memory
agent, a back-end agent with a buffer-DRAM model and credit driver, an MSI-X sink, a
host driver, a firmware model and one transaction-level reference model
(`dv/tb/README.rst` lists its checks and tests). `smb_h2d`, `smb_dptr`, `smb_pi`,
`smb_ctag` and the RAM wrapper have benches of their own in `dv/unit/`, and every
unit has a bound checker in `dv/checkers/`. `make test` runs 54 simulations, three of
them from a random initial state, and all pass.

Coverage from `make coverage` (54 runs in Verilator, one exclusion with its reason in
`dv/verilator/exclusions.list`): 97.6% of lines and 94.7% of branches over the RTL,
against a goal of 90%. Two units are below 90% of branches on their own: `smb_err`
(81.4%, the command timeout and parity paths) and `smb_regs` (85.3%, Abort and
timeout registers, FIXED bursts). Of the 17 cover points of the checkers, two are
never hit: a retried SQE read and a stalled SQE release in `smb_fetch`.

`make formal` runs SymbiYosys on three harnesses: the staging stream at full size and
with an 8-entry segment, the drain with 16-bit data, and the tag pool with 8 tags and
3 queues, its detach port included (`dv/formal/README.rst`). Proved without a bound:
the tag counts and the per-queue in-flight counts match a model, the drain takes only
clean data and skips only failed commands, and in the staging stream the boundary
moves only at a commit, two cycles after a clean page end, and then to the position
the stream held after that page, the written entry is the write pointer, and at most
eight reads are in flight (k-induction of length 3). Proved only to a bound: the
drain order (12 cycles), and the
staging pointer order, occupancy, reload, clean start and drop properties (16 cycles
at full size, and 20 cycles with an 8-entry segment, which covers a full turn of the
segment with a rollback and a drop count in flight). The 8-entry proof fails on
`p_write_room` at step 14, and the bounded proof that a tag is never handed out while
in use (20 cycles) does not finish (see Known issues). Every property is also a concurrent assertion in a
random simulation bench, and so are the staging invariants that an unbounded proof of
the rest would need. Each proof runs under a 600-second limit, and a time-out or an
undecided result fails the target. On a machine shared with other jobs the whole target
took 704 seconds and failed: the unbounded proofs (under 10 seconds each), the
full-size staging proof (90 seconds), the drain proof (239 seconds) and the three
benches pass, and the bounded pool proof timed out at 600 seconds in its last step.

`make mutants` applies the 30 deliberate faults of `dv/mutants/mutants.tsv`, drawn
across the twelve units, each to a copy of the design, runs the test named for it, and
repeats the equivalence proof of every survivor listed in `dv/mutants/equivalent.tsv`
(proofs in `dv/mutants/equiv/`). After the SGL, metadata and recovery changes, 23
rows were moved to the new line of the same text (six of them by following the line
through the change, because the text now sits on more than one line). M01, M06 and
M09 left the table because their text is gone, and three control rows, M31 to M33,
were drawn in their place. All 30 rows build. A full run of `make mutants`, before it repeated the equivalence proofs, killed 22,
including the three new rows, and left M04, M10, M18, M20, M22 and M23 alive, which are
the rows listed as equivalent, and the two waived rows. A second run of those six
(`MUTANT_IDS="M04 M10 M18 M20 M22 M23" make mutants`) proved M04, M10, M18, M20 and
M22 equivalent again, but the miter proof of M23 did not finish within its 600-second
limit, so M23 counts as a survivor and the target fails. The
waived mutants, M26 and M28, change reset values in `smb_qctx` that no reader can see
before they are overwritten: the medium-class bit of an SQ is read only once the SQ is
created, and the admin CQ size only once the admin queue is loaded.

## Known issues

- SGL data pointers are not built. A command with PSDT other than 0 completes with
  Invalid Field in Command.
- Protection information with PRACT clear (host-supplied tuples) is not built. Such
  commands are refused at admission.
- An Asynchronous Event Request keeps its admin CQ reservation until it completes,
  so enough of them can stop the admin queue from being fetched.
- Abort stops a Write in its stream, but a found Read still moves its data (its CQE
  carries Command Abort Requested). A back-end command timeout sends an abort
  descriptor but does not stop the Write's data.
- There are no per-CQ pending lists. A completion for a full CQ holds the completion
  pipeline. This cannot happen while every fetched command holds a CQ reservation.
- A firmware move must end at the end of the command's data buffer, and a move from
  the host to the slot must be whole 64-byte blocks.
- Clearing CC.EN does not empty the firmware mailbox or cancel a queue operation in
  progress.
- The queue context merges its events one per source, so a second event from a source
  whose first is still waiting is lost without being counted.
- Not yet covered by a test: an Abort racing the fetch of its own command, strided
  CIDs that fill one set of the CID table, and CC.EN cleared at every phase of a long
  host write burst.
- Mutant M23 (`ab_live_reg` set at the start of an Abort lookup in `smb_ctag_cid`)
  survives `make mutants`: it cannot be seen at the outputs, but its miter proof at
  reduced size no longer finishes within 600 seconds on the merged design.
- Mutants M26 and M28 are waived with their reasons. Neither has a test that catches
  it or a finished equivalence proof.
- `make formal` fails. With an 8-entry segment, `bmc-stage-seg` finds a staging
  write to an entry the drain has not read (`p_write_room`). A read may end in the
  entry one past the drain's room, because its last partial beat normally waits in the
  carry register, but when that beat closes the command it is written at once. The
  cause does not depend on the segment depth, so at full size the closing bytes of a
  Write larger than the free room can overwrite undrained staging data while the back
  end holds the drain.
- The bounded proof of the tag pool (`bmc-pool`, 20 cycles) does not finish within
  its 600-second limit since the detach port was added, so `make formal` fails on it
  as well. That a tag is never handed out while in use is therefore not proved for the
  merged pool, though its simulation bench passes.
- The staging pointer order, occupancy, reload and drop properties are proved only to
  16 cycles at full size, short of a full turn of the 64-entry segment, and with an
  8-entry segment only to 13 cycles, where the write-room failure stops the proof.
- `smb_qctx` (95,000 cells) and `smb_ctag` (154,000 cells) are larger than one
  layout run takes, so `make pnr` will need them at reduced sizes. Place and route,
  equivalence checking and a netlist simulation from unknown state have not been run.
