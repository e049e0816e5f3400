// smb_hif assertions

`include "smb_defs.vh"

module smb_hif_chk (
    input wire clk,
    input wire rst_n,
    input wire qsc_stop,

    // Settings
    input wire        cfg_bus_master_en,
    input wire [15:0] pace_depth,

    // Read client: SQE fetch
    input wire                    f_ar_valid,
    input wire                    f_ar_ready,
    input wire [  `SMB_MID_W-1:0] f_ar_id,
    input wire [`SMB_HADDR_W-1:0] f_ar_addr,
    input wire [  `SMB_LEN_W-1:0] f_ar_len,
    input wire                    f_ar_urgent,
    input wire                    f_r_valid,

    // Read client: list reads
    input wire                    l_ar_valid,
    input wire                    l_ar_ready,
    input wire [  `SMB_MID_W-1:0] l_ar_id,
    input wire [`SMB_HADDR_W-1:0] l_ar_addr,
    input wire [  `SMB_LEN_W-1:0] l_ar_len,
    input wire                    l_r_valid,

    // Read client: host-to-device streams
    input wire                    h_ar_valid,
    input wire                    h_ar_ready,
    input wire [  `SMB_MID_W-1:0] h_ar_id,
    input wire [`SMB_HADDR_W-1:0] h_ar_addr,
    input wire [  `SMB_LEN_W-1:0] h_ar_len,
    input wire                    h_r_valid,

    // Read client: Copy range entries
    input wire                    k_ar_valid,
    input wire                    k_ar_ready,
    input wire [  `SMB_MID_W-1:0] k_ar_id,
    input wire [`SMB_HADDR_W-1:0] k_ar_addr,
    input wire [  `SMB_LEN_W-1:0] k_ar_len,
    input wire                    k_r_valid,

    // Read data shared by the read clients
    input wire [ `SMB_MID_W-1:0] r_id,
    input wire [`SMB_DATA_W-1:0] r_data,
    input wire                   r_last,
    input wire [            1:0] r_resp,
    input wire                   r_poison,

    // Write client: device-to-host data
    input wire                    d_aw_valid,
    input wire                    d_aw_ready,
    input wire [  `SMB_MID_W-1:0] d_aw_id,
    input wire [`SMB_HADDR_W-1:0] d_aw_addr,
    input wire [  `SMB_LEN_W-1:0] d_aw_len,
    input wire                    d_w_valid,
    input wire                    d_w_ready,
    input wire [ `SMB_DATA_W-1:0] d_w_data,
    input wire [ `SMB_STRB_W-1:0] d_w_strb,
    input wire                    d_w_last,
    input wire                    d_b_valid,

    // Write client: CQEs and MSI-X messages
    input wire                    c_aw_valid,
    input wire                    c_aw_ready,
    input wire [  `SMB_MID_W-1:0] c_aw_id,
    input wire [`SMB_HADDR_W-1:0] c_aw_addr,
    input wire [  `SMB_LEN_W-1:0] c_aw_len,
    input wire                    c_w_valid,
    input wire                    c_w_ready,
    input wire [ `SMB_DATA_W-1:0] c_w_data,
    input wire [ `SMB_STRB_W-1:0] c_w_strb,
    input wire                    c_w_last,
    input wire                    c_b_valid,

    // Write responses shared by the write clients
    input wire [`SMB_MID_W-1:0] b_id,
    input wire [           1:0] b_resp,

    // Host port
    input wire [  `SMB_MID_W-1:0] m_axi_awid,
    input wire [`SMB_HADDR_W-1:0] m_axi_awaddr,
    input wire [  `SMB_LEN_W-1:0] m_axi_awlen,
    input wire [             2:0] m_axi_awsize,
    input wire [             1:0] m_axi_awburst,
    input wire                    m_axi_awvalid,
    input wire                    m_axi_awready,
    input wire [ `SMB_DATA_W-1:0] m_axi_wdata,
    input wire [ `SMB_STRB_W-1:0] m_axi_wstrb,
    input wire                    m_axi_wlast,
    input wire                    m_axi_wvalid,
    input wire                    m_axi_wready,
    input wire [  `SMB_MID_W-1:0] m_axi_bid,
    input wire [             1:0] m_axi_bresp,
    input wire                    m_axi_bvalid,
    input wire                    m_axi_bready,
    input wire [  `SMB_MID_W-1:0] m_axi_arid,
    input wire [`SMB_HADDR_W-1:0] m_axi_araddr,
    input wire [  `SMB_LEN_W-1:0] m_axi_arlen,
    input wire [             2:0] m_axi_arsize,
    input wire [             1:0] m_axi_arburst,
    input wire                    m_axi_arvalid,
    input wire                    m_axi_arready,
    input wire [  `SMB_MID_W-1:0] m_axi_rid,
    input wire [ `SMB_DATA_W-1:0] m_axi_rdata,
    input wire [             1:0] m_axi_rresp,
    input wire                    m_axi_rlast,
    input wire                    m_axi_ruser,
    input wire                    m_axi_rvalid,
    input wire                    m_axi_rready,

    // Buffer-DRAM clients
    input wire                    h2d_dram_awvalid,
    input wire                    h2d_dram_awready,
    input wire [  `SMB_DID_W-1:0] h2d_dram_awid,
    input wire [`SMB_DADDR_W-1:0] h2d_dram_awaddr,
    input wire [  `SMB_LEN_W-1:0] h2d_dram_awlen,
    input wire                    h2d_dram_wvalid,
    input wire                    h2d_dram_wready,
    input wire [ `SMB_DATA_W-1:0] h2d_dram_wdata,
    input wire [ `SMB_STRB_W-1:0] h2d_dram_wstrb,
    input wire                    h2d_dram_wlast,
    input wire                    h2d_dram_bvalid,
    input wire                    d2h_dram_arvalid,
    input wire                    d2h_dram_arready,
    input wire [  `SMB_DID_W-1:0] d2h_dram_arid,
    input wire [`SMB_DADDR_W-1:0] d2h_dram_araddr,
    input wire [  `SMB_LEN_W-1:0] d2h_dram_arlen,
    input wire                    d2h_dram_rvalid,
    input wire                    cp_dram_arvalid,
    input wire                    cp_dram_arready,
    input wire [  `SMB_DID_W-1:0] cp_dram_arid,
    input wire [`SMB_DADDR_W-1:0] cp_dram_araddr,
    input wire [  `SMB_LEN_W-1:0] cp_dram_arlen,
    input wire                    cp_dram_rvalid,
    input wire                    cp_dram_awvalid,
    input wire                    cp_dram_awready,
    input wire [  `SMB_DID_W-1:0] cp_dram_awid,
    input wire [`SMB_DADDR_W-1:0] cp_dram_awaddr,
    input wire [  `SMB_LEN_W-1:0] cp_dram_awlen,
    input wire                    cp_dram_wvalid,
    input wire                    cp_dram_wready,
    input wire [ `SMB_DATA_W-1:0] cp_dram_wdata,
    input wire [ `SMB_STRB_W-1:0] cp_dram_wstrb,
    input wire                    cp_dram_wlast,
    input wire                    cp_dram_bvalid,

    // Buffer DRAM
    input wire [  `SMB_DID_W-1:0] m_dram_awid,
    input wire [`SMB_DADDR_W-1:0] m_dram_awaddr,
    input wire [  `SMB_LEN_W-1:0] m_dram_awlen,
    input wire [             2:0] m_dram_awsize,
    input wire [             1:0] m_dram_awburst,
    input wire                    m_dram_awvalid,
    input wire                    m_dram_awready,
    input wire [ `SMB_DATA_W-1:0] m_dram_wdata,
    input wire [ `SMB_STRB_W-1:0] m_dram_wstrb,
    input wire                    m_dram_wlast,
    input wire                    m_dram_wvalid,
    input wire                    m_dram_wready,
    input wire [  `SMB_DID_W-1:0] m_dram_bid,
    input wire                    m_dram_bvalid,
    input wire                    m_dram_bready,
    input wire [  `SMB_DID_W-1:0] m_dram_arid,
    input wire [`SMB_DADDR_W-1:0] m_dram_araddr,
    input wire [  `SMB_LEN_W-1:0] m_dram_arlen,
    input wire [             2:0] m_dram_arsize,
    input wire [             1:0] m_dram_arburst,
    input wire                    m_dram_arvalid,
    input wire                    m_dram_arready,
    input wire [  `SMB_DID_W-1:0] m_dram_rid,
    input wire                    m_dram_rvalid,
    input wire                    m_dram_rready,

    // Internal signals, connected by name through the bind
    input wire owner_in_ready,

    // Status
    input wire idle
);

  // Hold rst_n from the falling edge, so that the disable reads the reset of the coming
  // rising edge alike before and after that edge, in either simulator. It starts low to
  // disable the first rising edge too. The benches change rst_n only at a rising edge.
  logic rst_n_sampled;

  initial begin
    rst_n_sampled = 1'b0;
    forever @(negedge clk) rst_n_sampled <= rst_n;
  end

  // Valid held until ready, payload stable
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
    m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid &&
      $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen}
  ));

  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
    m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid &&
      $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen}
  ));

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
    m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid &&
      $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ));

  a_fixed_shape :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
    (m_axi_arvalid |-> m_axi_arsize == 3'd6 && m_axi_arburst == 2'b01));

  // No address starts after the cycle in which bus mastering falls
  a_bme_ar :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
    m_axi_arvalid && !cfg_bus_master_en && !$past(
      cfg_bus_master_en
  ) |-> $past(
      m_axi_arvalid && !m_axi_arready
  ));

  a_bme_aw :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
    m_axi_awvalid && !cfg_bus_master_en && !$past(
      cfg_bus_master_en
  ) |-> $past(
      m_axi_awvalid && !m_axi_awready
  ));

  // A read grant is registered, so it follows bus mastering a cycle late
  a_bme_grant :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
    !cfg_bus_master_en |-> !d_aw_ready && !c_aw_ready);
  a_bme_read_grant :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) !cfg_bus_master_en && !$past(
      cfg_bus_master_en
  ) |-> !f_ar_ready && !l_ar_ready && !h_ar_ready && !k_ar_ready);

  // No write burst is granted while quiescing
  a_stop_aw :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) qsc_stop |-> !d_aw_ready && !c_aw_ready);

  // A CQE or message address is shown on m_axi in the cycle after it is taken if smb_cq
  // still holds its valid then, and is never shown otherwise
  a_cq_aw_direct :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      c_aw_valid && c_aw_ready |=> (m_axi_awvalid == c_aw_valid) && (!c_aw_valid || (
      m_axi_awid == $past(
      c_aw_id
  )) && (m_axi_awaddr == $past(
      c_aw_addr
  ))));

  // One grant a cycle, and an urgent fetch goes first
  a_one_ar :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) $onehot0(
      {f_ar_ready, l_ar_ready, h_ar_ready, k_ar_ready}
  ));

  a_one_aw :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) $onehot0({d_aw_ready, c_aw_ready}));

  a_urgent_first :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) f_ar_valid && f_ar_urgent && $past(
      f_ar_valid && f_ar_urgent && !f_ar_ready
  ) |-> !l_ar_ready && !h_ar_ready && !k_ar_ready);

  // A read grant comes from a register and goes to a held request
  a_ar_grant_held :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) f_ar_ready |-> $past(
      f_ar_valid
  ) && !$past(
      f_ar_ready
  ));
  a_ar_list_grant_held :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) l_ar_ready |-> $past(
      l_ar_valid
  ) && !$past(
      l_ar_ready
  ));
  a_ar_h2d_grant_held :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) h_ar_ready |-> $past(
      h_ar_valid
  ) && !$past(
      h_ar_ready
  ));
  a_ar_copy_grant_held :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) k_ar_ready |-> $past(
      k_ar_valid
  ) && !$past(
      k_ar_ready
  ));

  // Buffer-DRAM addresses held until taken, payload stable
  a_dram_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      m_dram_awvalid && !m_dram_awready |=> m_dram_awvalid && $stable(
      {m_dram_awid, m_dram_awaddr, m_dram_awlen, m_dram_awsize, m_dram_awburst}
  ));
  a_dram_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      m_dram_arvalid && !m_dram_arready |=> m_dram_arvalid && $stable(
      {m_dram_arid, m_dram_araddr, m_dram_arlen, m_dram_arsize, m_dram_arburst}
  ));
  a_dram_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      m_dram_wvalid && !m_dram_wready |=> m_dram_wvalid && $stable(
      {m_dram_wdata, m_dram_wstrb, m_dram_wlast}
  ));

  // Each DRAM address handshake is exactly one client's, with its payload
  wire h2d_aw_take = h2d_dram_awvalid && h2d_dram_awready;
  wire cp_aw_take = cp_dram_awvalid && cp_dram_awready;
  wire d2h_ar_take = d2h_dram_arvalid && d2h_dram_arready;
  wire cp_ar_take = cp_dram_arvalid && cp_dram_arready;

  a_dram_aw_client :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) $onehot0(
      {h2d_aw_take, cp_aw_take}
  ) && ((m_dram_awvalid && m_dram_awready) == (h2d_aw_take || cp_aw_take)));
  a_dram_aw_payload :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      (h2d_aw_take |-> {m_dram_awid, m_dram_awaddr, m_dram_awlen} ==
      {h2d_dram_awid, h2d_dram_awaddr, h2d_dram_awlen}) and
      (cp_aw_take |-> {m_dram_awid, m_dram_awaddr, m_dram_awlen} ==
      {cp_dram_awid, cp_dram_awaddr, cp_dram_awlen}));
  a_dram_ar_client :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) $onehot0(
      {d2h_ar_take, cp_ar_take}
  ) && ((m_dram_arvalid && m_dram_arready) == (d2h_ar_take || cp_ar_take)));
  a_dram_ar_payload :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      (d2h_ar_take |-> {m_dram_arid, m_dram_araddr, m_dram_arlen} ==
      {d2h_dram_arid, d2h_dram_araddr, d2h_dram_arlen}) and
      (cp_ar_take |-> {m_dram_arid, m_dram_araddr, m_dram_arlen} ==
      {cp_dram_arid, cp_dram_araddr, cp_dram_arlen}));
  a_dram_copy_shape :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      (cp_aw_take |-> m_dram_awsize == 3'd6 && m_dram_awburst == 2'b01) and
      (cp_ar_take |-> m_dram_arsize == 3'd6 && m_dram_arburst == 2'b01));

  // A lone host-to-device address is shown in the cycle it is offered
  a_dram_aw_direct :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      h2d_dram_awvalid && !cp_dram_awvalid && owner_in_ready && !$past(
      m_dram_awvalid && !m_dram_awready
  ) |-> m_dram_awvalid && (m_dram_awaddr == h2d_dram_awaddr));

  // Responses reach exactly the client of their ID
  a_dram_b_route :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      (h2d_dram_bvalid == (m_dram_bvalid && (m_dram_bid <= 4'd1))) &&
      (cp_dram_bvalid == (m_dram_bvalid && (m_dram_bid == `SMB_DID_COPY_WRITE))));
  a_dram_r_route :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      (d2h_dram_rvalid == (m_dram_rvalid && (m_dram_rid <= 4'd7))) &&
      (cp_dram_rvalid == (m_dram_rvalid && (m_dram_rid == `SMB_DID_COPY_READ))));
  a_dram_ready :
  assert property (@(posedge clk) (m_dram_bready == rst_n) && (m_dram_rready == rst_n));

  // Readies to the host
  a_r_ready :
  assert property (@(posedge clk) rst_n |-> m_axi_rready && m_axi_bready);

  always @(posedge clk) begin
    if (!rst_n) begin
      a_reset_ready :
      assert (!m_axi_rready && !m_axi_bready && !f_ar_ready && !l_ar_ready &&
                              !h_ar_ready && !k_ar_ready && !d_aw_ready && !c_aw_ready && !d_w_ready && !c_w_ready);
      a_reset_dram :
      assert (!m_dram_awvalid && !m_dram_wvalid && !m_dram_arvalid && !m_dram_bready &&
                              !m_dram_rready && !h2d_dram_awready && !cp_dram_awready &&
                              !h2d_dram_wready && !cp_dram_wready && !d2h_dram_arready &&
                              !cp_dram_arready && !h2d_dram_bvalid && !cp_dram_bvalid &&
                              !d2h_dram_rvalid && !cp_dram_rvalid);
    end
  end

  // Beats routed by ID one cycle later
  a_r_route :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      m_axi_rvalid |=> (f_r_valid == ($past(
      m_axi_rid
  ) < 5'd8)) && (h_r_valid == ($past(
      m_axi_rid
  ) >= 5'd8 && $past(
      m_axi_rid
  ) < 5'd16)) && (l_r_valid == ($past(
      m_axi_rid
  ) == `SMB_ID_LIST)) && (k_r_valid == ($past(
      m_axi_rid
  ) == `SMB_ID_COPY)) && (r_id == $past(
      m_axi_rid
  )) && (r_data == $past(
      m_axi_rdata
  )) && (r_last == $past(
      m_axi_rlast
  )) && (r_resp == $past(
      m_axi_rresp
  )) && (r_poison == $past(
      m_axi_ruser
  )));

  a_r_quiet :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
    !m_axi_rvalid |=> !f_r_valid && !h_r_valid && !l_r_valid && !k_r_valid);

  a_b_route :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      m_axi_bvalid |=> (d_b_valid == ($past(
      m_axi_bid
  ) >= 5'd16 && $past(
      m_axi_bid
  ) < 5'd20)) && (c_b_valid == ($past(
      m_axi_bid
  ) == `SMB_ID_CQ)) && (b_id == $past(
      m_axi_bid
  )) && (b_resp == $past(
      m_axi_bresp
  )));

  a_b_quiet :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      !m_axi_bvalid |=> !d_b_valid && !c_b_valid);

  // Pacing against a bucket model
  int balance;
  int charge;
  logic [15:0] depth_seen;
  int reads_out;
  int writes_out;
  int w_count;
  int aw_len_q[$];
  bit c_taken;
  bit dram_owner_q[$];
  bit aw_copy_due;
  bit aw_h2d_due;
  bit ar_copy_due;
  bit ar_d2h_due;

  always @(posedge clk) begin
    if (!rst_n) begin
      balance = int'(`SMB_PACE_DEPTH_RESET);
      depth_seen = `SMB_PACE_DEPTH_RESET;
      reads_out = 0;
      writes_out = 0;
      w_count = 0;
      aw_len_q.delete();
      c_taken = 0;
      dram_owner_q.delete();
      aw_copy_due = 0;
      aw_h2d_due  = 0;
      ar_copy_due = 0;
      ar_d2h_due  = 0;
    end else begin
      if (idle) begin
        a_idle_reads : assert (reads_out == 0);
        a_idle_writes : assert (writes_out == 0);
      end

      charge = 0;
      if (f_ar_valid && f_ar_ready) charge = int'(f_ar_len) + 1;
      if (l_ar_valid && l_ar_ready) charge = int'(l_ar_len) + 1;
      if (h_ar_valid && h_ar_ready) charge = int'(h_ar_len) + 1;
      if (k_ar_valid && k_ar_ready) charge = int'(k_ar_len) + 1;
      if (depth_seen != 0 && charge != 0 && !(f_ar_valid && f_ar_ready && f_ar_urgent)) begin
        a_paced : assert (balance >= charge || balance >= int'(depth_seen));
      end
      if (depth_seen == 0) begin
        balance = 0;
      end else begin
        balance = (balance >= int'(depth_seen)) ? int'(depth_seen) : balance + 1;
        balance = balance - charge;
      end
      depth_seen = pace_depth;

      // Idle only with nothing outstanding
      if (charge != 0) reads_out++;
      if (m_axi_rvalid && m_axi_rready && m_axi_rlast) reads_out--;
      // A CQ address counts once it is confirmed in the cycle after its take
      if ((d_aw_valid && d_aw_ready) || (c_taken && c_aw_valid)) begin
        writes_out++;
        aw_len_q.push_back((d_aw_valid && d_aw_ready) ? int'(d_aw_len) : int'(c_aw_len));
      end
      c_taken = c_aw_valid && c_aw_ready;
      if (m_axi_bvalid && m_axi_bready) writes_out--;
      a_no_read_underflow : assert (reads_out >= 0);
      a_no_write_underflow : assert (writes_out >= 0);

      // DRAM write beats follow the address order, each from the client of its burst
      // The payload is compared with ===, because a tuple beat leaves the bytes outside its
      // strobes unknown, and == would turn a beat passed unchanged into a failure.
      if (m_dram_wvalid) begin
        a_dram_w_has_aw : assert (dram_owner_q.size() > 0);
        if (dram_owner_q.size() > 0) begin
          if (dram_owner_q[0]) begin
            a_dram_w_copy :
            assert (cp_dram_wvalid && (cp_dram_wready == m_dram_wready) && !h2d_dram_wready &&
                    ({m_dram_wdata, m_dram_wstrb, m_dram_wlast} ===
                     {cp_dram_wdata, cp_dram_wstrb, cp_dram_wlast}));
          end else begin
            a_dram_w_h2d :
            assert (h2d_dram_wvalid && (h2d_dram_wready == m_dram_wready) && !cp_dram_wready &&
                    ({m_dram_wdata, m_dram_wstrb, m_dram_wlast} ===
                     {h2d_dram_wdata, h2d_dram_wstrb, h2d_dram_wlast}));
          end
          if (m_dram_wready && m_dram_wlast) void'(dram_owner_q.pop_front());
        end
      end else begin
        a_dram_w_quiet :
        assert (!(h2d_dram_wvalid && h2d_dram_wready) && !(cp_dram_wvalid && cp_dram_wready));
        if (dram_owner_q.size() > 0) begin
          a_dram_w_passed : assert (!(dram_owner_q[0] ? cp_dram_wvalid : h2d_dram_wvalid));
        end
      end
      if (h2d_aw_take) dram_owner_q.push_back(1'b0);
      if (cp_aw_take) dram_owner_q.push_back(1'b1);

      // Serve next a client that waited while the other was served
      // These are checked here rather than in properties with a goto repetition, because
      // the coverage run in Verilator fails such a property on a trace that meets it.
      if (m_dram_awvalid && m_dram_awready) begin
        if (aw_copy_due) begin
          a_dram_aw_turns : assert (cp_aw_take);
        end
        if (aw_h2d_due) begin
          a_dram_aw_turns_copy : assert (h2d_aw_take);
        end
        aw_copy_due = h2d_aw_take && cp_dram_awvalid;
        aw_h2d_due  = cp_aw_take && h2d_dram_awvalid;
      end
      if (m_dram_arvalid && m_dram_arready) begin
        if (ar_copy_due) begin
          a_dram_ar_turns : assert (cp_ar_take);
        end
        if (ar_d2h_due) begin
          a_dram_ar_turns_copy : assert (d2h_ar_take);
        end
        ar_copy_due = d2h_ar_take && cp_dram_arvalid;
        ar_d2h_due  = cp_ar_take && d2h_dram_arvalid;
      end

      // W beats per burst follow AWLEN
      if (m_axi_wvalid && m_axi_wready) begin
        a_w_has_aw : assert (aw_len_q.size() > 0);
        if (aw_len_q.size() > 0) begin
          a_w_last_position : assert (m_axi_wlast == (w_count == aw_len_q[0]));
          if (w_count == aw_len_q[0]) begin
            void'(aw_len_q.pop_front());
            w_count = 0;
          end else begin
            w_count++;
          end
        end
      end
    end
  end

endmodule

bind smb_hif smb_hif_chk u_hif_chk (.*);
