// SQ arbiter

`include "smb_defs.vh"

module smb_arb (
    input wire clk,
    input wire rst_n,
    input wire qsc_stop,
    input wire qsc_clear,

    // Settings
    input wire [2:0] cc_ams,
    input wire [2:0] arb_burst,
    input wire [7:0] arb_lpw,
    input wire [7:0] arb_mpw,
    input wire [7:0] arb_hpw,

    // Eligibility
    input wire [`SMB_NQ-1:0] sq_eligible,
    input wire [`SMB_NQ-1:0] sq_urgent,
    input wire [`SMB_NQ-1:0] sq_high,
    input wire [`SMB_NQ-1:0] sq_medium,
    input wire               tags_ok_normal,
    input wire               tags_ok_urgent,

    // Picks
    output wire                   pick_valid,
    output wire [ `SMB_QID_W-1:0] pick_qid,
    output wire                   pick_urgent,
    output wire [`SMB_FCNT_W-1:0] pick_max,
    input  wire                   pick_cancel_valid,
    input  wire                   pick_cancel_urgent,

    // Fetch slot returns
    input wire slot_release_valid,
    input wire slot_release_urgent
);

  localparam NQ = `SMB_NQ;
  localparam NIOQ = `SMB_NIOQ;
  localparam QW = `SMB_QID_W;
  localparam CW = `SMB_FCNT_W;
  localparam NG = 8;
  localparam GS = 16;
  localparam MEMBER_W = 4;
  localparam GROUP_W = 3;
  localparam NCLASS = 4;
  localparam NCAND = NCLASS * NG;
  localparam CLASS_URGENT = 0;
  localparam CLASS_HIGH = 1;
  localparam CLASS_MEDIUM = 2;
  localparam CLASS_LOW = 3;
  localparam [3:0] SLOTS = `SMB_NFSLOT;
  localparam [CW-1:0] MAX_COUNT = 8;

  integer rc;
  integer cc;
  integer cg;
  integer qc;
  integer ac;
  integer ag;
  integer lg;
  integer lm;

  // The admin queue has no class
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_admin_class = sq_urgent[0] ^ sq_high[0] ^ sq_medium[0];
  /* verilator lint_on UNUSEDSIGNAL */

  // Round robin over eight groups, after the last grant
  function [2:0] group_pick;
    input [NG-1:0] req;
    input [2:0] last;
    reg [NG-1:0] above;
    reg [2:0] pick;
    integer k;
    begin
      above = req & ~((8'd2 << last) - 8'd1);
      pick  = 3'd0;
      for (k = NG - 1; k >= 0; k = k - 1) begin
        if (req[k]) begin
          pick = k[2:0];
        end
      end
      for (k = NG - 1; k >= 0; k = k - 1) begin
        if (above[k]) begin
          pick = k[2:0];
        end
      end
      group_pick = pick;
    end
  endfunction

  reg pick_valid_reg;
  reg [QW-1:0] pick_qid_reg;
  reg pick_urgent_reg;
  reg [CW-1:0] pick_max_reg;

  // Last pick, kept decoded beside the queue number
  reg last_admin_reg;
  reg [NG-1:0] last_group_hot_reg;
  reg [MEMBER_W-1:0] last_member_reg;
  reg [GS-1:0] last_member_hot_reg;

  // Mask the last pick in every stage, because each stage still holds its
  // eligible bit for one more cycle. The group and member one-hots are zero
  // unless the last pick was an I/O queue.
  wire last_admin = last_admin_reg;
  reg [NIOQ-1:0] last_vector;
  always @(*) begin
    for (lg = 0; lg < NG; lg = lg + 1) begin
      for (lm = 0; lm < GS; lm = lm + 1) begin
        last_vector[lg*GS+lm] = last_group_hot_reg[lg] && last_member_hot_reg[lm];
      end
    end
  end

  // Sort the eligible queues by class
  wire weighted = (cc_ams == `SMB_AMS_WRR);
  wire [NIOQ-1:0] io_eligible = sq_eligible[NQ-1:1] & ~last_vector;
  wire [NIOQ-1:0] io_urgent = sq_urgent[NQ-1:1];
  wire [NIOQ-1:0] io_high = sq_high[NQ-1:1] & ~io_urgent;
  wire [NIOQ-1:0] io_medium = sq_medium[NQ-1:1] & ~io_urgent & ~io_high;
  wire [NIOQ-1:0] io_low = ~(io_urgent | io_high | io_medium);

  reg [NIOQ-1:0] s1_req_reg[0:NCLASS-1];
  reg s1_admin_reg;

  always @(posedge clk) begin
    if (!rst_n || qsc_clear) begin
      s1_admin_reg <= 1'b0;
      for (rc = 0; rc < NCLASS; rc = rc + 1) begin
        s1_req_reg[rc] <= {NIOQ{1'b0}};
      end
    end else begin
      s1_admin_reg             <= sq_eligible[0] && !last_admin;
      s1_req_reg[CLASS_URGENT] <= weighted ? (io_eligible & io_urgent) : {NIOQ{1'b0}};
      s1_req_reg[CLASS_HIGH]   <= weighted ? (io_eligible & io_high) : {NIOQ{1'b0}};
      s1_req_reg[CLASS_MEDIUM] <= weighted ? (io_eligible & io_medium) : {NIOQ{1'b0}};
      s1_req_reg[CLASS_LOW]    <= weighted ? (io_eligible & io_low) : io_eligible;
    end
  end

  // Find two candidates per group and class
  reg [MEMBER_W-1:0] group_last_reg[0:NCAND-1];
  wire [NCAND-1:0] first_valid;
  wire [NCAND*MEMBER_W-1:0] first_idx;
  wire [NCAND-1:0] second_valid;
  wire [NCAND*MEMBER_W-1:0] second_idx;

  genvar gc;
  genvar gg;
  generate
    for (gc = 0; gc < NCLASS; gc = gc + 1) begin : g_class
      for (gg = 0; gg < NG; gg = gg + 1) begin : g_group
        smb_arb_group u_group (
            .req         (s1_req_reg[gc][gg*GS+:GS] & ~last_vector[gg*GS+:GS]),
            .last        (group_last_reg[gc*NG+gg]),
            .first_valid (first_valid[gc*NG+gg]),
            .first_idx   (first_idx[(gc*NG+gg)*MEMBER_W+:MEMBER_W]),
            .second_valid(second_valid[gc*NG+gg]),
            .second_idx  (second_idx[(gc*NG+gg)*MEMBER_W+:MEMBER_W])
        );
      end
    end
  endgenerate

  reg [         NCAND-1:0] s2_first_valid_reg;
  reg [NCAND*MEMBER_W-1:0] s2_first_idx_reg;
  reg [         NCAND-1:0] s2_second_valid_reg;
  reg [NCAND*MEMBER_W-1:0] s2_second_idx_reg;
  reg                      s2_admin_reg;

  always @(posedge clk) begin
    if (!rst_n || qsc_clear) begin
      s2_first_valid_reg  <= {NCAND{1'b0}};
      s2_second_valid_reg <= {NCAND{1'b0}};
      s2_admin_reg        <= 1'b0;
    end else begin
      s2_first_valid_reg  <= first_valid;
      s2_second_valid_reg <= second_valid;
      s2_admin_reg        <= s1_admin_reg && !last_admin;
    end
    s2_first_idx_reg  <= first_idx;
    s2_second_idx_reg <= second_idx;
  end

  // Use the second candidate where the first was picked in the last cycle.
  // A group pointer moves only after its pick, so the first candidate can
  // repeat that queue, and the second keeps one group at one pick per cycle.
  reg [   NCAND-1:0] cand_valid;
  reg [MEMBER_W-1:0] cand_idx     [0:NCAND-1];
  reg                first_taken;
  reg                second_taken;
  always @(*) begin
    for (cc = 0; cc < NCLASS; cc = cc + 1) begin
      for (cg = 0; cg < NG; cg = cg + 1) begin
        first_taken = last_group_hot_reg[cg] &&
            (last_member_reg == s2_first_idx_reg[(cc*NG+cg)*MEMBER_W+:MEMBER_W]);
        second_taken = last_group_hot_reg[cg] &&
            (last_member_reg == s2_second_idx_reg[(cc*NG+cg)*MEMBER_W+:MEMBER_W]);
        if (s2_first_valid_reg[cc*NG+cg] && !first_taken) begin
          cand_valid[cc*NG+cg] = 1'b1;
          cand_idx[cc*NG+cg]   = s2_first_idx_reg[(cc*NG+cg)*MEMBER_W+:MEMBER_W];
        end else begin
          cand_valid[cc*NG+cg] = s2_second_valid_reg[cc*NG+cg] && !second_taken;
          cand_idx[cc*NG+cg]   = s2_second_idx_reg[(cc*NG+cg)*MEMBER_W+:MEMBER_W];
        end
      end
    end
  end

  // Pick a group per class
  reg [GROUP_W-1:0] top_last_reg[0:NCLASS-1];
  reg [GROUP_W-1:0] class_group [0:NCLASS-1];
  reg [ NCLASS-1:0] class_req;
  always @(*) begin
    for (qc = 0; qc < NCLASS; qc = qc + 1) begin
      class_req[qc]   = |cand_valid[qc*NG+:NG];
      class_group[qc] = group_pick(cand_valid[qc*NG+:NG], top_last_reg[qc]);
    end
  end

  // Count weighted round robin credits in picks
  reg  [8:0] credit_high_reg;
  reg  [8:0] credit_medium_reg;
  reg  [8:0] credit_low_reg;
  wire [8:0] weight_high = {1'b0, arb_hpw} + 9'd1;
  wire [8:0] weight_medium = {1'b0, arb_mpw} + 9'd1;
  wire [8:0] weight_low = {1'b0, arb_lpw} + 9'd1;
  wire       credit_high = (credit_high_reg != 9'd0);
  wire       credit_medium = (credit_medium_reg != 9'd0);
  wire       credit_low = (credit_low_reg != 9'd0);

  // Fetch slot tokens, counted as one pool. smb_fetch places an urgent request
  // in whichever slot is free, so the pools cannot be told apart by the slot a
  // token returns from. A normal pick needs two free slots, which leaves one
  // slot to the urgent class at all times.
  reg  [3:0] tokens_reg;
  wire       normal_ok = (tokens_reg >= 4'd2) && tags_ok_normal;
  wire       urgent_ok = (tokens_reg != 4'd0) && tags_ok_urgent;

  // Choose the class and the token
  reg        choose_valid;
  reg        choose_admin;
  reg  [1:0] choose_class;
  reg        choose_urgent;
  reg        choose_reload;
  always @(*) begin
    choose_valid  = 1'b0;
    choose_admin  = 1'b0;
    choose_class  = CLASS_LOW[1:0];
    choose_urgent = 1'b0;
    choose_reload = 1'b0;
    if (qsc_stop) begin
      choose_valid = 1'b0;
    end else if (s2_admin_reg && !last_admin && normal_ok) begin
      choose_valid = 1'b1;
      choose_admin = 1'b1;
    end else if (class_req[CLASS_URGENT] && urgent_ok) begin
      choose_valid  = 1'b1;
      choose_class  = CLASS_URGENT[1:0];
      choose_urgent = 1'b1;
    end else if (normal_ok && (class_req[CLASS_HIGH] || class_req[CLASS_MEDIUM] ||
                               class_req[CLASS_LOW])) begin
      choose_valid = 1'b1;
      if (class_req[CLASS_HIGH] && credit_high) begin
        choose_class = CLASS_HIGH[1:0];
      end else if (class_req[CLASS_MEDIUM] && credit_medium) begin
        choose_class = CLASS_MEDIUM[1:0];
      end else if (class_req[CLASS_LOW] && credit_low) begin
        choose_class = CLASS_LOW[1:0];
      end else begin
        choose_reload = 1'b1;
        if (class_req[CLASS_HIGH]) begin
          choose_class = CLASS_HIGH[1:0];
        end else if (class_req[CLASS_MEDIUM]) begin
          choose_class = CLASS_MEDIUM[1:0];
        end else begin
          choose_class = CLASS_LOW[1:0];
        end
      end
    end
  end

  wire [GROUP_W-1:0] choose_group = class_group[choose_class];
  wire [MEMBER_W-1:0] choose_idx = cand_idx[{choose_class, choose_group}];
  wire [7:0] choose_qid = {1'b0, choose_group, choose_idx} + 8'd1;
  wire choose_io = choose_valid && !choose_admin;
  wire [CW-1:0] burst_max = (arb_burst >= 3'd3) ? MAX_COUNT :
      ({{(CW - 1) {1'b0}}, 1'b1} << arb_burst[1:0]);

  // Register the pick
  always @(posedge clk) begin
    if (!rst_n || qsc_clear) begin
      pick_valid_reg  <= 1'b0;
      pick_qid_reg    <= {QW{1'b0}};
      pick_urgent_reg <= 1'b0;
      pick_max_reg    <= MAX_COUNT;
    end else begin
      pick_valid_reg <= choose_valid;
      if (choose_valid) begin
        pick_qid_reg    <= choose_admin ? {QW{1'b0}} : choose_qid;
        pick_urgent_reg <= choose_urgent;
        pick_max_reg    <= choose_admin ? MAX_COUNT : burst_max;
      end
    end
  end

  // Decode the pick for the masks of the next cycle
  always @(posedge clk) begin
    if (!rst_n || qsc_clear) begin
      last_admin_reg      <= 1'b0;
      last_group_hot_reg  <= {NG{1'b0}};
      last_member_reg     <= {MEMBER_W{1'b0}};
      last_member_hot_reg <= {GS{1'b0}};
    end else begin
      last_admin_reg      <= choose_valid && choose_admin;
      last_group_hot_reg  <= choose_io ? ({{(NG - 1) {1'b0}}, 1'b1} << choose_group) : {NG{1'b0}};
      last_member_reg     <= choose_idx;
      last_member_hot_reg <= choose_io ? ({{(GS - 1) {1'b0}}, 1'b1} << choose_idx) : {GS{1'b0}};
    end
  end

  // Advance the round robin and the credits
  always @(posedge clk) begin
    if (!rst_n || qsc_clear) begin
      for (ac = 0; ac < NCLASS; ac = ac + 1) begin
        top_last_reg[ac] <= {GROUP_W{1'b1}};
        for (ag = 0; ag < NG; ag = ag + 1) begin
          group_last_reg[ac*NG+ag] <= {MEMBER_W{1'b1}};
        end
      end
    end else if (choose_io) begin
      top_last_reg[choose_class]                   <= choose_group;
      group_last_reg[{choose_class, choose_group}] <= choose_idx;
    end
  end

  // Reload every class when none that asks has credit left
  wire [8:0] take_high = {8'd0, choose_io && (choose_class == CLASS_HIGH[1:0])};
  wire [8:0] take_medium = {8'd0, choose_io && (choose_class == CLASS_MEDIUM[1:0])};
  wire [8:0] take_low = {8'd0, choose_io && (choose_class == CLASS_LOW[1:0])};

  always @(posedge clk) begin
    if (!rst_n || qsc_clear) begin
      credit_high_reg   <= 9'd0;
      credit_medium_reg <= 9'd0;
      credit_low_reg    <= 9'd0;
    end else if (choose_io && choose_reload) begin
      credit_high_reg   <= weight_high - take_high;
      credit_medium_reg <= weight_medium - take_medium;
      credit_low_reg    <= weight_low - take_low;
    end else begin
      credit_high_reg   <= credit_high_reg - take_high;
      credit_medium_reg <= credit_medium_reg - take_medium;
      credit_low_reg    <= credit_low_reg - take_low;
    end
  end

  // Return and take fetch slot tokens
  wire [3:0] tokens_back = {3'd0, slot_release_valid} + {3'd0, pick_cancel_valid};

  always @(posedge clk) begin
    if (!rst_n || qsc_clear) begin
      tokens_reg <= SLOTS;
    end else begin
      tokens_reg <= tokens_reg + tokens_back - {3'd0, choose_valid};
    end
  end

  // The pool a token returns to follows the slot, not the class
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_pool = slot_release_urgent ^ pick_cancel_urgent;
  /* verilator lint_on UNUSEDSIGNAL */

  assign pick_valid  = pick_valid_reg;
  assign pick_qid    = pick_qid_reg;
  assign pick_urgent = pick_urgent_reg;
  assign pick_max    = pick_max_reg;

endmodule
