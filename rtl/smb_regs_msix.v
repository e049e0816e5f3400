// MSI-X table and pending bits

`include "smb_defs.vh"

module smb_regs_msix (
    input wire clk,
    input wire rst_n,

    // Message reads from smb_cq
    input  wire                  msix_rd_en,
    input  wire [`SMB_VEC_W-1:0] msix_rd_vec,
    output wire [          63:0] msix_rd_addr,
    output wire [          31:0] msix_rd_data,
    output wire [ `SMB_NVEC-1:0] msix_mask,
    output wire [ `SMB_NVEC-1:0] msix_pba,
    input  wire                  pba_set_valid,
    input  wire [`SMB_VEC_W-1:0] pba_set_vec,
    input  wire                  pba_clr_valid,
    input  wire [`SMB_VEC_W-1:0] pba_clr_vec,

    // Host table writes (address and data words)
    input  wire                  tw_valid,
    output wire                  tw_ready,
    input  wire [`SMB_VEC_W-1:0] tw_vec,
    input  wire [           1:0] tw_word,
    input  wire [          31:0] tw_data,
    input  wire [           3:0] tw_strb,

    // Host vector control writes
    input wire                  mask_wr_valid,
    input wire [`SMB_VEC_W-1:0] mask_wr_vec,
    input wire                  mask_wr_value,

    // Host table reads, data one cycle after tr_valid && tr_ready
    input  wire                  tr_valid,
    output wire                  tr_ready,
    input  wire [`SMB_VEC_W-1:0] tr_vec,
    input  wire [           1:0] tr_word,
    output wire [          31:0] tr_data
);

  localparam ENTRY_W = 96;
  localparam WORD_ADDR_LO = 2'd0;
  localparam WORD_ADDR_HI = 2'd1;
  localparam WORD_DATA = 2'd2;

  reg  [ `SMB_NVEC-1:0] mask_reg;
  reg  [ `SMB_NVEC-1:0] pba_reg;
  reg  [ `SMB_NVEC-1:0] written_reg;

  reg                   rmw_valid_reg;
  reg  [`SMB_VEC_W-1:0] rmw_vec_reg;
  reg  [           1:0] rmw_word_reg;
  reg  [          31:0] rmw_data_reg;
  reg  [           3:0] rmw_strb_reg;
  reg                   rmw_old_valid_reg;

  reg  [           1:0] tr_word_reg;
  reg                   tr_written_reg;
  reg                   msg_written_reg;

  wire [   ENTRY_W-1:0] ram_rd_data;
  wire                  ram_rd_en;
  wire [`SMB_VEC_W-1:0] ram_rd_addr;
  reg  [   ENTRY_W-1:0] ram_wr_data;

  // Arbitrate the read port, messages first
  wire                  tw_take = tw_valid && tw_ready;
  wire                  tr_take = tr_valid && tr_ready;

  assign tw_ready    = rst_n && !msix_rd_en && !rmw_valid_reg;
  assign tr_ready    = rst_n && !msix_rd_en && !tw_valid && !rmw_valid_reg;
  assign ram_rd_en   = msix_rd_en || tw_take || tr_take;
  assign ram_rd_addr = msix_rd_en ? msix_rd_vec : (tw_take ? tw_vec : tr_vec);

  smb_ram_1r1w #(
      .DEPTH (`SMB_NVEC),
      .WIDTH (ENTRY_W),
      .ADDR_W(`SMB_VEC_W)
  ) u_table (
      .clk    (clk),
      .wr_en  (rmw_valid_reg),
      .wr_addr(rmw_vec_reg),
      .wr_data(ram_wr_data),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data)
  );

  // Capture the write beat for the merge cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      rmw_valid_reg <= 1'b0;
    end else begin
      rmw_valid_reg <= tw_take;
    end
  end

  always @(posedge clk) begin
    if (tw_take) begin
      rmw_vec_reg       <= tw_vec;
      rmw_word_reg      <= tw_word;
      rmw_data_reg      <= tw_data;
      rmw_strb_reg      <= tw_strb;
      rmw_old_valid_reg <= written_reg[tw_vec];
    end
    if (tr_take) begin
      tr_word_reg    <= tr_word;
      tr_written_reg <= written_reg[tr_vec];
    end
    if (msix_rd_en) begin
      msg_written_reg <= written_reg[msix_rd_vec];
    end
  end

  // Merge the written bytes into the old entry
  // An entry never written before merges into zeros, so its other words read 0.
  reg     [ENTRY_W-1:0] old_entry;
  reg     [       31:0] old_word;
  reg     [       31:0] new_word;
  integer               b;

  always @(*) begin
    old_entry = rmw_old_valid_reg ? ram_rd_data : {ENTRY_W{1'b0}};
    case (rmw_word_reg)
      WORD_ADDR_LO: old_word = old_entry[31:0];
      WORD_ADDR_HI: old_word = old_entry[63:32];
      default:      old_word = old_entry[95:64];
    endcase
    for (b = 0; b < 4; b = b + 1) begin
      new_word[8*b+:8] = rmw_strb_reg[b] ? rmw_data_reg[8*b+:8] : old_word[8*b+:8];
    end
    if (rmw_word_reg == WORD_ADDR_LO) begin
      new_word[1:0] = 2'b00;
    end
    ram_wr_data = {
      (rmw_word_reg == WORD_DATA) ? new_word : old_entry[95:64],
      (rmw_word_reg == WORD_ADDR_HI) ? new_word : old_entry[63:32],
      (rmw_word_reg == WORD_ADDR_LO) ? new_word : old_entry[31:0]
    };
  end

  // Track written entries
  always @(posedge clk) begin
    if (!rst_n) begin
      written_reg <= {`SMB_NVEC{1'b0}};
    end else if (rmw_valid_reg) begin
      written_reg[rmw_vec_reg] <= 1'b1;
    end
  end

  // Update mask bits
  always @(posedge clk) begin
    if (!rst_n) begin
      mask_reg <= {`SMB_NVEC{1'b1}};
    end else if (mask_wr_valid) begin
      mask_reg[mask_wr_vec] <= mask_wr_value;
    end
  end

  // Update pending bits. A clear and a set of one vector in the same cycle
  // leave the bit set.
  always @(posedge clk) begin
    if (!rst_n) begin
      pba_reg <= {`SMB_NVEC{1'b0}};
    end else begin
      if (pba_clr_valid) begin
        pba_reg[pba_clr_vec] <= 1'b0;
      end
      if (pba_set_valid) begin
        pba_reg[pba_set_vec] <= 1'b1;
      end
    end
  end

  // Drive read results
  wire [ENTRY_W-1:0] msg_entry = msg_written_reg ? ram_rd_data : {ENTRY_W{1'b0}};
  wire [ENTRY_W-1:0] host_entry = tr_written_reg ? ram_rd_data : {ENTRY_W{1'b0}};

  assign msix_rd_addr = msg_entry[63:0];
  assign msix_rd_data = msg_entry[95:64];
  assign tr_data      = (tr_word_reg == WORD_ADDR_HI) ? host_entry[63:32] :
                        (tr_word_reg == WORD_ADDR_LO) ? host_entry[31:0] : host_entry[95:64];
  assign msix_mask = mask_reg;
  assign msix_pba = pba_reg;

endmodule
