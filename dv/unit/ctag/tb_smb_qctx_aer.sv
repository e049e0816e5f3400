// Admin CQ entries of Asynchronous Event Requests in the queue context

`timescale 1ns / 1ps
`include "smb_defs.vh"

module tb_smb_qctx_aer;

  localparam int ACQS = 7;
  localparam int ASQS = 63;
  localparam int CQ_ENTRIES = ACQS + 1;
  localparam longint WATCHDOG = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.25 clk = ~clk;

  // Device under test
  logic                           qsc_stop = 1'b0;
  logic                           qsc_clear = 1'b0;
  logic                           admin_load = 1'b0;
  logic [                   11:0] aqa_asqs = 12'(ASQS);
  logic [                   11:0] aqa_acqs = 12'(ACQS);
  logic [                   63:0] asq_base = 64'h0001_0000;
  logic [                   63:0] acq_base = 64'h0002_0000;
  logic [                    2:0] cc_ams = 3'd0;
  logic                           db_valid = 1'b0;
  logic                           db_cq = 1'b0;
  logic [       `SMB_QID_W-1:0]   db_qid = '0;
  logic [                   15:0] db_value = '0;
  logic                           qop_valid = 1'b0;
  logic                           qop_ready;
  logic [       `SMB_QOP_W-1:0]   qop_code = '0;
  logic [       `SMB_QID_W-1:0]   qop_qid = '0;
  logic [                   63:0] qop_base = '0;
  logic [     `SMB_QSIZE_W-1:0]   qop_size = '0;
  logic [       `SMB_QID_W-1:0]   qop_cqid = '0;
  logic [      `SMB_PRIO_W-1:0]   qop_prio = '0;
  logic [       `SMB_VEC_W-1:0]   qop_vector = '0;
  logic                           qop_ien = 1'b0;
  logic                           qop_done_valid;
  logic [       `SMB_QOP_W-1:0]   qop_done_status;
  logic [          `SMB_NQ-1:0]   sq_inflight_nz = '0;
  logic                           sqdel_valid;
  logic                           sqdel_ready = 1'b1;
  logic [       `SMB_QID_W-1:0]   sqdel_qid;
  logic [          `SMB_NQ-1:0]   sq_deleting;
  logic                           urgent_active;
  logic [          `SMB_NQ-1:0]   sq_eligible;
  logic [          `SMB_NQ-1:0]   sq_urgent;
  logic [          `SMB_NQ-1:0]   sq_high;
  logic [          `SMB_NQ-1:0]   sq_medium;
  logic                           tags_ok_normal;
  logic                           tags_ok_urgent;
  logic                           pick_valid = 1'b0;
  logic [       `SMB_QID_W-1:0]   pick_qid = '0;
  logic                           pick_urgent = 1'b0;
  logic [      `SMB_FCNT_W-1:0]   pick_max = 4'd8;
  logic                           pick_cancel_valid;
  logic                           pick_cancel_urgent;
  logic [    `SMB_TAGCNT_W-1:0]   tag_avail = 11'd1024;
  logic [    `SMB_TAGCNT_W-1:0]   admin_inflight = '0;
  logic                           tag_rsv_valid;
  logic [       `SMB_QID_W-1:0]   tag_rsv_qid;
  logic [      `SMB_FCNT_W-1:0]   tag_rsv_count;
  logic                           fr_valid;
  logic [       `SMB_QID_W-1:0]   fr_qid;
  logic [     `SMB_HADDR_W-1:0]   fr_addr;
  logic [      `SMB_FCNT_W-1:0]   fr_count;
  logic [      `SMB_QPTR_W-1:0]   fr_index;
  logic [       `SMB_QID_W-1:0]   fr_cqid;
  logic                           fr_urgent;
  logic                           sqhd_valid = 1'b0;
  logic [       `SMB_QID_W-1:0]   sqhd_qid = '0;
  logic [      `SMB_QPTR_W-1:0]   sqhd_index = '0;
  logic                           fetch_drop_valid = 1'b0;
  logic [       `SMB_QID_W-1:0]   fetch_drop_qid = '0;
  logic [       `SMB_QID_W-1:0]   fetch_drop_cqid = '0;
  logic                           cqctx_rd_en = 1'b0;
  logic [       `SMB_QID_W-1:0]   cqctx_rd_qid = '0;
  logic [     `SMB_HADDR_W-1:0]   cqctx_base;
  logic [     `SMB_QSIZE_W-1:0]   cqctx_size;
  logic [      `SMB_QPTR_W-1:0]   cqctx_head;
  logic [       `SMB_VEC_W-1:0]   cqctx_vector;
  logic                           cqctx_ien;
  logic                           cq_create_valid;
  logic [       `SMB_QID_W-1:0]   cq_create_qid;
  logic                           cq_post_valid = 1'b0;
  logic [       `SMB_QID_W-1:0]   cq_post_qid = '0;
  logic                           sqhd_rd_en = 1'b0;
  logic [       `SMB_QID_W-1:0]   sqhd_rd_qid = '0;
  logic [      `SMB_QPTR_W-1:0]   sqhd_rd_value;
  logic                           aer_return_valid = 1'b0;
  logic                           aer_rsv_valid = 1'b0;
  logic                           aer_rsv_grant;
  logic                           ev_valid;
  logic [        `SMB_EV_W-1:0]   ev_data;
  logic [                    2:0] ev_lost;

  smb_qctx dut (.*);

  // Model of the admin CQ, counted as the design must see it
  typedef struct {
    longint due;
    bit     aer;
    int     stage;
  } cmd_t;

  localparam int ST_ADMIT = 0;
  localparam int ST_POP = 1;
  localparam int ST_DONE = 2;

  cmd_t   cmds[$];
  int     rsv_out = 0;
  int     aer_wait = 0;
  int     aer_granted = 0;
  int     posted = 0;
  int     inflight = 0;
  int     cq_head = 0;
  int     sq_tail = 0;
  int     sq_fetched = 0;
  int     fetched_total = 0;
  int     aer_total = 0;
  int     aer_posted = 0;
  int     grants = 0;
  int     peak = 0;
  int     errors = 0;
  int     aer_pct = 40;
  int     host_pct = 20;
  int     target = 400;
  longint cycle = 0;
  bit     pick_open = 1'b0;
  bit     run = 1'b0;
  bit     sweep = 1'b0;
  longint last_db = 0;
  int     freed = 0;

  task automatic fail(input string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
  endtask

  function automatic bit chance(input int pct);
    return ($urandom_range(99) < pct);
  endfunction

  // Monitor at the clock edge, then the drivers with nonblocking assignments, and then
  // the test through the tick event
  event tick;

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) $fatal(1, "watchdog at %0d cycles", cycle);
    if (rst_n && !sweep) monitor();
    if (rst_n && run) begin
      drive();
    end else begin
      pick_valid       <= 1'b0;
      db_valid         <= 1'b0;
      aer_return_valid <= 1'b0;
      cq_post_valid    <= 1'b0;
      admin_inflight   <= '0;
    end
    if (trial_on) trial_step();
    ->tick;
  end

  task automatic monitor();
    cmd_t c;
    if (fr_valid) begin
      if (fr_qid != 0 || fr_cqid != 0) fail($sformatf("fetch of SQ %0d CQ %0d", fr_qid, fr_cqid));
      pick_open = 1'b0;
      rsv_out += fr_count;
      inflight += fr_count;
      sq_fetched += fr_count;
      for (int k = 0; k < fr_count; k++) begin
        c.due   = cycle + $urandom_range(2, 30);
        c.aer   = chance(aer_pct) && (aer_total - aer_posted < 8);
        c.stage = ST_ADMIT;
        if (c.aer) aer_total++;
        cmds.push_back(c);
        fetched_total++;
      end
    end
    if (pick_cancel_valid) pick_open = 1'b0;
    if (aer_rsv_grant) begin
      if (!aer_rsv_valid) fail("grant with no request");
      grants++;
      aer_wait--;
      aer_granted++;
    end
    if (aer_return_valid) rsv_out--;
    if (cq_post_valid) posted++;
    if (db_valid && db_cq) posted -= freed;
    if (rsv_out + aer_granted + posted > ACQS)
      fail($sformatf("admin CQ over-committed: %0d reserved, %0d granted, %0d posted", rsv_out,
                     aer_granted, posted));
    if (rsv_out + aer_granted + posted > peak) peak = rsv_out + aer_granted + posted;
    if (aer_rsv_grant && sq_eligible[0]) fail("admin SQ eligible while its entry is granted");
  endtask

  // Drive the inputs of the next cycle
  task automatic drive();
    int k;
    int n;
    bit posting;
    freed = 0;
    pick_valid       <= 1'b0;
    db_valid         <= 1'b0;
    aer_return_valid <= 1'b0;
    cq_post_valid    <= 1'b0;

    // Pick the admin SQ one fetch at a time
    if (!pick_open && sq_eligible[0] && chance(70)) begin
      pick_valid <= 1'b1;
      pick_qid   <= '0;
      pick_open  = 1'b1;
    end

    // Keep the admin SQ fed, one doorbell every other cycle
    if (cycle - last_db >= 2 && sq_tail - sq_fetched < 32 && sq_tail < target && chance(50)) begin
      n = $urandom_range(1, 8);
      if (sq_tail + n > target) n = target - sq_tail;
      sq_tail += n;
      db_valid <= 1'b1;
      db_cq    <= 1'b0;
      db_qid   <= '0;
      db_value <= 16'(sq_tail % (ASQS + 1));
      last_db  = cycle;
    end else if (cycle - last_db >= 2 && posted > 0 && chance(host_pct)) begin
      // The host consumes CQEs
      n = $urandom_range(1, posted);
      freed = n;
      cq_head = (cq_head + n) % CQ_ENTRIES;
      db_valid <= 1'b1;
      db_cq    <= 1'b1;
      db_qid   <= '0;
      db_value <= 16'(cq_head);
      last_db  = cycle;
    end

    // Admit, pop and complete, one step per cycle
    posting = 1'b0;
    k = -1;
    foreach (cmds[i]) if (k < 0 && cmds[i].due <= cycle) k = i;
    if (k >= 0) begin
      case (cmds[k].stage)
        ST_ADMIT: begin
          if (cmds[k].aer) aer_return_valid <= 1'b1;
          cmds[k].stage = cmds[k].aer ? ST_POP : ST_DONE;
          cmds[k].due   = cycle + $urandom_range(1, 40);
        end
        ST_POP: begin
          // Popped by firmware, and completed by it later
          inflight--;
          cmds[k].stage = ST_DONE;
          cmds[k].due   = cycle + $urandom_range(1, 200);
        end
        default: begin
          if (cmds[k].aer) begin
            aer_wait++;
            cmds.delete(k);
          end else begin
            cq_post_valid <= 1'b1;
            cq_post_qid   <= '0;
            posting       = 1'b1;
            rsv_out--;
            inflight--;
            cmds.delete(k);
          end
        end
      endcase
    end

    // Post a granted event request when the port is free
    if (!posting && aer_granted > 0 && chance(50)) begin
      cq_post_valid <= 1'b1;
      cq_post_qid   <= '0;
      aer_granted--;
      aer_posted++;
    end

    // Ask for one entry at a time, as the holding FIFO's head does
    aer_rsv_valid  <= (aer_wait > 0) && (aer_granted == 0);
    admin_inflight <= 11'(inflight);
  endtask

  // Put a reset or a quiesce stop into cycle k of one event request. The
  // request is held as smb_ctag holds it: until the cycle after a grant, a
  // stop or a reset edge. The settle ends in cycle 8 of the request and the
  // grant follows in cycle 9, so a stop from cycle 9 or a reset from cycle 10
  // leaves exactly one grant, and an earlier one leaves none.
  localparam int GRANT_CYCLE = 9;

  // One trial runs in the clock block, one step per edge: reset and load the admin
  // queue, raise the request, then check and drive each of its cycles. A trial with
  // no request only resets and loads.
  localparam int STEP_REQUEST = 9;
  localparam int TRIAL_CYCLES = 20;

  bit    trial_on = 1'b0;
  bit    trial_request = 1'b0;
  bit    trial_stop = 1'b0;
  int    trial_k = 0;
  int    trial_count = 0;
  string trial_name;
  bit    low_before;
  bit    stop_before;
  bit    ready_seen;
  int    grant_count;
  int    grant_cycle;

  task automatic trial_step();
    int i;
    bit granted;
    case (trial_count)
      0: begin
        rst_n         <= 1'b0;
        qsc_stop      <= 1'b0;
        aer_rsv_valid <= 1'b0;
        low_before  = 1'b0;
        stop_before = 1'b0;
        ready_seen  = 1'b0;
        grant_count = 0;
        grant_cycle = -1;
      end
      3: rst_n <= 1'b1;
      4: admin_load <= 1'b1;
      5: admin_load <= 1'b0;
      STEP_REQUEST: begin
        if (!trial_request) begin
          trial_on = 1'b0;
        end else begin
          // Raise the request, counting its cycles from 0
          aer_rsv_valid <= 1'b1;
          if (trial_k == 0) begin
            if (trial_stop) qsc_stop <= 1'b1;
            else rst_n <= 1'b0;
          end
        end
      end
      default: begin
        if (trial_count > STEP_REQUEST) begin
          i = trial_count - STEP_REQUEST - 1;
          if (aer_rsv_grant && !aer_rsv_valid) fail({trial_name, ": grant with no request"});
          if (aer_rsv_grant && low_before) fail({trial_name, ": grant after a reset edge"});
          if (qop_ready && low_before) fail({trial_name, ": qop_ready after a reset edge"});
          if (aer_rsv_grant && stop_before) fail({trial_name, ": grant after a stop"});
          if (aer_rsv_grant && rst_n) begin
            grant_count++;
            grant_cycle = i;
          end
          if (qop_ready && i > trial_k + 2) ready_seen = 1'b1;
          low_before  = !rst_n;
          stop_before = qsc_stop;
          granted     = aer_rsv_grant && rst_n;

          // Drop the request as smb_ctag does, and place the reset or stop
          if (granted || stop_before || low_before) aer_rsv_valid <= 1'b0;
          if (i + 1 == trial_k) begin
            if (trial_stop) qsc_stop <= 1'b1;
            else rst_n <= 1'b0;
          end
          if (!trial_stop && i + 1 == trial_k + 2) rst_n <= 1'b1;
          if (i == TRIAL_CYCLES - 1) trial_on = 1'b0;
        end
      end
    endcase
    trial_count++;
  endtask

  // Run one trial from the test and wait for its end
  task automatic run_trial(input bit request, input bit use_stop, input int k);
    trial_request = request;
    trial_stop    = use_stop;
    trial_k       = k;
    trial_count   = 0;
    trial_name    = $sformatf("%s in cycle %0d", use_stop ? "stop" : "reset", k);
    trial_on      = 1'b1;
    while (trial_on) @(tick);
  endtask

  task automatic sweep_trial(input bit use_stop, input int k);
    int expected;
    run_trial(1'b1, use_stop, k);

    // Compare with the documented timing
    expected = (k >= (use_stop ? GRANT_CYCLE : GRANT_CYCLE + 1)) ? 1 : 0;
    if (grant_count != expected)
      fail($sformatf("%s: %0d grants, expected %0d", trial_name, grant_count, expected));
    if (expected == 1 && grant_cycle != GRANT_CYCLE)
      fail($sformatf("%s: grant in cycle %0d of the request", trial_name, grant_cycle));
    if (!use_stop && !ready_seen) fail({trial_name, ": qop_ready never returned"});
  endtask

  task automatic sweep_all();
    $display("[%0d] sweeping a reset and a stop across an event request", cycle);
    run = 1'b0;
    @(tick);
    sweep = 1'b1;
    for (int k = 0; k <= GRANT_CYCLE + 3; k++) begin
      sweep_trial(1'b0, k);
      sweep_trial(1'b1, k);
    end
    $display("[%0d] sweep done, %0d errors so far", cycle, errors);
  endtask

  initial begin
    $display("tb_smb_qctx_aer: start");
    run_trial(1'b0, 1'b0, 0);
    run = 1'b1;
    while ((fetched_total < target || cmds.size() > 0 || aer_wait > 0 || aer_granted > 0) &&
           cycle < WATCHDOG - 100) begin
      @(tick);
    end
    repeat (10) @(tick);
    $display("[%0d] state: %0d reserved, %0d waiting, %0d granted, %0d posted, free %0d, settle %0d",
             cycle, rsv_out, aer_wait, aer_granted, posted, dut.u_cq.cq_free_reg[0],
             dut.u_cq.aer_settle_reg);
    $display("[%0d] %0d admin commands, %0d event requests, %0d grants, peak %0d of %0d entries",
             cycle, fetched_total, aer_total, grants, peak, ACQS);
    if (fetched_total != target) fail($sformatf("%0d of %0d entries fetched", fetched_total, target));
    if (grants != aer_total) fail($sformatf("%0d grants for %0d event requests", grants, aer_total));
    if (peak != ACQS) fail("the admin CQ never filled, so the limit was not tested");
    sweep_all();
    if (errors == 0) $display("1 passed, 0 failed");
    else $display("0 passed, 1 failed");
    if (errors != 0) $fatal(1, "tb_smb_qctx_aer failed");
    $finish;
  end

endmodule
