// Copy control and limits

`include "smb_defs.vh"

module smb_regs_copy (
    input wire clk,
    input wire rst_n,

    // Firmware access
    input  wire                    write_done,
    input  wire [`SMB_PADDR_W-1:0] apb_word,
    input  wire [            31:0] wdata,
    output reg  [            31:0] read_value,

    // Namespace formats, of which only the LBA size is used
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`SMB_NNS*`SMB_NS_W-1:0] ns_table,
    /* verilator lint_on UNUSEDSIGNAL */

    // Settings
    output wire [                    2:0] copy_ctrl,
    output wire [`SMB_NNS*`SMB_CPT_W-1:0] copy_table
);

  localparam CTRL_W = 3;
  localparam MSSRL_W = 16;
  localparam MSRC_W = 8;
  localparam MCL_W = `SMB_MCL_W;
  localparam MSRC_LSB = 16;
  localparam [MCL_W-1:0] MCL_MAX = 9'd256;
  localparam [MCL_W-1:0] MCL_MAX_4K = 9'd32;

  wire copy_hit = ({apb_word[15:7], 7'd0} == `SMB_APB_COPY_BASE);
  wire [`SMB_NSIDX_W-1:0] copy_index = apb_word[6:3];
  wire limit_word = apb_word[2];

  // Keep 256 for any larger MCL write
  wire mcl_over = (wdata > {23'd0, MCL_MAX});
  wire [MCL_W-1:0] mcl_kept = mcl_over ? MCL_MAX : wdata[MCL_W-1:0];

  // Hold COPY_CTRL and the table
  reg [CTRL_W-1:0] ctrl_reg;
  reg [MSSRL_W-1:0] mssrl_reg[0:`SMB_NNS-1];
  reg [MSRC_W-1:0] msrc_reg[0:`SMB_NNS-1];
  reg [MCL_W-1:0] mcl_reg[0:`SMB_NNS-1];
  integer n;

  always @(posedge clk) begin
    if (!rst_n) begin
      ctrl_reg <= {CTRL_W{1'b0}};
      for (n = 0; n < `SMB_NNS; n = n + 1) begin
        mssrl_reg[n] <= {MSSRL_W{1'b0}};
        msrc_reg[n]  <= {MSRC_W{1'b0}};
        mcl_reg[n]   <= {MCL_W{1'b0}};
      end
    end else if (write_done) begin
      if (apb_word == `SMB_APB_COPY_CTRL) begin
        ctrl_reg <= wdata[CTRL_W-1:0];
      end
      if (copy_hit && !limit_word) begin
        mssrl_reg[copy_index] <= wdata[MSSRL_W-1:0];
        msrc_reg[copy_index]  <= wdata[MSRC_LSB+:MSRC_W];
      end
      if (copy_hit && limit_word) begin
        mcl_reg[copy_index] <= mcl_kept;
      end
    end
  end

  // Cut MCL to one data slot of sectors, 32 of 4 KiB
  reg [MCL_W-1:0] mcl_used[0:`SMB_NNS-1];

  always @(*) begin
    for (n = 0; n < `SMB_NNS; n = n + 1) begin
      mcl_used[n] = mcl_reg[n];
      if (ns_table[n*`SMB_NS_W+`SMB_NS_LBA4K] && (mcl_reg[n] > MCL_MAX_4K)) begin
        mcl_used[n] = MCL_MAX_4K;
      end
    end
  end

  // Flatten the table
  genvar g;
  generate
    for (g = 0; g < `SMB_NNS; g = g + 1) begin : g_copy
      wire [`SMB_CPT_W-1:0] entry;

      assign entry[`SMB_CPT_MSSRL] = mssrl_reg[g];
      assign entry[`SMB_CPT_MSRC] = msrc_reg[g];
      assign entry[`SMB_CPT_MCL] = mcl_used[g];
      assign copy_table[g*`SMB_CPT_W+:`SMB_CPT_W] = entry;
    end
  endgenerate

  assign copy_ctrl = ctrl_reg;

  // Read back
  always @(*) begin
    read_value = 32'd0;
    if (copy_hit) begin
      if (limit_word) begin
        read_value[MCL_W-1:0] = mcl_used[copy_index];
      end else begin
        read_value[MSSRL_W-1:0] = mssrl_reg[copy_index];
        read_value[MSRC_LSB+:MSRC_W] = msrc_reg[copy_index];
      end
    end else if (apb_word == `SMB_APB_COPY_CTRL) begin
      read_value[CTRL_W-1:0] = ctrl_reg;
    end
  end

endmodule
