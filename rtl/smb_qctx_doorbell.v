// Doorbell check

`include "smb_defs.vh"

module smb_qctx_doorbell (
    input wire clk,
    input wire rst_n,
    input wire clear,
    input wire admin_load,

    // Doorbells
    input wire                  db_valid,
    input wire                  db_cq,
    input wire [`SMB_QID_W-1:0] db_qid,
    input wire [          15:0] db_value,

    // Queue sizes from queue operations
    input wire                    op_create_sq,
    input wire                    op_create_cq,
    input wire [  `SMB_QID_W-1:0] op_qid,
    input wire [`SMB_QSIZE_W-1:0] op_size,
    input wire                    op_size_parity,

    // Posted CQEs
    input  wire                  cq_post_valid,
    input  wire [`SMB_QID_W-1:0] cq_post_qid,
    output wire [   `SMB_NQ-1:0] post_hot,

    // Queue state
    input wire [             `SMB_NQ-1:0] sq_created,
    input wire [             `SMB_NQ-1:0] cq_created,
    input wire [           `SMB_NIOQ-1:0] sq_written,
    input wire [           `SMB_NIOQ-1:0] cq_written,
    input wire [        `SMB_QSIZE_W-1:0] admin_sq_size,
    input wire [        `SMB_QSIZE_W-1:0] admin_cq_size,
    input wire [ `SMB_NQ*`SMB_QPTR_W-1:0] cq_head,
    input wire [`SMB_NQ*`SMB_QSIZE_W-1:0] cq_posted,

    // Checked doorbell
    output wire                    db_sq_apply,
    output wire                    db_cq_apply,
    output wire                    db_cq_wake,
    output wire [  `SMB_QID_W-1:0] db2_qid,
    output wire [ `SMB_QPTR_W-1:0] db2_value,
    output wire [`SMB_QSIZE_W-1:0] db2_step,
    output wire [     `SMB_NQ-1:0] db2_row_hot,
    output wire [`SMB_QSIZE_W-1:0] db2_posted_next,

    // Refused doorbell
    output wire                  db_event,
    output wire [           7:0] db_event_code,
    output wire [`SMB_QID_W-1:0] db2_event_qid,
    output wire [          15:0] db2_event_value,
    output wire                  db2_found,
    output wire                  db2_parity
);

  localparam NQ = `SMB_NQ;
  localparam NIOQ = `SMB_NIOQ;
  localparam QW = `SMB_QID_W;
  localparam PW = `SMB_QPTR_W;
  localparam SW = `SMB_QSIZE_W;
  localparam SIZE_RAM_W = SW + 1;
  localparam [QW-1:0] LAST_QID = NQ - 1;

  // Read the bit of one queue
  // Rows past the last queue fold onto it, so the index always stays inside the vector.
  function row_bit;
    input [NQ-1:0] bits;
    input [QW-1:0] row;
    begin
      row_bit = row[QW-1] ? bits[NQ-1] : bits[{1'b0, row[QW-2:0]}];
    end
  endfunction

  integer                  dq;

  // Doorbell stages
  reg                      db1_valid_reg;
  reg                      db1_cq_reg;
  reg     [        QW-1:0] db1_qid_reg;
  reg     [          15:0] db1_value_reg;
  reg                      db2_valid_reg;
  reg                      db2_cq_reg;
  reg     [        QW-1:0] db2_qid_reg;
  reg     [        PW-1:0] db2_value_reg;
  reg     [         15:PW] db2_value_high_reg;
  reg                      db2_qid_ok_reg;
  reg                      db2_created_reg;
  reg                      db2_in_range_reg;
  reg                      db2_parity_reg;
  reg     [        QW-1:0] db2_event_qid_reg;
  reg     [        SW-1:0] db2_step_reg;
  reg     [        SW-1:0] db2_step_bypass_reg;
  reg     [        SW-1:0] db2_posted_reg;
  reg     [        SW-1:0] db2_posted_bypass_reg;
  reg     [        SW-1:0] db2_posted_plus_reg;
  reg     [        SW-1:0] db2_posted_plus_bypass_reg;
  reg                      post_valid_reg;
  reg     [        QW-1:0] post_qid_reg;
  reg     [        NQ-1:0] post_hot_reg;
  reg                      db2_bypass_reg;
  reg                      db_last_accept_reg;
  reg     [        QW-1:0] db1_row_reg;
  reg     [        NQ-1:0] db1_row_hot_reg;
  reg     [        NQ-1:0] db2_row_hot_reg;
  wire    [SIZE_RAM_W-1:0] size_ram_rd_data;

  // Register the doorbell before the size read
  reg                      db0_valid_reg;
  reg                      db0_cq_reg;
  reg     [        QW-1:0] db0_qid_reg;
  reg     [          15:0] db0_value_reg;
  reg     [        PW-1:0] db1_head_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      db0_valid_reg <= 1'b0;
    end else begin
      db0_valid_reg <= db_valid;
    end
    if (db_valid) begin
      db0_cq_reg    <= db_cq;
      db0_qid_reg   <= db_qid;
      db0_value_reg <= db_value;
    end
  end

  // Store queue sizes, SQs in the lower half and CQs in the upper half
  // The row is the low seven bits of the id, because an id above 128 is
  // refused before its row is used.
  smb_ram_1r1w #(
      .DEPTH (2 * NIOQ),
      .WIDTH (SIZE_RAM_W),
      .ADDR_W(8)
  ) u_size_ram (
      .clk    (clk),
      .wr_en  (op_create_sq || op_create_cq),
      .wr_addr({op_create_cq, op_qid[6:0]}),
      .wr_data({op_size_parity, op_size}),
      .rd_en  (db0_valid_reg),
      .rd_addr({db0_cq_reg, db0_qid_reg[6:0]}),
      .rd_data(size_ram_rd_data)
  );

  // Count a posted CQE a cycle after its report. The host sees the entry
  // long after that, so no head doorbell can depend on the cycle.
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      post_valid_reg <= 1'b0;
      post_hot_reg   <= {NQ{1'b0}};
    end else begin
      post_valid_reg <= cq_post_valid;
      for (dq = 0; dq < NQ; dq = dq + 1) begin
        post_hot_reg[dq] <= cq_post_valid && (cq_post_qid == dq[QW-1:0]);
      end
    end
    if (cq_post_valid) begin
      post_qid_reg <= cq_post_qid;
    end
  end

  // Register the write and read its queue size
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      db1_valid_reg <= 1'b0;
    end else begin
      db1_valid_reg <= db0_valid_reg;
    end
    if (db0_valid_reg) begin
      db1_cq_reg    <= db0_cq_reg;
      db1_qid_reg   <= db0_qid_reg;
      db1_value_reg <= db0_value_reg;
    end
  end

  // Decode the row for the CQ head and posted count, row 0 for an id out of range
  always @(posedge clk) begin
    if (db0_valid_reg) begin
      db1_row_reg <= (db0_qid_reg <= LAST_QID) ? db0_qid_reg : {QW{1'b0}};
      for (dq = 0; dq < NQ; dq = dq + 1) begin
        db1_row_hot_reg[dq] <= (db0_qid_reg <= LAST_QID) ? (db0_qid_reg == dq[QW-1:0]) : (dq == 0);
      end
    end
  end

  // Index the CQ heads by queue
  wire [PW-1:0] cq_head_row[0:NQ-1];

  genvar gq;
  generate
    for (gq = 0; gq < NQ; gq = gq + 1) begin : g_head
      assign cq_head_row[gq] = cq_head[gq*PW+:PW];
    end
  endgenerate

  // Read the CQ head a stage early, with the head that the doorbell two
  // ahead writes in this cycle
  wire [QW-1:0] db0_row = (db0_qid_reg <= LAST_QID) ? db0_qid_reg : {QW{1'b0}};
  wire db0_head_clear = (op_create_cq && (op_qid == db0_row)) ||
      (admin_load && (db0_row == {QW{1'b0}}));
  wire db0_head_ahead = db_cq_apply && (db2_qid_reg == db0_row);

  wire [PW-1:0] db0_head_row = db0_row[QW-1] ? cq_head_row[NQ-1] : cq_head_row[{1'b0, db0_row[QW-2:0]}];

  always @(posedge clk) begin
    if (db0_valid_reg) begin
      db1_head_reg <= db0_head_clear ? {PW{1'b0}} : db0_head_ahead ? db2_value_reg : db0_head_row;
    end
  end

  // Select the posted count of the row
  wire [PW-1:0] db1_head = db1_head_reg;
  reg  [SW-1:0] db1_posted_now;
  always @(*) begin
    db1_posted_now = {SW{1'b0}};
    for (dq = 0; dq < NQ; dq = dq + 1) begin
      if (db1_row_hot_reg[dq]) begin
        db1_posted_now = db1_posted_now | cq_posted[dq*SW+:SW];
      end
    end
  end

  wire db1_qid_ok = (db1_qid_reg <= LAST_QID);
  wire db1_admin = (db1_qid_reg == {QW{1'b0}});
  wire [QW-1:0] db1_row = db1_row_reg;
  wire db1_written = db1_cq_reg ? cq_written[db1_row[6:0]] : sq_written[db1_row[6:0]];
  wire [SW-1:0] db1_size = db1_admin ? (db1_cq_reg ? admin_cq_size : admin_sq_size) :
      size_ram_rd_data[SW-1:0];
  wire db1_parity = db1_qid_ok && !db1_admin && db1_written && (^size_ram_rd_data);
  wire db1_cq_created = row_bit(cq_created, db1_row);
  wire db1_sq_created = row_bit(sq_created, db1_row);
  wire db1_created = db1_qid_ok && (db1_cq_reg ? db1_cq_created : db1_sq_created);
  wire db1_in_range = (db1_value_reg[15:SW] == 2'b00) && (db1_value_reg[SW-1:0] <= db1_size);
  wire [SW-1:0] db1_entries = db1_size + 1'b1;
  wire [SW-1:0] db1_value = db1_value_reg[PW-1:0];

  // Compute the head advance against the flop and against the doorbell ahead.
  // The second form is used when the doorbell ahead, on the same CQ, is
  // accepted in the cycle that this one spends here. Both results lie below
  // 2^14, so the sums are taken modulo 2^14.
  wire [SW-1:0] db1_step_direct = db1_value - db1_head;
  wire [SW-1:0] db1_step_wrap = db1_value + db1_entries - db1_head;
  wire [SW-1:0] db1_step_bypass_direct = db1_value - db2_value_reg;
  wire [SW-1:0] db1_step_bypass_wrap = db1_value + db1_entries - db2_value_reg;
  wire db1_bypass = db2_valid_reg && db2_cq_reg && (db2_qid_reg == db1_qid_reg);

  // Take the step of the doorbell ahead from its bypass form when the one
  // before it was accepted
  wire db2_ahead = db2_bypass_reg && db_last_accept_reg;
  assign db2_step = db2_ahead ? db2_step_bypass_reg : db2_step_reg;

  // Read the posted count a cycle early, with this cycle's update, so that
  // the check in the next stage compares two registers. The doorbell ahead
  // is taken off in the bypass form, as for the head advance.
  wire db1_posted_clear = (op_create_cq && (op_qid == db1_row)) ||
      (admin_load && (db1_row == {QW{1'b0}}));
  wire db1_posted_add = post_valid_reg && (post_qid_reg == db1_row);
  wire db1_posted_more = cq_post_valid && (cq_post_qid == db1_row);
  wire [SW-1:0] db1_posted = db1_posted_clear ? {SW{1'b0}} :
      db1_posted_now + {{(SW - 1) {1'b0}}, db1_posted_add};

  // Add the next cycle's post too, for the doorbell's update
  wire [SW-1:0] db1_posted_bypass = db1_posted - db2_step;
  wire [SW-1:0] db1_posted_plus = db1_posted + {{(SW - 1) {1'b0}}, db1_posted_more};
  wire [SW-1:0] db1_posted_plus_bypass = db1_posted_bypass + {{(SW - 1) {1'b0}}, db1_posted_more};

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      db2_valid_reg <= 1'b0;
    end else begin
      db2_valid_reg <= db1_valid_reg;
    end
    if (db1_valid_reg) begin
      db2_cq_reg <= db1_cq_reg;
      db2_qid_reg <= db1_row;
      db2_event_qid_reg <= db1_qid_reg;
      db2_value_reg <= db1_value;
      db2_value_high_reg <= db1_value_reg[15:PW];
      db2_qid_ok_reg <= db1_qid_ok;
      db2_created_reg <= db1_created;
      db2_in_range_reg <= db1_in_range;
      db2_parity_reg <= db1_parity;
      db2_bypass_reg <= db1_bypass;
      db2_step_reg <= (db1_value >= db1_head) ? db1_step_direct : db1_step_wrap;
      db2_step_bypass_reg <= (db1_value >= db2_value_reg) ? db1_step_bypass_direct :
          db1_step_bypass_wrap;
      db2_row_hot_reg <= db1_row_hot_reg;
      db2_posted_reg <= db1_posted;
      db2_posted_bypass_reg <= db1_posted_bypass;
      db2_posted_plus_reg <= db1_posted_plus;
      db2_posted_plus_bypass_reg <= db1_posted_plus_bypass;
    end
  end

  // Check and apply the doorbell
  wire [SW-1:0] db2_posted = db2_ahead ? db2_posted_bypass_reg : db2_posted_reg;
  assign db2_found = db2_qid_ok_reg && db2_created_reg;
  wire db2_value_ok = db2_in_range_reg && (!db2_cq_reg || (db2_step <= db2_posted));

  // Form the posted count of the doorbell's CQ after the step, from both forms
  // of the count and the step
  wire [SW-1:0] db2_posted_left = db2_posted_plus_reg - db2_step_reg;
  wire [SW-1:0] db2_posted_bypass_left = db2_posted_plus_bypass_reg - db2_step_bypass_reg;
  assign db2_posted_next = db2_ahead ? db2_posted_bypass_left : db2_posted_left;
  wire db2_accept = db2_valid_reg && db2_found && !db2_parity_reg && db2_value_ok;
  assign db_sq_apply = db2_accept && !db2_cq_reg;
  assign db_cq_apply = db2_accept && db2_cq_reg;
  assign db_cq_wake = db_cq_apply && (db2_step != {SW{1'b0}});
  assign db_event = db2_valid_reg && !db2_accept;
  assign db_event_code = !db2_found ? `SMB_EVC_DB_INVALID_REG :
      db2_parity_reg ? `SMB_EVC_PARITY : `SMB_EVC_DB_INVALID_VALUE;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      db_last_accept_reg <= 1'b0;
    end else begin
      db_last_accept_reg <= db_cq_apply;
    end
  end

  // Pass the checked doorbell on
  assign post_hot = post_hot_reg;
  assign db2_qid = db2_qid_reg;
  assign db2_value = db2_value_reg;
  assign db2_row_hot = db2_row_hot_reg;
  assign db2_event_qid = db2_event_qid_reg;
  assign db2_event_value = {db2_value_high_reg, db2_value_reg};
  assign db2_parity = db2_parity_reg;

endmodule
