Urgent command latency bound
============================

An urgent command is a command in an I/O submission queue of the urgent priority class
while weighted round robin is enabled. The requirement is that a PRP1-only urgent
command reaches the back end within 450 cycles of its doorbell while every other queue
is saturated. This page derives a static worst case for that path in the manner of the
maximum-delay model of the InfiniBand link-layer paper (The Computer Journal, Vol. 50
No. 5, 2007, section "Estimation of the max and min path delays"): at each stage, count
the work that can be served ahead of the urgent command, multiply by the time each item
takes, and add the fixed pipeline delay of the stage.

Conditions
----------

The bound holds under the conditions of the requirement and nowhere else:

* the host model returns the first beat of a read 320 cycles after its address
  handshake, serves reads in the order they are due, and takes one beat per cycle,
* the back end takes a descriptor in the cycle it is offered,
* the read pacing bucket has its reset depth of 32 beats,
* the urgent queue has one command outstanding, and the command is a Read with PRP1
  only, so its fetch is a single 64-byte beat,
* every other I/O queue (127 of them, in the high, medium and low classes) holds
  commands at all times, and the admin queue may hold commands too.

Stages
------

The cycle counts below are the register stages read from the RTL. The doorbell is
counted from the cycle in which ``s_axi`` accepts its write address, and the end is the
cycle in which ``m_desc`` hands over the command descriptor.

.. list-table::
   :header-rows: 1
   :widths: 22 10 10 58

   * - Stage
     - Fixed
     - Worst wait
     - What can be served ahead of the urgent command
   * - Doorbell decode (``smb_regs``)
     - 3
     - 0
     - Nothing. The write data is taken one cycle after the address and the doorbell
       leaves the data register one cycle later.
   * - Queue context (``smb_qctx``)
     - 4
     - 0
     - Nothing. The doorbell pipeline (arrival register, queue size read, value check,
       tail update) accepts one doorbell per cycle and never stalls.
   * - Arbitration (``smb_arb``)
     - 3
     - 1
     - One admin pick. The admin queue is picked ahead of the urgent class, and the
       last pick is masked for one cycle. A normal pick needs two free fetch slots, so
       one slot stays free for the urgent class, and the urgent tag hold-back keeps
       ``tags_ok_urgent`` high.
   * - Pick pipeline (``smb_qctx``)
     - 3
     - 0
     - Nothing. Context read, entry count and head write-back take one pick per cycle.
   * - Fetch slot and address register (``smb_fetch``)
     - 2
     - 24
     - One normal fetch read that already holds the address register. It leaves only
       when the host port grants it, and the round robin of the host port may first
       serve one host-to-device read and one PRP list read, each waiting for its own
       8 beats of tokens. That is 3 reads of 8 beats.
   * - Host read issue (``smb_hif``)
     - 3
     - 2
     - Two reads in the address FIFO. The urgent read is granted from its held request
       in the next cycle, even with a short token balance.
   * - Host read latency
     - 320
     - 40
     - The read backlog on the R channel. Pacing lets at most the bucket depth plus
       one read (32 + 8 beats) be due ahead of the urgent read, and each beat takes
       one cycle.
   * - Read data, reassembly and release (``smb_hif``, ``smb_fetch``)
     - 4
     - 1
     - One entry of another queue in the release stage. Urgent entries are released
       first.
   * - Tag and admission (``smb_ctag``)
     - 3
     - 4
     - Four descriptors in the command FIFO and its output register, each leaving in
       one cycle.
   * - Descriptor output (``smb_be``)
     - 3
     - 1
     - One data-done descriptor, which has priority over command descriptors. There is
       one for each finished Write, and a Write of at least 4 KiB takes 64 beats of
       host reads, so no more than one comes in the few cycles that the urgent
       descriptor waits.
   * - Total
     - 348
     - 73
     - 421 cycles in the worst case, against the target of 450.

The fixed path of 348 cycles agrees within one cycle with the 347 cycles that
``make test`` (``perf_urgent``) measures for an urgent command on an idle controller.

Results
-------

.. list-table::
   :header-rows: 1

   * - Figure
     - Cycles
     - Source
   * - Target
     - 450
     - Requirement
   * - Static worst case
     - 421
     - This derivation
   * - Measured, idle controller
     - 347
     - ``make test``, ``perf_urgent``
   * - Measured worst of 16 urgent commands under saturation
     - 377
     - ``make test``, ``perf_urgent``

The ``perf_urgent`` test creates the urgent queue and 127 other queue pairs, keeps every
other submission queue full of 4 KiB and 16 KiB Reads and Writes, checks before each
urgent doorbell that all 127 hold commands, and fails if the worst of the series is
above 450 cycles.

Where the bound is loose
------------------------

The static sum stays below the target, but two of its waits are far from what the test
sees. The host read backlog is counted as a full bucket plus a full read, while under
saturation the bucket is nearly empty when the urgent read is granted. The fetch address
register wait assumes that all three host read clients are waiting for tokens at once
and that each of them has an empty bucket. Together these two account for 64 of the 73
cycles of waiting, and the test measured at most 30 cycles above the idle path.
