# Samburu-NVMe

Samburu-NVMe is the NVMe 2.0 host-interface controller of a PCIe Gen5 x4
data-center SSD. It sits between the AXI bridge of the PCIe controller and the SSD
back end, serves the admin queue pair and 128 I/O queue pairs, holds up to 1,024
commands in flight, and moves data over a 512-bit path at 400 MHz. Host data of a
Write is checked as it lands in a cut-through staging FIFO, and a failed page is
discarded in one cycle, before buffer DRAM or the back end's credit sees any of it.

```
              s_axi (BAR0)                      s_apb (firmware)
                   |                                   |
            +------v-----------------------------------v------+
            |  smb_regs: CC/CSTS, doorbells, MSI-X, mailbox   |
            +---+-------------------------------------+-------+
                | doorbells                            | queue ops, moves,
            +---v------+   +---------+   +----------+  | completions
            | smb_qctx |-->| smb_arb |-->| smb_fetch|  |
            +---+------+   +---------+   +----+-----+  |
                |                             | SQEs   |
                |                        +----v--------v--+      m_desc / s_cpl
                |                        |    smb_ctag    |<---> smb_be <--> back end
                |                        | tags, join     |      credit limit
                |                        +--+---------+---+
                |                 Writes    |         |  Reads
                |                 +---------v-+     +-v---------+
                |                 |  smb_h2d  |     |  smb_d2h  |
                |                 | staging,  |     |  smb_pi   |
                |                 | smb_pi    |     +--+-----+--+
                |                 +--+-----+--+        |     |
                |   smb_dptr (PRP)   |     | m_dram    |     | m_dram
            +---v--------+    <------+     +-----------+-----+----> buffer DRAM
            |   smb_cq   |             |
            +-----+------+             |
                  |  CQEs, MSI-X       |  data reads
            +-----v--------------------v-----+
            |  smb_hif: host port, pacing    |-----> m_axi (host memory)
            +--------------------------------+
            smb_err: CC.EN quiesce, CSTS.CFS, error log, timeouts
```

## Documents

- `doc/interface.rst`: ports, registers, formats, ordering and error handling, the
  specification that the testbench is written from.
- `doc/design_review.rst`: faults found in the architecture and the test or run
  that covers each.
- `sw/smb_regs.h`: the register header for host and firmware software.
- `tools/README.rst`: which tool runs each step, and their versions.

## Running

```
make lint     # Verilator -Wall and slang on the shipped build
make elab     # synthesis reads the design and refuses latches, loops, undriven
              # and multiply driven nets
make test     # unit and top-level regression
make model    # protocol models (not part of CI)
```

CI runs `.ci/run`, which calls `make lint`, `make elab` and `make test`.
