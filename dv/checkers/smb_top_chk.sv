// smb_top reset and back-end assertions

`include "smb_defs.vh"

module smb_top_chk (
    input wire clk,
    input wire rst_n,

    input wire s_axi_awvalid,
    input wire s_axi_arvalid,
    input wire s_axi_awready,
    input wire s_axi_wready,
    input wire s_axi_bvalid,
    input wire s_axi_arready,
    input wire s_axi_rvalid,

    input wire m_axi_bvalid,
    input wire m_axi_rvalid,
    input wire m_axi_awvalid,
    input wire m_axi_wvalid,
    input wire m_axi_bready,
    input wire m_axi_arvalid,
    input wire m_axi_rready,

    input wire                    s_apb_psel,
    input wire                    s_apb_penable,
    input wire                    s_apb_pwrite,
    input wire [`SMB_PADDR_W-1:0] s_apb_paddr,
    input wire [`SMB_PDATA_W-1:0] s_apb_pwdata,
    input wire                    s_apb_pready,

    input wire                   m_desc_valid,
    input wire                   m_desc_ready,
    input wire [`SMB_DESC_W-1:0] m_desc_data,
    input wire                   s_cpl_valid,
    input wire                   s_cpl_ready,
    input wire [ `SMB_CPL_W-1:0] s_cpl_data,

    input wire m_dram_awvalid,
    input wire m_dram_wvalid,
    input wire m_dram_bready,
    input wire m_dram_arvalid,
    input wire m_dram_rready,

    // Internal signals, connected by name through the bind
    input wire                 h2dq_valid,
    input wire                 h2dq_ready,
    input wire [`SMB_XF_W-1:0] h2dq_xfer
);

  // Hold rst_n from the falling edge, so that the disable reads the reset of the coming
  // rising edge alike before and after that edge, in either simulator. It starts low to
  // disable the first rising edge too. The benches change rst_n only at a rising edge.
  logic rst_n_sampled;

  initial begin
    rst_n_sampled = 1'b0;
    forever @(negedge clk) rst_n_sampled <= rst_n;
  end

  localparam int GROUP_MAX = 5;
  localparam string SAxiNames[GROUP_MAX] = '{
      "s_axi_awready",
      "s_axi_wready",
      "s_axi_bvalid",
      "s_axi_arready",
      "s_axi_rvalid"
  };
  localparam string MAxiNames[GROUP_MAX] = '{
      "m_axi_awvalid",
      "m_axi_wvalid",
      "m_axi_bready",
      "m_axi_arvalid",
      "m_axi_rready"
  };
  localparam string ApbNames[GROUP_MAX] = '{"s_apb_pready", "", "", "", ""};
  localparam string BackEndNames[GROUP_MAX] = '{"m_desc_valid", "s_cpl_ready", "", "", ""};
  localparam string DramNames[GROUP_MAX] = '{
      "m_dram_awvalid",
      "m_dram_wvalid",
      "m_dram_bready",
      "m_dram_arvalid",
      "m_dram_rready"
  };

  // Gather each group, first port in bit 0
  wire [GROUP_MAX-1:0] s_axi_handshakes = {
    s_axi_rvalid, s_axi_arready, s_axi_bvalid, s_axi_wready, s_axi_awready
  };
  wire [GROUP_MAX-1:0] m_axi_handshakes = {
    m_axi_rready, m_axi_arvalid, m_axi_bready, m_axi_wvalid, m_axi_awvalid
  };
  wire [GROUP_MAX-1:0] apb_handshakes = {4'b0000, s_apb_pready};
  wire [GROUP_MAX-1:0] back_end_handshakes = {3'b000, s_cpl_ready, m_desc_valid};
  wire [GROUP_MAX-1:0] dram_handshakes = {
    m_dram_rready, m_dram_arvalid, m_dram_bready, m_dram_wvalid, m_dram_awvalid
  };

  // A port is low in reset, from the first edge of the simulation on
  function automatic bit quiet(input logic [GROUP_MAX-1:0] values);
    for (int i = 0; i < GROUP_MAX; i++) begin
      if (values[i] !== 1'b0) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Name the ports of a group that are not low
  function automatic string not_low(input logic [GROUP_MAX-1:0] values,
                                    input string names[GROUP_MAX]);
    string text = "";
    for (int i = 0; i < GROUP_MAX; i++) begin
      if (names[i] != "" && values[i] !== 1'b0) begin
        text = {text, (text == "") ? "" : ", ", names[i], $sformatf(" = %b", values[i])};
      end
    end
    return text;
  endfunction

  // The first edge of every reset counts, so a registered valid or ready must be
  // gated by rst_n itself
  a_reset_s_axi :
  assert property (@(posedge clk) !rst_n |-> quiet(s_axi_handshakes))
  else $error("reset: %s while rst_n is low", not_low($sampled(s_axi_handshakes), SAxiNames));

  a_reset_m_axi :
  assert property (@(posedge clk) !rst_n |-> quiet(m_axi_handshakes))
  else $error("reset: %s while rst_n is low", not_low($sampled(m_axi_handshakes), MAxiNames));

  a_reset_apb :
  assert property (@(posedge clk) !rst_n |-> quiet(apb_handshakes))
  else $error("reset: %s while rst_n is low", not_low($sampled(apb_handshakes), ApbNames));

  a_reset_back_end :
  assert property (@(posedge clk) !rst_n |-> quiet(back_end_handshakes))
  else $error("reset: %s while rst_n is low", not_low($sampled(back_end_handshakes), BackEndNames));

  a_reset_dram :
  assert property (@(posedge clk) !rst_n |-> quiet(dram_handshakes))
  else $error("reset: %s while rst_n is low", not_low($sampled(dram_handshakes), DramNames));

  // Zone Append and Zone Management Send rules of the back end
  localparam int TagCount = 1 << `SMB_TAG_W;
  localparam int NsCount = 16;
  localparam logic [`SMB_PADDR_W-1:0] NsTableBase = 'h0400;
  localparam logic [`SMB_PADDR_W-1:0] NsTableEnd = 'h0400 + 16 * NsCount;
  localparam int ZoneWordOffset = 12;
  localparam int ZdesLsb = 16;

  wire desc_taken = m_desc_valid && m_desc_ready;
  wire cpl_taken = s_cpl_valid && s_cpl_ready;
  wire [3:0] desc_type = m_desc_data[`SMB_DESC_TYPE];
  wire [`SMB_TAG_W-1:0] desc_tag = m_desc_data[`SMB_DESC_TAG];
  wire [`SMB_DESC_W-1:0] desc_word = m_desc_data;
  wire [7:0] desc_opc = m_desc_data[`SMB_DESC_OPC];
  wire [3:0] desc_nsidx = m_desc_data[`SMB_DESC_NSID];
  wire [14:0] desc_zdw = m_desc_data[`SMB_DESC_ZDW];
  wire [16:0] desc_zcdw13 = m_desc_data[`SMB_DESC_ZCDW13];
  wire [7:0] desc_action = desc_zcdw13[7:0];
  wire desc_select_all = desc_zcdw13[8];
  wire [`SMB_TAG_W-1:0] cpl_tag = s_cpl_data[`SMB_CPL_TAG];
  wire cpl_quiesce = s_cpl_data[`SMB_CPL_QUIESCE];
  wire cpl_success = s_cpl_data[`SMB_CPL_STATUS] == `SMB_ST_SUCCESS;

  wire cmd_taken = desc_taken && desc_type == `SMB_DT_CMD;
  wire send_taken = cmd_taken && desc_opc == `SMB_OPC_ZONE_SEND;
  wire receive_taken = cmd_taken && desc_opc == `SMB_OPC_ZONE_RECV;
  wire extension_taken = send_taken && desc_action == `SMB_ZSA_SET_ZDE;

  // Note per tag an open Zone Append or Send, whether the Send moves data, and the
  // tag's data-done and abort-tag
  logic [TagCount-1:0] append_open;
  logic [TagCount-1:0] send_open;
  logic [TagCount-1:0] send_extension;
  logic [TagCount-1:0] tag_data_done;
  logic [TagCount-1:0] tag_abort;

  // A quiesce completion ends every open tag, and a new command descriptor restarts its tag
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      append_open    <= '0;
      send_open      <= '0;
      send_extension <= '0;
      tag_data_done  <= '0;
      tag_abort      <= '0;
    end else begin
      if (cpl_taken && cpl_quiesce) begin
        append_open <= '0;
        send_open   <= '0;
      end else if (cpl_taken) begin
        append_open[cpl_tag] <= 1'b0;
        send_open[cpl_tag]   <= 1'b0;
      end
      if (cmd_taken) begin
        append_open[desc_tag]    <= desc_opc == `SMB_OPC_ZONE_APPEND;
        send_open[desc_tag]      <= desc_opc == `SMB_OPC_ZONE_SEND;
        send_extension[desc_tag] <= extension_taken;
        tag_data_done[desc_tag]  <= 1'b0;
        tag_abort[desc_tag]      <= 1'b0;
      end
      if (desc_taken && desc_type == `SMB_DT_DATA_DONE) tag_data_done[desc_tag] <= 1'b1;
      if (desc_taken && desc_type == `SMB_DT_ABORT_TAG) tag_abort[desc_tag] <= 1'b1;
    end
  end

  wire cpl_of_tag = cpl_taken && !cpl_quiesce;
  wire append_placed = cpl_of_tag && cpl_success && append_open[cpl_tag];
  wire send_placed = cpl_of_tag && cpl_success && send_open[cpl_tag];

  // A data-done taken in the cycle of the completion is too late, since the back end
  // chose to complete before it saw that descriptor
  a_append_cpl_after_data_done :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      append_placed |-> tag_data_done[cpl_tag])
  else $error("back end: append tag %0d succeeded before its data-done", $sampled(cpl_tag));

  a_append_not_placed_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) append_placed |-> !tag_abort[cpl_tag])
  else $error("back end: append tag %0d succeeded after its abort-tag", $sampled(cpl_tag));

  c_append_placed :
  cover property (@(posedge clk) disable iff (!rst_n_sampled) append_placed);

  c_append_failed :
  cover property (@(posedge clk) disable iff (!rst_n_sampled)
      cpl_of_tag && !cpl_success && append_open[cpl_tag]);

  // The back end must not carry out a Send it has been told to drop. The abort-SQ rule
  // needs the SQ of each tag, which no descriptor carries, so the testbench checks it.
  a_send_cpl_after_data_done :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      send_placed && send_extension[cpl_tag] |-> tag_data_done[cpl_tag])
  else $error("back end: extension tag %0d succeeded before its data-done", $sampled(cpl_tag));

  a_send_not_placed_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) send_placed |-> !tag_abort[cpl_tag])
  else $error("back end: Send tag %0d succeeded after its abort-tag", $sampled(cpl_tag));

  c_send_placed :
  cover property (@(posedge clk) disable iff (!rst_n_sampled) send_placed);

  c_extension_placed :
  cover property (@(posedge clk) disable iff (!rst_n_sampled) send_placed && send_extension[cpl_tag]);

  c_send_failed :
  cover property (@(posedge clk) disable iff (!rst_n_sampled)
      cpl_of_tag && !cpl_success && send_open[cpl_tag]);

  c_send_cpl_after_abort_tag :
  cover property (@(posedge clk) disable iff (!rst_n_sampled)
      cpl_of_tag && send_open[cpl_tag] && tag_abort[cpl_tag]);

  c_abort_sq_with_send_open :
  cover property (@(posedge clk) disable iff (!rst_n_sampled)
      desc_taken && desc_type == `SMB_DT_ABORT_SQ && send_open != '0);

  // Note the commands that move host data and whose descriptor the back end has taken
  wire host_data_taken = cmd_taken && (desc_opc == `SMB_OPC_WRITE ||
      desc_opc == `SMB_OPC_ZONE_APPEND || extension_taken);
  wire intake = h2dq_valid && h2dq_ready && !h2dq_xfer[`SMB_XF_MOVE];
  wire [`SMB_TAG_W-1:0] intake_tag = h2dq_xfer[`SMB_XF_TAG];
  logic [TagCount-1:0] tag_handed_over;

  always_ff @(posedge clk) begin
    if (!rst_n || (cpl_taken && cpl_quiesce)) begin
      tag_handed_over <= '0;
    end else begin
      if (intake) tag_handed_over[intake_tag] <= 1'b0;
      if (cmd_taken) tag_handed_over[desc_tag] <= host_data_taken;
    end
  end

  // A Write, a Zone Append or a Set Zone Descriptor Extension enters a host-to-device stream
  // only after the back end has taken its command descriptor, and once
  a_intake_after_handshake :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) intake |-> tag_handed_over[intake_tag])
  else $error("stream intake of tag %0d before its descriptor was taken", $sampled(intake_tag));

  c_intake_after_held_handshake :
  cover property (@(posedge clk) disable iff (!rst_n_sampled) host_data_taken && $past(
      m_desc_valid && !m_desc_ready
  ));

  // Shadow the ZDES field of each namespace's zone word as firmware writes it
  wire apb_write = s_apb_psel && s_apb_penable && s_apb_pready && s_apb_pwrite;
  wire [`SMB_PADDR_W-1:0] ns_offset = s_apb_paddr - NsTableBase;
  wire zone_word_write = apb_write && s_apb_paddr >= NsTableBase && s_apb_paddr < NsTableEnd &&
      ns_offset[3:0] == 4'(ZoneWordOffset);
  logic [7:0] zdes[NsCount];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int n = 0; n < NsCount; n++) zdes[n] <= 8'd0;
    end else if (zone_word_write) begin
      zdes[ns_offset[7:4]] <= s_apb_pwdata[ZdesLsb+:8];
    end
  end

  wire [ 7:0] desc_zdes = zdes[desc_nsidx];
  wire [14:0] extension_dwords = 15'({desc_zdes, 4'd0} - 12'd1);

  // Every command descriptor fills the port's 128 bits, whatever its opcode
  a_cmd_desc_known :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) cmd_taken |-> !$isunknown(desc_word))
  else $error("descriptor: unknown bits in command descriptor %h", $sampled(desc_word));

  // A Zone Management descriptor carries its length and Command Dword 13 in bits 127:96
  // in place of the metadata and PI fields, with FUA and bit 31 clear
  a_zm_desc_fixed_bits :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      send_taken || receive_taken |-> !m_desc_data[`SMB_DESC_FUA] && !m_desc_data[31])
  else $error("descriptor: FUA or bit 31 set in %h", $sampled(desc_word));

  a_send_desc_action :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      send_taken |-> desc_action inside {`SMB_ZSA_CLOSE, `SMB_ZSA_FINISH, `SMB_ZSA_OPEN, `SMB_ZSA_RESET,
                                         `SMB_ZSA_OFFLINE, `SMB_ZSA_SET_ZDE} &&
      !(desc_action == `SMB_ZSA_SET_ZDE && (desc_select_all || desc_zdes == 8'd0)))
  else $error("descriptor: Send %h admitted, ZDES %0d", $sampled(desc_word), $sampled(desc_zdes));

  a_send_desc_length :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      send_taken |-> desc_zdw == (extension_taken ? extension_dwords : 15'd0))
  else $error("descriptor: Send %h length, ZDES %0d", $sampled(desc_word), $sampled(desc_zdes));

  a_receive_desc_action :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      receive_taken |-> desc_action == `SMB_ZRA_REPORT ||
      (desc_action == `SMB_ZRA_EXT_REPORT && desc_zdes != 8'd0))
  else $error("descriptor: Receive %h, ZDES %0d", $sampled(desc_word), $sampled(desc_zdes));

  c_extension_desc :
  cover property (@(posedge clk) disable iff (!rst_n_sampled) extension_taken);

  c_receive_desc :
  cover property (@(posedge clk) disable iff (!rst_n_sampled) receive_taken);

  // Count both edges of a reset
  wire traffic = m_axi_awvalid || m_axi_wvalid || m_axi_arvalid || m_axi_rvalid || m_axi_bvalid ||
      m_dram_awvalid || m_dram_wvalid || m_dram_arvalid;
  wire access = s_axi_awvalid || s_axi_arvalid || s_apb_psel;

  // Keep the reset and the traffic of the edge before
  logic rst_n_before;
  logic traffic_before;

  always @(posedge clk) begin
    rst_n_before   <= rst_n;
    traffic_before <= traffic;
  end

  // Count the last rising edge before a reset from the falling edge after it, the first
  // point where rst_n is seen low while rst_n_sampled still holds that edge's reset.
  // The checks of every checker run at that rising edge.
  c_reset_entry_busy :
  cover property (@(negedge clk) rst_n_sampled && !rst_n && traffic_before);

  c_reset_exit_access :
  cover property (@(posedge clk) disable iff (!rst_n_sampled) !rst_n_before && access);

endmodule

bind smb_top smb_top_chk u_top_chk (.*);
