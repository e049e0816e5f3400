// Record intake and context choice

`include "smb_defs.vh"

module smb_d2h_intake #(
    parameter BEAT_W = 12
) (
    input wire clk,
    input wire rst_n,
    input wire run,
    input wire qsc_stop,
    input wire qsc_clear,

    input wire                 urgent_active,
    input wire [`SMB_NCTX-1:0] busy,

    // Read commands and firmware moves
    input  wire                 d2hq_valid,
    output wire                 d2hq_ready,
    input  wire [`SMB_XF_W-1:0] d2hq_xfer,

    // Walkers
    output wire                  walk_valid,
    input  wire [ `SMB_NCTX-1:0] walk_ready,
    output wire [`SMB_CTX_W-1:0] walk_ctx,
    output wire [ `SMB_XF_W-1:0] walk_xfer,
    output wire                  walk_held,

    // Record taken into a context
    output wire                  accept,
    output wire [`SMB_CTX_W-1:0] pick_ctx,
    output wire [`SMB_TAG_W-1:0] in_tag,
    output wire                  in_lba4k,
    output wire                  in_check,
    output wire                  in_host_meta,
    output wire                  in_tuple16,
    output wire [    BEAT_W-1:0] in_start_beat,
    output wire [    BEAT_W-1:0] in_end_beat,
    output wire [           5:0] in_meta_last
);

  localparam NCTX = `SMB_NCTX;

  integer i;

  reg walk_valid_reg;
  reg [`SMB_CTX_W-1:0] walk_ctx_reg;
  reg [`SMB_XF_W-1:0] walk_xfer_reg;

  wire in_urgent = d2hq_xfer[`SMB_XF_URGENT];
  wire [NCTX-1:0] free_ctx = ~busy;

  // Copy the urgent setting
  // The setting changes only when a queue is created or deleted, so a copy a cycle
  // late keeps the port delay off the intake ready.
  reg urgent_active_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      urgent_active_reg <= 1'b0;
    end else begin
      urgent_active_reg <= urgent_active;
    end
  end

  // Keep the last context for urgent work while an urgent queue exists
  wire [NCTX-1:0] normal_ok = urgent_active_reg ? {1'b0, free_ctx[2:0]} : free_ctx;
  wire normal_room = |normal_ok;
  wire urgent_room = free_ctx[`SMB_CTX_URGENT];

  // Remember an urgent record left waiting
  // The requester holds an offered record until it is taken, so the urgent bit of the
  // cycle before tells which room the record needs and keeps the port off the ready.
  reg held_urgent_reg;

  always @(posedge clk) begin
    if (!rst_n || qsc_clear) begin
      held_urgent_reg <= 1'b0;
    end else begin
      held_urgent_reg <= d2hq_valid && in_urgent && !d2hq_ready;
    end
  end

  // Offer the intake from registers alone
  // A normal context fits every record. The reserved context is offered only to a record
  // already seen as urgent, so an urgent record waits one cycle when it is the only room.
  assign d2hq_ready = run && !walk_valid_reg && (normal_room || (held_urgent_reg && urgent_room));
  assign accept = d2hq_valid && d2hq_ready;

  // Pick a free context of the right kind
  // A normal record falls back to the reserved context rather than a busy one. That can
  // happen only if the requester changes a record it has offered.
  reg [`SMB_CTX_W-1:0] pick_ctx_mux;
  always @(*) begin
    pick_ctx_mux = `SMB_CTX_URGENT;
    if (!(in_urgent && urgent_room)) begin
      for (i = NCTX - 1; i >= 0; i = i - 1) begin
        if (normal_ok[i]) begin
          pick_ctx_mux = i[`SMB_CTX_W-1:0];
        end
      end
    end
  end

  assign pick_ctx = pick_ctx_mux;

  wire [`SMB_BYTES_W-1:0] in_bytes = d2hq_xfer[`SMB_XF_BYTES];
  wire [`SMB_BYTES_W-1:0] in_offset = d2hq_xfer[`SMB_XF_OFFSET];
  wire [  `SMB_BYTES_W:0] in_end_byte = {1'b0, in_offset} + {1'b0, in_bytes} + 19'd63;
  assign in_start_beat = in_offset[`SMB_BYTES_W-1:6];
  assign in_end_beat   = in_end_byte[6+BEAT_W-1:6];
  assign in_tag        = d2hq_xfer[`SMB_XF_TAG];
  assign in_lba4k      = d2hq_xfer[`SMB_XF_LBA4K];
  wire in_move = d2hq_xfer[`SMB_XF_MOVE];
  assign in_check = (d2hq_xfer[`SMB_XF_PITYPE] != 2'd0) && !in_move;

  // Host metadata leaves with the data unless PRACT strips it
  assign in_host_meta = d2hq_xfer[`SMB_XF_META] && !in_move &&
      ((d2hq_xfer[`SMB_XF_PITYPE] == 2'd0) || !d2hq_xfer[`SMB_XF_PRACT]);

  // Count metadata beats, eight entries of 8 bytes or four of 16 to a beat
  assign in_tuple16 = d2hq_xfer[`SMB_XF_TUPLE16];
  wire [8:0] in_sectors_m1 = in_lba4k ? {3'b000, in_bytes[17:12]} - 9'd1 : in_bytes[17:9] - 9'd1;
  assign in_meta_last = in_tuple16 ? in_sectors_m1[7:2] : {1'b0, in_sectors_m1[7:3]};

  // Send the record to the walker
  wire walk_take = walk_valid && walk_ready[walk_ctx_reg];
  wire walk_next = accept || (walk_valid_reg && !walk_take);

  always @(posedge clk) begin
    if (!rst_n || qsc_clear) begin
      walk_valid_reg <= 1'b0;
    end else begin
      walk_valid_reg <= walk_next;
    end
  end

  // Offer the walk from a register that drops it from the second cycle of a stop
  // A walk taken in the first cycle of a stop is as harmless as one taken just before it,
  // because the walker reads no PRP list while stopped and the clear drops the record.
  reg walk_offer_reg;

  always @(posedge clk) begin
    if (!rst_n || qsc_clear) begin
      walk_offer_reg <= 1'b0;
    end else begin
      walk_offer_reg <= walk_next && !qsc_stop;
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      walk_ctx_reg  <= pick_ctx;
      walk_xfer_reg <= d2hq_xfer;
    end
  end

  assign walk_valid = walk_offer_reg;
  assign walk_ctx   = walk_ctx_reg;
  assign walk_xfer  = walk_xfer_reg;
  assign walk_held  = walk_valid_reg;

  /* verilator lint_off UNUSEDSIGNAL */
  // Byte-level bits of the end and the sector count below a metadata beat
  wire unused_bits = &{1'b0, in_end_byte[18], in_end_byte[5:0], in_sectors_m1[8],
                       in_sectors_m1[1:0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
