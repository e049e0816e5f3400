// Firmware admin mailbox

`include "smb_defs.vh"

module smb_regs_mbx (
    input wire clk,
    input wire rst_n,

    // Quiesce
    input wire qsc_start,
    input wire quiescing,

    // Admission
    input wire                  mbx_valid,
    input wire [`SMB_TAG_W-1:0] mbx_tag,
    input wire [`SMB_SQE_W-1:0] mbx_sqe,

    // Firmware access
    input  wire                      pop_write,
    input  wire [               3:0] word_select,
    output wire                      live,
    output wire [`SMB_MBX_CNT_W-1:0] count,
    output wire [`SMB_MBX_CNT_W-1:0] drop_count,
    output wire [    `SMB_TAG_W-1:0] head_tag,
    output wire [              31:0] head_word,

    // Pop report
    output wire                  mbx_pop_valid,
    output wire [`SMB_TAG_W-1:0] mbx_pop_tag
);

  localparam MBX_W = `SMB_TAG_W + `SMB_SQE_W;
  localparam MBX_PTR_W = `SMB_MBX_CNT_W - 1;

  reg  [  MBX_PTR_W:0] mbx_count_reg;
  wire                 mbx_live = (mbx_count_reg != {(MBX_PTR_W + 1) {1'b0}});

  // Queue admin commands for firmware. An entry is counted one cycle after its
  // RAM write, so the head read has caught up. The tag unit sees the quiesce a cycle
  // late, so an admin command can still arrive after it starts. Such a command is
  // dropped and counted with those the quiesce removed.
  reg  [MBX_PTR_W-1:0] mbx_wr_ptr_reg;
  reg  [MBX_PTR_W-1:0] mbx_rd_ptr_reg;
  reg                  mbx_push_reg;
  wire                 mbx_push = rst_n && mbx_valid && !quiescing;
  wire                 mbx_pop = pop_write && mbx_live && !quiescing;
  wire [MBX_PTR_W-1:0] mbx_rd_ptr_next = mbx_rd_ptr_reg + {{(MBX_PTR_W - 1) {1'b0}}, mbx_pop};
  wire [    MBX_W-1:0] mbx_head;

  smb_ram_1r1w #(
      .DEPTH (`SMB_MBX_DEPTH),
      .WIDTH (MBX_W),
      .ADDR_W(MBX_PTR_W)
  ) u_mailbox (
      .clk    (clk),
      .wr_en  (mbx_push),
      .wr_addr(mbx_wr_ptr_reg),
      .wr_data({mbx_tag, mbx_sqe}),
      .rd_en  (1'b1),
      .rd_addr(mbx_rd_ptr_next),
      .rd_data(mbx_head)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      mbx_wr_ptr_reg <= {MBX_PTR_W{1'b0}};
      mbx_rd_ptr_reg <= {MBX_PTR_W{1'b0}};
      mbx_count_reg  <= {(MBX_PTR_W + 1) {1'b0}};
      mbx_push_reg   <= 1'b0;
    end else if (qsc_start) begin
      // Empty the mailbox, admission takes no entry during a quiesce
      mbx_push_reg   <= 1'b0;
      mbx_rd_ptr_reg <= mbx_wr_ptr_reg;
      mbx_count_reg  <= {(MBX_PTR_W + 1) {1'b0}};
    end else begin
      mbx_push_reg   <= mbx_push;
      mbx_rd_ptr_reg <= mbx_rd_ptr_next;
      if (mbx_push) begin
        mbx_wr_ptr_reg <= mbx_wr_ptr_reg + 1'b1;
      end
      mbx_count_reg <= mbx_count_reg + {{MBX_PTR_W{1'b0}}, mbx_push_reg} -
                       {{MBX_PTR_W{1'b0}}, mbx_pop};
    end
  end

  wire [`SMB_TAG_W-1:0] mbx_head_tag = mbx_live ? mbx_head[MBX_W-1:`SMB_SQE_W] : {`SMB_TAG_W{1'b0}};

  // Report the pop a cycle late, from registers
  reg mbx_pop_valid_reg;
  reg [`SMB_TAG_W-1:0] mbx_pop_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      mbx_pop_valid_reg <= 1'b0;
      mbx_pop_tag_reg   <= {`SMB_TAG_W{1'b0}};
    end else begin
      mbx_pop_valid_reg <= mbx_pop;
      if (mbx_pop) begin
        mbx_pop_tag_reg <= mbx_head_tag;
      end
    end
  end

  assign live = mbx_live;
  assign count = mbx_count_reg;
  assign drop_count    = mbx_count_reg + {{MBX_PTR_W{1'b0}}, mbx_push_reg} +
      {{MBX_PTR_W{1'b0}}, mbx_valid};
  assign head_tag = mbx_head_tag;
  assign head_word = mbx_live ? mbx_head[{1'b0, word_select, 5'd0}+:32] : 32'd0;
  assign mbx_pop_valid = mbx_pop_valid_reg;
  assign mbx_pop_tag = mbx_pop_tag_reg;

endmodule
