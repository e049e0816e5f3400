// smb_regs assertions

`include "smb_defs.vh"

module smb_regs_chk (
    input wire clk,
    input wire rst_n,

    input wire [  `SMB_SID_W-1:0] s_axi_awid,
    input wire [`SMB_SADDR_W-1:0] s_axi_awaddr,
    input wire [  `SMB_LEN_W-1:0] s_axi_awlen,
    input wire [             1:0] s_axi_awburst,
    input wire                    s_axi_awvalid,
    input wire                    s_axi_awready,
    input wire [`SMB_SDATA_W-1:0] s_axi_wdata,
    input wire [             3:0] s_axi_wstrb,
    input wire                    s_axi_wlast,
    input wire                    s_axi_wvalid,
    input wire                    s_axi_wready,
    input wire [  `SMB_SID_W-1:0] s_axi_bid,
    input wire [             1:0] s_axi_bresp,
    input wire                    s_axi_bvalid,
    input wire                    s_axi_bready,
    input wire [  `SMB_SID_W-1:0] s_axi_arid,
    input wire [`SMB_SADDR_W-1:0] s_axi_araddr,
    input wire [  `SMB_LEN_W-1:0] s_axi_arlen,
    input wire [             1:0] s_axi_arburst,
    input wire                    s_axi_arvalid,
    input wire                    s_axi_arready,
    input wire [  `SMB_SID_W-1:0] s_axi_rid,
    input wire [`SMB_SDATA_W-1:0] s_axi_rdata,
    input wire [             1:0] s_axi_rresp,
    input wire                    s_axi_rlast,
    input wire                    s_axi_rvalid,
    input wire                    s_axi_rready,

    input wire                    s_apb_psel,
    input wire                    s_apb_penable,
    input wire                    s_apb_pwrite,
    input wire [`SMB_PADDR_W-1:0] s_apb_paddr,
    input wire [`SMB_PDATA_W-1:0] s_apb_pwdata,
    input wire [`SMB_PDATA_W-1:0] s_apb_prdata,
    input wire                    s_apb_pready,
    input wire                    s_apb_pslverr,

    input wire                  db_valid,
    input wire [`SMB_QID_W-1:0] db_qid,

    input wire                    qop_valid,
    input wire                    qop_ready,
    input wire [  `SMB_QOP_W-1:0] qop_code,
    input wire [  `SMB_QID_W-1:0] qop_qid,
    input wire [            63:0] qop_base,
    input wire [`SMB_QSIZE_W-1:0] qop_size,
    input wire [  `SMB_QID_W-1:0] qop_cqid,
    input wire                    qop_done_valid,

    input wire       mbx_valid,
    input wire [4:0] mbx_fill,

    input wire                    fwm_valid,
    input wire [             1:0] fwm_ready,
    input wire [  `SMB_TAG_W-1:0] fwm_tag,
    input wire                    fwm_dir,
    input wire [`SMB_BYTES_W-1:0] fwm_offset,
    input wire [`SMB_BYTES_W-1:0] fwm_len,
    input wire                    mvd_valid,
    input wire                    mvd_room,

    input wire                     fwc_valid,
    input wire                     fwc_ready,
    input wire [   `SMB_TAG_W-1:0] fwc_tag,
    input wire [`SMB_STATUS_W-1:0] fwc_status,
    input wire [             31:0] fwc_dw0,

    input wire                  abr_valid,
    input wire                  abr_ready,
    input wire [`SMB_QID_W-1:0] abr_sqid,
    input wire [`SMB_CID_W-1:0] abr_cid,

    input wire elog_valid,
    input wire elog_ready,

    input wire                  mbx_pop_valid,
    input wire                  qsc_start,
    input wire                  quiescing,
    input wire                  req_closed,
    input wire                  qop_valid_held,
    input wire                  qop_busy,
    input wire                  qop_cancel,
    input wire [`SMB_QOP_W-1:0] qop_status,
    input wire                  qop_done_bit,
    input wire [           5:0] move_open,

    input wire                          cc_en,
    input wire                          zoned_set,
    input wire [`SMB_NNS*`SMB_NS_W-1:0] ns_table,
    input wire [      `SMB_DADDR_W-1:0] meta_base,
    input wire [       `SMB_ZASL_W-1:0] zasl
);

  // Hold rst_n from the falling edge, so that the disable reads the reset of the coming
  // rising edge alike before and after that edge, in either simulator. It starts low to
  // disable the first rising edge too. The benches change rst_n only at a rising edge.
  logic rst_n_sampled;

  initial begin
    rst_n_sampled = 1'b0;
    forever @(negedge clk) rst_n_sampled <= rst_n;
  end

  // Nothing is accepted during reset
  a_no_ready_in_reset :
  assert property (@(posedge clk)
    !rst_n |-> !s_axi_awready && !s_axi_wready && !s_axi_arready && !s_apb_pready && !elog_ready);

  // Master side holds its requests
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
    s_axi_awvalid && !s_axi_awready |=> s_axi_awvalid && $stable(
      s_axi_awaddr
  ) && $stable(
      s_axi_awlen
  ) && $stable(
      s_axi_awburst
  ) && $stable(
      s_axi_awid
  ));
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
    s_axi_wvalid && !s_axi_wready |=> s_axi_wvalid && $stable(
      s_axi_wdata
  ) && $stable(
      s_axi_wstrb
  ) && $stable(
      s_axi_wlast
  ));
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
    s_axi_arvalid && !s_axi_arready |=> s_axi_arvalid && $stable(
      s_axi_araddr
  ) && $stable(
      s_axi_arlen
  ) && $stable(
      s_axi_arburst
  ) && $stable(
      s_axi_arid
  ));

  // Slave responses stay until taken
  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
    s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(
      s_axi_bid
  ) && $stable(
      s_axi_bresp
  ));
  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
    s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid && $stable(
      s_axi_rdata
  ) && $stable(
      s_axi_rresp
  ) && $stable(
      s_axi_rlast
  ) && $stable(
      s_axi_rid
  ));

  // Count beats and responses per burst
  logic [  `SMB_LEN_W:0] w_beats;
  logic [  `SMB_LEN_W:0] w_expect;
  logic                  w_open;
  logic [           1:0] b_owed;
  logic [`SMB_SID_W-1:0] w_id;
  logic [`SMB_SID_W-1:0] b_ids     [$];
  logic [  `SMB_LEN_W:0] r_beats;
  logic [  `SMB_LEN_W:0] r_expect_q[$];
  logic [`SMB_SID_W-1:0] r_id_q    [$];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_beats <= '0;
      w_open  <= 1'b0;
      b_owed  <= '0;
      b_ids.delete();
      r_beats <= '0;
      r_expect_q.delete();
      r_id_q.delete();
    end else begin
      // Apply the beat before the address, so that a burst opened in the cycle of the
      // previous burst's last beat is kept
      if (s_axi_wvalid && s_axi_wready) begin
        w_beats <= w_beats + 1'b1;
        if (s_axi_wlast) begin
          w_open <= 1'b0;
        end
      end
      if (s_axi_awvalid && s_axi_awready) begin
        w_open   <= 1'b1;
        w_beats  <= '0;
        w_expect <= s_axi_awlen + 1'b1;
        w_id     <= s_axi_awid;
      end
      b_owed <= b_owed + (s_axi_wvalid && s_axi_wready && s_axi_wlast) -
                (s_axi_bvalid && s_axi_bready);
      if (s_axi_bvalid && s_axi_bready && b_ids.size() != 0) begin
        void'(b_ids.pop_front());
      end
      if (s_axi_wvalid && s_axi_wready && s_axi_wlast) begin
        b_ids.push_back(w_id);
      end

      // Queue the read bursts. An address is taken once the previous burst's last beat
      // is formed, which can be before that beat is taken, so the beat ends the oldest
      // burst before a new one is added.
      if (s_axi_rvalid && s_axi_rready) begin
        r_beats <= s_axi_rlast ? '0 : r_beats + 1'b1;
        if (s_axi_rlast && r_expect_q.size() != 0) begin
          void'(r_expect_q.pop_front());
          void'(r_id_q.pop_front());
        end
      end
      if (s_axi_arvalid && s_axi_arready) begin
        r_expect_q.push_back(s_axi_arlen + 1'b1);
        r_id_q.push_back(s_axi_arid);
      end
    end
  end

  a_w_needs_aw :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) s_axi_wvalid && s_axi_wready |-> w_open);
  a_wlast_at_awlen :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
    s_axi_wvalid && s_axi_wready |-> s_axi_wlast == (w_beats + 1'b1 == w_expect));
  a_one_b_per_burst :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) s_axi_bvalid |-> b_owed != 2'd0);
  a_bid :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
    s_axi_bvalid && b_ids.size() != 0 |-> s_axi_bid == b_ids[0]);
  a_b_owed_bound :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) b_owed <= 2'd2);
  a_one_write_burst :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) s_axi_awready |-> !w_open);
  a_r_needs_ar :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
    s_axi_rvalid |-> r_expect_q.size() != 0);
  a_rlast_at_arlen :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
    s_axi_rvalid && r_expect_q.size() != 0 |-> s_axi_rlast == (r_beats + 1'b1 == r_expect_q[0]));
  a_rid :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
    s_axi_rvalid && r_id_q.size() != 0 |-> s_axi_rid == r_id_q[0]);
  a_r_two_bursts :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) r_expect_q.size() <= 2);

  // APB reads never wait and errors are never signaled. An access held through a reset
  // sees pready low in the cycle the reset ends, so the sampled reset is in each
  // antecedent as well as in the disable.
  a_apb_read_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
    s_apb_psel && s_apb_penable && !s_apb_pwrite |-> s_apb_pready);
  a_apb_write_wait :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
    s_apb_psel && s_apb_penable && s_apb_pwrite |-> s_apb_pready == !(
      (({s_apb_paddr[15:2], 2'b00} == `SMB_APB_MOVE_CMD) && fwm_valid) ||
      (({s_apb_paddr[15:2], 2'b00} == `SMB_APB_CPL_STATUS) && fwc_valid) ||
      (({s_apb_paddr[15:2], 2'b00} == `SMB_APB_ABORT_REQ) && abr_valid)));
  a_apb_no_error :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) !s_apb_pslverr);
  a_apb_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
    s_apb_psel && !s_apb_penable |=> s_apb_psel && s_apb_penable && $stable(
      s_apb_paddr
  ) && $stable(
      s_apb_pwrite
  ));

  // Doorbells stay within the queue range
  a_db_qid :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) db_valid |-> db_qid < `SMB_NQ);

  // Requests to other units hold until accepted
  a_qop_hold :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
    qop_valid && !qop_ready |=> qop_valid && $stable(
      qop_code
  ) && $stable(
      qop_qid
  ) && $stable(
      qop_base
  ) && $stable(
      qop_size
  ) && $stable(
      qop_cqid
  ));
  a_fwm_hold :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
    fwm_valid && !fwm_ready[fwm_dir] |=> fwm_valid && $stable(
      fwm_tag
  ) && $stable(
      fwm_dir
  ) && $stable(
      fwm_offset
  ) && $stable(
      fwm_len
  ));
  a_fwc_hold :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
    fwc_valid && !fwc_ready |=> fwc_valid && $stable(
      fwc_tag
  ) && $stable(
      fwc_status
  ) && $stable(
      fwc_dw0
  ));
  a_abr_hold :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
    abr_valid && !abr_ready |=> abr_valid && $stable(
      abr_sqid
  ) && $stable(
      abr_cid
  ));

  // One queue operation at a time, each answered once
  logic qop_owed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      qop_owed <= 1'b0;
    end else if (qop_valid && qop_ready) begin
      qop_owed <= !qop_done_valid;
    end else if (qop_done_valid) begin
      qop_owed <= 1'b0;
    end
  end

  a_qop_done_owed :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
    qop_done_valid |-> qop_owed || (qop_valid && qop_ready));
  a_qop_single :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) qop_valid |-> !qop_owed);

  // Queues without backpressure never overflow
  a_mbx_room :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) mbx_valid |-> mbx_fill < `SMB_MBX_DEPTH);
  a_mvd_room :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) rst_n && mvd_valid |-> mvd_room);
  a_pop_filled :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) mbx_pop_valid |-> $past(
      mbx_fill
  ) != 0);

  // No admin command enters the mailbox while a quiesce runs
  a_mbx_closed_in_quiesce :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) rst_n && quiescing |=> mbx_fill == 0);

  // A quiesce drops the mailbox and every firmware request, and none starts while it runs
  a_quiesce_drops :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
    qsc_start |=> mbx_fill == 0 && !fwm_valid && !fwc_valid && !abr_valid && !qop_busy &&
    move_open == 0);
  a_quiet_requests :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
    quiescing |=> !fwm_valid && !fwc_valid && !abr_valid && !qop_valid_held &&
    !mbx_pop_valid);
  // No request is held while the controller is not enabled and ready, so none written
  // then is taken
  a_closed_requests :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
    req_closed |=> !fwm_valid && !fwc_valid && !abr_valid && !qop_valid_held);
  a_qop_cancelled :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
    qop_cancel |=> qop_status == `SMB_QOPST_CANCELLED && qop_done_bit);
  a_move_count :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) move_open <= 6'd16);

  // Metadata slots stay inside one 4 KiB block
  a_meta_base_aligned :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) meta_base[11:0] == 12'd0);

  // Every valid namespace entry has a meaning
  genvar g;
  generate
    for (g = 0; g < `SMB_NNS; g = g + 1) begin : g_ns
      wire [`SMB_NS_W-1:0] entry = ns_table[g*`SMB_NS_W+:`SMB_NS_W];
      wire pi = (entry[`SMB_NS_PITYPE] != 2'd0);
      wire [1:0] pif = entry[`SMB_NS_PIF];
      wire [6:0] sts = entry[`SMB_NS_STS];

      a_ns_pi_tuple :
      assert property (@(posedge clk) disable iff (!rst_n_sampled)
        entry[`SMB_NS_VALID] && pi |-> entry[`SMB_NS_META] &&
        entry[`SMB_NS_TUPLE16] == (pif != `SMB_PIF_16));
      a_ns_pi_sts :
      assert property (@(posedge clk) disable iff (!rst_n_sampled)
        entry[`SMB_NS_VALID] && pi |->
        (pif == `SMB_PIF_16 && sts <= `SMB_STS_MAX_16) ||
        (pif == `SMB_PIF_32 && sts >= `SMB_STS_MIN_32 && sts <= `SMB_STS_MAX_32) ||
        (pif == `SMB_PIF_64 && sts <= `SMB_STS_MAX_64));
      a_ns_plain :
      assert property (@(posedge clk) disable iff (!rst_n_sampled)
        !pi |-> pif == 2'd0 && sts == 7'd0 && (entry[`SMB_NS_META] || !entry[`SMB_NS_TUPLE16]));
    end
  endgenerate

  // Decode completed APB transfers
  wire apb_write_done = s_apb_psel && s_apb_penable && s_apb_pwrite && s_apb_pready;
  wire apb_read_done = s_apb_psel && s_apb_penable && !s_apb_pwrite && s_apb_pready;
  wire [`SMB_PADDR_W-1:0] apb_word = {s_apb_paddr[15:2], 2'b00};
  wire zasl_write = apb_write_done && (apb_word == `SMB_APB_ZASL);

  // ZASL resets to 0, takes its field from a write and reads back
  a_zasl_reset :
  assert property (@(posedge clk) !rst_n |=> zasl == '0);
  a_zasl_write :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
    rst_n && zasl_write |=> zasl == $past(
      s_apb_pwdata[`SMB_ZASL_W-1:0]
  ));
  a_zasl_held :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) rst_n && !zasl_write |=> $stable(
      zasl
  ));
  a_zasl_read :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
    apb_read_done && (apb_word == `SMB_APB_ZASL) |->
    s_apb_prdata == {{(`SMB_PDATA_W - `SMB_ZASL_W) {1'b0}}, $past(
      zasl
  )});

  // The command set selection holds while the controller is enabled
  a_zoned_set_locked :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) $past(
      rst_n
  ) && $past(
      cc_en
  ) |-> $stable(
      zoned_set
  ));

  // Zone words reset to 0, follow their writes and read back. The previous values are kept
  // in flops of each block, because Verilator shares the history of a sampled-value
  // function among the blocks of a generate loop.
  logic [`SMB_PDATA_W-1:0] pwdata_last;
  logic                    rst_n_last;

  always_ff @(posedge clk) begin
    pwdata_last <= s_apb_pwdata;
    rst_n_last  <= rst_n;
  end

  generate
    for (g = 0; g < `SMB_NNS; g = g + 1) begin : g_zone
      wire [`SMB_NS_W-1:0] entry = ns_table[g*`SMB_NS_W+:`SMB_NS_W];
      wire zone_hit = ({apb_word[15:8], 8'd0} == `SMB_APB_NS_BASE) && (apb_word[7:4] == g) &&
           (apb_word[3:2] == 2'd3);
      wire zone_write = apb_write_done && zone_hit;
      logic [`SMB_PDATA_W-1:0] zone_word;
      logic [`SMB_PDATA_W-1:0] zone_last;
      logic [`SMB_PDATA_W-1:0] written;
      logic write_last;

      always_comb begin
        zone_word = '0;
        zone_word[`SMB_NSZ_ZONED] = entry[`SMB_NS_ZONED];
        zone_word[`SMB_NSZ_ZSZE] = entry[`SMB_NS_ZSZE];
        zone_word[`SMB_NSZ_ZDES] = entry[`SMB_NS_ZDES];
        written = '0;
        written[`SMB_NSZ_ZONED] = pwdata_last[`SMB_NSZ_ZONED];
        written[`SMB_NSZ_ZSZE] = pwdata_last[`SMB_NSZ_ZSZE];
        written[`SMB_NSZ_ZDES] = pwdata_last[`SMB_NSZ_ZDES];
      end

      always_ff @(posedge clk) begin
        zone_last  <= zone_word;
        write_last <= zone_write;
      end

      a_ns_zone_reset :
      assert property (@(posedge clk) disable iff (!rst_n_sampled) !rst_n_last |-> zone_word == '0);
      a_ns_zone_write :
      assert property (@(posedge clk) disable iff (!rst_n_sampled)
        rst_n_last && write_last |-> zone_word == written);
      a_ns_zone_held :
      assert property (@(posedge clk) disable iff (!rst_n_sampled)
        rst_n_last && !write_last |-> zone_word == zone_last);
      a_ns_zone_read :
      assert property (@(posedge clk) disable iff (!rst_n_sampled)
        apb_read_done && zone_hit |-> s_apb_prdata == zone_last);
    end
  endgenerate

  // Error log pops only a present entry
  a_elog_pop :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) elog_ready |-> elog_valid);

endmodule

bind smb_regs smb_regs_chk u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axi_awid    (s_axi_awid),
    .s_axi_awaddr  (s_axi_awaddr),
    .s_axi_awlen   (s_axi_awlen),
    .s_axi_awburst (s_axi_awburst),
    .s_axi_awvalid (s_axi_awvalid),
    .s_axi_awready (s_axi_awready),
    .s_axi_wdata   (s_axi_wdata),
    .s_axi_wstrb   (s_axi_wstrb),
    .s_axi_wlast   (s_axi_wlast),
    .s_axi_wvalid  (s_axi_wvalid),
    .s_axi_wready  (s_axi_wready),
    .s_axi_bid     (s_axi_bid),
    .s_axi_bresp   (s_axi_bresp),
    .s_axi_bvalid  (s_axi_bvalid),
    .s_axi_bready  (s_axi_bready),
    .s_axi_arid    (s_axi_arid),
    .s_axi_araddr  (s_axi_araddr),
    .s_axi_arlen   (s_axi_arlen),
    .s_axi_arburst (s_axi_arburst),
    .s_axi_arvalid (s_axi_arvalid),
    .s_axi_arready (s_axi_arready),
    .s_axi_rid     (s_axi_rid),
    .s_axi_rdata   (s_axi_rdata),
    .s_axi_rresp   (s_axi_rresp),
    .s_axi_rlast   (s_axi_rlast),
    .s_axi_rvalid  (s_axi_rvalid),
    .s_axi_rready  (s_axi_rready),
    .s_apb_psel    (s_apb_psel),
    .s_apb_penable (s_apb_penable),
    .s_apb_pwrite  (s_apb_pwrite),
    .s_apb_paddr   (s_apb_paddr),
    .s_apb_pwdata  (s_apb_pwdata),
    .s_apb_prdata  (s_apb_prdata),
    .s_apb_pready  (s_apb_pready),
    .s_apb_pslverr (s_apb_pslverr),
    .db_valid      (db_valid),
    .db_qid        (db_qid),
    .qop_valid     (qop_valid),
    .qop_ready     (qop_ready),
    .qop_code      (qop_code),
    .qop_qid       (qop_qid),
    .qop_base      (qop_base),
    .qop_size      (qop_size),
    .qop_cqid      (qop_cqid),
    .qop_done_valid(qop_done_valid),
    .mbx_valid     (mbx_valid),
    .mbx_fill      (u_apb.u_mbx.mbx_count_reg + u_apb.u_mbx.mbx_push_reg),
    .fwm_valid     (fwm_valid),
    .fwm_ready     (fwm_ready),
    .fwm_tag       (fwm_tag),
    .fwm_dir       (fwm_dir),
    .fwm_offset    (fwm_offset),
    .fwm_len       (fwm_len),
    .mvd_valid     (mvd_valid),
    .mvd_room      (u_apb.u_req.mvd_room),
    .fwc_valid     (fwc_valid),
    .fwc_ready     (fwc_ready),
    .fwc_tag       (fwc_tag),
    .fwc_status    (fwc_status),
    .fwc_dw0       (fwc_dw0),
    .abr_valid     (abr_valid),
    .abr_ready     (abr_ready),
    .abr_sqid      (abr_sqid),
    .abr_cid       (abr_cid),
    .elog_valid    (elog_valid),
    .elog_ready    (elog_ready),
    .mbx_pop_valid (mbx_pop_valid),
    .qsc_start     (u_apb.qsc_start),
    .quiescing     (u_apb.quiescing),
    .req_closed    (u_apb.req_closed),
    .qop_valid_held(u_apb.u_qop.qop_valid_reg),
    .qop_busy      (u_apb.u_qop.qop_busy),
    .qop_cancel    (u_apb.qop_cancel),
    .qop_status    (u_apb.u_qop.qop_status_reg),
    .qop_done_bit  (u_apb.irq_qop_reg),
    .move_open     (u_apb.u_req.move_open_reg),
    .cc_en         (cc_en),
    .zoned_set     (zoned_set),
    .ns_table      (ns_table),
    .meta_base     (meta_base),
    .zasl          (zasl)
);
