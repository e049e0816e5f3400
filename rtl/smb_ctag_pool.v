// Tag pool and in-flight counts

`include "smb_defs.vh"

module smb_ctag_pool (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // Reservations and their returns
    input wire                   tag_rsv_valid,
    input wire [ `SMB_QID_W-1:0] tag_rsv_qid,
    input wire [`SMB_FCNT_W-1:0] tag_rsv_count,
    input wire                   fetch_drop_valid,
    input wire [ `SMB_QID_W-1:0] fetch_drop_qid,

    // Allocation at admission
    input  wire                  alloc_valid,
    input  wire [`SMB_QID_W-1:0] alloc_qid,
    output wire                  alloc_ready,
    output wire [`SMB_TAG_W-1:0] alloc_tag,

    // Asynchronous Event Request leaving the admin count
    input wire                  detach_valid,
    input wire [`SMB_TAG_W-1:0] detach_tag,

    // Free after the completion is posted
    input wire                  tag_free_valid,
    input wire [`SMB_TAG_W-1:0] tag_free_tag,

    // Counts
    output wire [`SMB_TAGCNT_W-1:0] tag_avail,
    output wire [      `SMB_NQ-1:0] sq_inflight_nz,
    output wire [`SMB_TAGCNT_W-1:0] admin_inflight
);

  localparam TAG_W = `SMB_TAG_W;
  localparam CNT_W = `SMB_TAGCNT_W;
  localparam QID_W = `SMB_QID_W;
  localparam NQ = `SMB_NQ;

  // Take fresh tags first after reset, then the free list
  reg  [CNT_W-1:0] fresh_reg;
  wire             fresh_left = !fresh_reg[CNT_W-1];
  wire             free_valid;
  wire [TAG_W-1:0] free_tag;
  wire [CNT_W-1:0] free_count;

  assign alloc_ready = fresh_left || free_valid;
  assign alloc_tag   = fresh_left ? fresh_reg[TAG_W-1:0] : free_tag;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      fresh_reg <= {CNT_W{1'b0}};
    end else if (alloc_valid && fresh_left) begin
      fresh_reg <= fresh_reg + 1'b1;
    end
  end

  smb_ctag_tagq u_free (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .push_valid(tag_free_valid),
      .push_tag  (tag_free_tag),
      .out_valid (free_valid),
      .out_ready (alloc_valid && !fresh_left),
      .out_tag   (free_tag),
      .count     (free_count)
  );

  // Look up the owner queue of a freed tag, unless it has left its SQ count already
  wire [    QID_W-1:0] free_sqid;
  reg                  free_pend_reg;
  reg  [`SMB_NTAG-1:0] detached_reg;

  // Mark tags already taken off their SQ count
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      detached_reg <= {`SMB_NTAG{1'b0}};
    end else begin
      if (detach_valid) begin
        detached_reg[detach_tag] <= 1'b1;
      end
      if (alloc_valid) begin
        detached_reg[alloc_tag] <= 1'b0;
      end
    end
  end

  smb_ram_1r1w #(
      .DEPTH (`SMB_NTAG),
      .WIDTH (QID_W),
      .ADDR_W(TAG_W)
  ) u_owner (
      .clk    (clk),
      .wr_en  (alloc_valid),
      .wr_addr(alloc_tag),
      .wr_data(alloc_qid),
      .rd_en  (tag_free_valid),
      .rd_addr(tag_free_tag),
      .rd_data(free_sqid)
  );

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      free_pend_reg <= 1'b0;
    end else begin
      free_pend_reg <= tag_free_valid && !detached_reg[tag_free_tag];
    end
  end

  // Count commands in flight per SQ
  reg     [CNT_W-1:0] inflight_reg[0:NQ-1];
  reg     [   NQ-1:0] inflight_nz;
  integer             q;

  always @(posedge clk) begin
    for (q = 0; q < NQ; q = q + 1) begin
      if (!rst_n || clear) begin
        inflight_reg[q] <= {CNT_W{1'b0}};
      end else begin
        inflight_reg[q] <= inflight_reg[q] +
            ((tag_rsv_valid && tag_rsv_qid == q[QID_W-1:0]) ?
             {{(CNT_W - `SMB_FCNT_W) {1'b0}}, tag_rsv_count} : {CNT_W{1'b0}}) -
            {{(CNT_W - 1) {1'b0}}, fetch_drop_valid && fetch_drop_qid == q[QID_W-1:0]} -
            {{(CNT_W - 1) {1'b0}}, detach_valid && (q == 0)} -
            {{(CNT_W - 1) {1'b0}}, free_pend_reg && free_sqid == q[QID_W-1:0]};
      end
    end
  end

  always @(*) begin
    for (q = 0; q < NQ; q = q + 1) begin
      inflight_nz[q] = (inflight_reg[q] != {CNT_W{1'b0}});
    end
  end

  assign sq_inflight_nz = inflight_nz;
  assign admin_inflight = inflight_reg[0];

  // Count tags neither allocated nor reserved
  reg [CNT_W-1:0] avail_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      avail_reg <= `SMB_NTAG;
    end else begin
      avail_reg <= avail_reg -
          (tag_rsv_valid ? {{(CNT_W - `SMB_FCNT_W) {1'b0}}, tag_rsv_count} : {CNT_W{1'b0}}) +
          {{(CNT_W - 1) {1'b0}}, fetch_drop_valid} + {{(CNT_W - 1) {1'b0}}, tag_free_valid};
    end
  end

  assign tag_avail = avail_reg;

  // The free-list level is not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused = ^free_count;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
