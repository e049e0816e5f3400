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
      end
      if (take[ABT]) begin
        automatic logic [`SMB_DESC_W-1:0] desc = '0;
        desc[`SMB_DESC_TYPE] = `SMB_DT_ABORT_TAG;
        desc[`SMB_DESC_TAG]  = abt_tag;
        expected.push_back(desc);
      end
      if (take[DD]) begin
        automatic logic [`SMB_DESC_W-1:0] desc = '0;
        desc[`SMB_DESC_TYPE]   = `SMB_DT_DATA_DONE;
        desc[`SMB_DESC_TAG]    = dd_tag;
        desc[`SMB_DESC_BLOCKS] = dd_blocks;
        desc[`SMB_DESC_STATUS] = dd_status;
        expected.push_back(desc);
      end
      if (take[CMD]) expected.push_back(cmd_desc);
      if (take[COPY]) expected.push_back(cp_desc_data);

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

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "smb_be descriptor test failed");
    $finish;
  end

endmodule
