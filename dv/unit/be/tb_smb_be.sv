// Back-end descriptor merge testbench

`timescale 1ns / 1ps
`include "smb_defs.vh"

module tb_smb_be;

  localparam int WatchdogCycles = 200_000;

  // Sources in priority order, highest first
  localparam int SQDEL = 0;
  localparam int ABT = 1;
  localparam int DD = 2;
  localparam int CMD = 3;
  localparam int COPY = 4;
  localparam int NSOURCE = 5;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.25 clk = ~clk;

  logic cmd_valid = 1'b0;
  wire cmd_ready;
  logic [`SMB_DESC_W-1:0] cmd_desc = '0;
  logic cmd_write = 1'b0;
  logic dd_valid = 1'b0;
  wire dd_ready;
  logic [`SMB_TAG_W-1:0] dd_tag = '0;
  logic [`SMB_BLK_W-1:0] dd_blocks = '0;
  logic [`SMB_STATUS_W-1:0] dd_status = '0;
  logic sqdel_valid = 1'b0;
  wire sqdel_ready;
  logic [`SMB_QID_W-1:0] sqdel_qid = '0;
  logic abt_valid = 1'b0;
  wire abt_ready;
  logic [`SMB_TAG_W-1:0] abt_tag = '0;
  wire qsc_desc_ready;
  wire qsc_cpl_valid;
  logic cp_desc_valid = 1'b0;
  wire cp_desc_ready;
  logic [`SMB_DESC_W-1:0] cp_desc_data = '0;
  wire m_desc_valid;
  logic m_desc_ready = 1'b0;
  wire [`SMB_DESC_W-1:0] m_desc_data;
  wire s_cpl_ready;
  wire crd_rsv_ready;
  wire bec_valid;
  wire [`SMB_TAG_W-1:0] bec_tag;
  wire [`SMB_STATUS_W-1:0] bec_status;
  wire [63:0] bec_lba;
  wire sent_valid;
  wire [`SMB_TAG_W-1:0] sent_tag;
  wire sent_write;
  wire sent_urgent;
  wire dd_shown_valid;
  wire [`SMB_TAG_W-1:0] dd_shown_tag;
  wire [`SMB_STATUS_W-1:0] dd_shown_status;
  wire ev_valid;
  wire [`SMB_EV_W-1:0] ev_data;
  wire idle;

  smb_be dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .qsc_stop       (1'b0),
      .qsc_clear      (1'b0),
      .cmd_valid      (cmd_valid),
      .cmd_ready      (cmd_ready),
      .cmd_desc       (cmd_desc),
      .cmd_write      (cmd_write),
      .dd_valid       (dd_valid),
      .dd_ready       (dd_ready),
      .dd_tag         (dd_tag),
      .dd_blocks      (dd_blocks),
      .dd_status      (dd_status),
      .sqdel_valid    (sqdel_valid),
      .sqdel_ready    (sqdel_ready),
      .sqdel_qid      (sqdel_qid),
      .abt_valid      (abt_valid),
      .abt_ready      (abt_ready),
      .abt_tag        (abt_tag),
      .qsc_desc_valid (1'b0),
      .qsc_desc_ready (qsc_desc_ready),
      .qsc_cpl_valid  (qsc_cpl_valid),
      .cp_desc_valid  (cp_desc_valid),
      .cp_desc_ready  (cp_desc_ready),
      .cp_desc_data   (cp_desc_data),
      .m_desc_valid   (m_desc_valid),
      .m_desc_ready   (m_desc_ready),
      .m_desc_data    (m_desc_data),
      .s_cpl_valid    (1'b0),
      .s_cpl_ready    (s_cpl_ready),
      .s_cpl_data     ('0),
      .be_credit_limit('0),
      .crd_rsv_valid  (1'b0),
      .crd_rsv_ready  (crd_rsv_ready),
      .crd_rsv_blocks ('0),
      .crd_use_valid  (1'b0),
      .crd_free_valid (1'b0),
      .crd_free_blocks('0),
      .bec_valid      (bec_valid),
      .bec_tag        (bec_tag),
      .bec_status     (bec_status),
      .bec_lba        (bec_lba),
      .sent_valid     (sent_valid),
      .sent_tag       (sent_tag),
      .sent_write     (sent_write),
      .sent_urgent    (sent_urgent),
      .dd_shown_valid (dd_shown_valid),
      .dd_shown_tag   (dd_shown_tag),
      .dd_shown_status(dd_shown_status),
      .ev_valid       (ev_valid),
      .ev_data        (ev_data),
      .idle           (idle)
  );

  int passed = 0;
  int failed = 0;
  longint now = 0;

  function automatic void fail(string what);
    $error("%s", what);
    failed++;
  endfunction

  // Descriptors each source has left to send, and the chance per cycle to offer one
  int left[NSOURCE] = '{0, 0, 0, 0, 0};
  int offer_pct[NSOURCE] = '{50, 50, 50, 50, 50};
  int ready_pct = 70;
  int taken[NSOURCE] = '{0, 0, 0, 0, 0};
  int serial = 0;
  logic [`SMB_DESC_W-1:0] expected[$];
  bit expected_write[$];

  // Build a descriptor of each kind, stamped with a serial number
  function automatic logic [`SMB_DESC_W-1:0] command_desc(bit copy);
    logic [`SMB_DESC_W-1:0] desc = {$urandom, $urandom, $urandom, $urandom};
    desc[`SMB_DESC_TYPE] = (copy && $urandom_range(0, 2) != 0) ? `SMB_DT_RANGE : `SMB_DT_CMD;
    desc[`SMB_DESC_OPC]  = copy ? ((desc[`SMB_DESC_TYPE] == `SMB_DT_RANGE) ? 8'($urandom) :
                                   `SMB_OPC_COPY) : `SMB_OPC_READ;
    desc[`SMB_DESC_TAG] = 10'(serial);
    serial++;
    return desc;
  endfunction

  // Drive each source as a unit does: hold the valid and its payload until taken
  always @(posedge clk) begin
    now <= now + 1;
    if (rst_n) begin
      automatic
      bit
      take[NSOURCE] = '{
          sqdel_valid && sqdel_ready,
          abt_valid && abt_ready,
          dd_valid && dd_ready,
          cmd_valid && cmd_ready,
          cp_desc_valid && cp_desc_ready
      };
      automatic
      bit
      waiting[NSOURCE] = '{sqdel_valid, abt_valid, dd_valid, cmd_valid, cp_desc_valid};
      automatic int takes = 0;
      for (int k = 0; k < NSOURCE; k++) begin
        if (take[k]) begin
          takes++;
          taken[k]++;
        end
      end
      if (takes > 1) fail($sformatf("%0d descriptors taken in one cycle", takes));

      // Queue what was taken as the back end must see it
      if (take[SQDEL]) begin
        automatic logic [`SMB_DESC_W-1:0] desc = '0;
        desc[`SMB_DESC_TYPE] = `SMB_DT_ABORT_SQ;
        desc[`SMB_DESC_SQID] = sqdel_qid;
        expected.push_back(desc);
        expected_write.push_back(1'b0);
      end
      if (take[ABT]) begin
        automatic logic [`SMB_DESC_W-1:0] desc = '0;
        desc[`SMB_DESC_TYPE] = `SMB_DT_ABORT_TAG;
        desc[`SMB_DESC_TAG]  = abt_tag;
        expected.push_back(desc);
        expected_write.push_back(1'b0);
      end
      if (take[DD]) begin
        automatic logic [`SMB_DESC_W-1:0] desc = '0;
        desc[`SMB_DESC_TYPE]   = `SMB_DT_DATA_DONE;
        desc[`SMB_DESC_TAG]    = dd_tag;
        desc[`SMB_DESC_BLOCKS] = dd_blocks;
        desc[`SMB_DESC_STATUS] = dd_status;
        expected.push_back(desc);
        expected_write.push_back(1'b0);
      end
      if (take[CMD]) begin
        expected.push_back(cmd_desc);
        expected_write.push_back(cmd_write);
      end
      if (take[COPY]) begin
        expected.push_back(cp_desc_data);
        expected_write.push_back(1'b0);
      end

      // Offer new descriptors
      if (take[SQDEL]) sqdel_valid <= 1'b0;
      if (take[ABT]) abt_valid <= 1'b0;
      if (take[DD]) dd_valid <= 1'b0;
      if (take[CMD]) cmd_valid <= 1'b0;
      if (take[COPY]) cp_desc_valid <= 1'b0;
      for (int k = 0; k < NSOURCE; k++) begin
        if ((!waiting[k] || take[k]) && left[k] != 0 && $urandom_range(0, 99) < offer_pct[k]) begin
          left[k]--;
          case (k)
            SQDEL: begin
              sqdel_valid <= 1'b1;
              sqdel_qid   <= 8'(serial++);
            end
            ABT: begin
              abt_valid <= 1'b1;
              abt_tag   <= 10'(serial++);
            end
            DD: begin
              dd_valid  <= 1'b1;
              dd_tag    <= 10'(serial++);
              dd_blocks <= 12'($urandom);
              dd_status <= 11'($urandom);
            end
            CMD: begin
              cmd_valid <= 1'b1;
              cmd_desc  <= command_desc(1'b0);
              cmd_write <= 1'($urandom);
            end
            default: begin
              cp_desc_valid <= 1'b1;
              cp_desc_data  <= command_desc(1'b1);
            end
          endcase
        end
      end

      // Take descriptors on the back-end stream in the order they were taken
      if (m_desc_valid && m_desc_ready) begin
        if (expected.size() == 0) fail("descriptor sent that no source gave");
        else if (m_desc_data !== expected[0])
          fail($sformatf("descriptor %h sent, expected %h", m_desc_data, expected[0]));
        if (expected.size() != 0) void'(expected.pop_front());
      end
      m_desc_ready <= ($urandom_range(0, 99) < ready_pct);
    end
  end

  // Report each command descriptor in the cycle after its handshake, and each data-done in
  // the cycle after its first cycle on the stream
  bit desc_held = 1'b0;
  bit sent_due = 1'b0;
  bit [`SMB_TAG_W-1:0] sent_due_tag;
  bit sent_due_write;
  bit sent_due_urgent;
  bit shown_due = 1'b0;
  bit [`SMB_TAG_W-1:0] shown_due_tag;
  bit [`SMB_STATUS_W-1:0] shown_due_status;
  int sent_reports = 0;
  int shown_reports = 0;
  int held_shown_reports = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      automatic bit [3:0] kind = m_desc_data[`SMB_DESC_TYPE];
      if (sent_valid != sent_due) fail($sformatf("handshake report %0b, expected %0b", sent_valid,
                                                 sent_due));
      else if (sent_valid && (sent_tag != sent_due_tag || sent_write != sent_due_write ||
                              sent_urgent != sent_due_urgent))
        fail($sformatf("handshake report tag %0d write %0b urgent %0b, expected %0d %0b %0b",
                       sent_tag, sent_write, sent_urgent, sent_due_tag, sent_due_write,
                       sent_due_urgent));
      if (dd_shown_valid != shown_due)
        fail($sformatf("data-done report %0b, expected %0b", dd_shown_valid, shown_due));
      else if (dd_shown_valid && (dd_shown_tag != shown_due_tag ||
                                  dd_shown_status != shown_due_status))
        fail($sformatf("data-done report tag %0d status %h, expected %0d %h", dd_shown_tag,
                       dd_shown_status, shown_due_tag, shown_due_status));
      sent_reports += int'(sent_valid);
      shown_reports += int'(dd_shown_valid);

      sent_due = m_desc_valid && m_desc_ready && kind == `SMB_DT_CMD;
      sent_due_tag = m_desc_data[`SMB_DESC_TAG];
      sent_due_write = (expected_write.size() != 0) && expected_write[0];
      sent_due_urgent = m_desc_data[`SMB_DESC_URGENT];
      shown_due = m_desc_valid && !desc_held && kind == `SMB_DT_DATA_DONE;
      shown_due_tag = m_desc_data[`SMB_DESC_TAG];
      shown_due_status = m_desc_data[`SMB_DESC_STATUS];
      held_shown_reports += int'(shown_due && !m_desc_ready);
      desc_held = m_desc_valid && !m_desc_ready;
      if (m_desc_valid && m_desc_ready && expected_write.size() != 0)
        void'(expected_write.pop_front());
    end
  end

  // A source is taken only when no higher source waited in the cycle before
  bit waited_before[NSOURCE] = '{0, 0, 0, 0, 0};
  int last_command = -1;
  bit other_waited = 1'b0;
  int command_takes = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      automatic
      bit
      take_level[4] = '{
          sqdel_valid && sqdel_ready,
          abt_valid && abt_ready,
          dd_valid && dd_ready,
          (cmd_valid && cmd_ready) || (cp_desc_valid && cp_desc_ready)
      };
      for (int level = 1; level < 4; level++) begin
        if (take_level[level]) begin
          for (int higher = 0; higher < level; higher++) begin
            if (waited_before[higher])
              fail($sformatf("source level %0d taken while level %0d waited", level, higher));
          end
        end
      end
      waited_before = '{sqdel_valid, abt_valid, dd_valid, cmd_valid, cp_desc_valid};

      // Alternate smb_ctag and smb_copy while both wait
      if (take_level[3]) begin
        automatic int source = (cmd_valid && cmd_ready) ? CMD : COPY;
        if (source == last_command && other_waited)
          fail($sformatf("source %0d taken twice in a row while the other waited", source));
        last_command = source;
        other_waited = (source == CMD) ? cp_desc_valid : cmd_valid;
        command_takes++;
      end
    end
  end

  always @(posedge clk) begin
    if (now > WatchdogCycles) $fatal(1, "watchdog: run longer than %0d cycles", WatchdogCycles);
  end

  task automatic run(string name, int count[NSOURCE]);
    int start[NSOURCE] = taken;
    longint begin_cycle = now;
    for (int k = 0; k < NSOURCE; k++) left[k] = count[k];
    while (left.sum() != 0 || sqdel_valid || abt_valid || dd_valid || cmd_valid || cp_desc_valid ||
           expected.size() != 0)
      @(posedge clk);
    repeat (4) @(posedge clk);
    for (int k = 0; k < NSOURCE; k++) begin
      if (taken[k] - start[k] != count[k])
        fail($sformatf("%s: source %0d sent %0d of %0d", name, k, taken[k] - start[k], count[k]));
    end
    if (failed == 0) passed++;
    $display("  %s: %0d descriptors in %0d cycles", name, count.sum(), now - begin_cycle);
  endtask

  initial begin
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    $display("every source at once");
    run("mixed", '{50, 100, 200, 400, 400});
    $display("  %0d passed, %0d failed", passed, failed);

    $display("command level alone, both sources always waiting");
    offer_pct = '{100, 100, 100, 100, 100};
    ready_pct = 100;
    run("saturated", '{0, 0, 0, 500, 500});
    ready_pct = 40;
    run("saturated, slow back end", '{0, 0, 0, 300, 300});
    $display("  %0d passed, %0d failed", passed, failed);

    $display("Copy descriptors alone");
    offer_pct = '{50, 50, 50, 50, 50};
    ready_pct = 70;
    run("Copy only", '{0, 0, 0, 0, 300});
    $display("  %0d passed, %0d failed", passed, failed);

    $display("handshake reports: %0d commands, %0d data-dones (%0d shown before a held handshake)",
             sent_reports, shown_reports, held_shown_reports);
    if (sent_reports == 0 || held_shown_reports == 0) fail("reports not exercised");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "smb_be descriptor test failed");
    $finish;
  end

endmodule
