// smb_copy assertions

`include "smb_defs.vh"

module smb_copy_chk (
    input wire clk,
    input wire rst_n,
    input wire qsc_stop,
    input wire qsc_clear,

    // Stops
    input wire [   `SMB_NQ-1:0] sq_deleting,
    input wire                  stop_valid,
    input wire [`SMB_TAG_W-1:0] stop_tag,

    // Copies from admission
    input wire                 cpq_valid,
    input wire                 cpq_ready,
    input wire [`SMB_XF_W-1:0] cpq_xfer,
    input wire [`SMB_CP_W-1:0] cpq_copy,

    // List walker
    input wire                 walk_valid,
    input wire                 walk_ready,
    input wire [`SMB_XF_W-1:0] walk_xfer,
    input wire                 pg_valid,
    input wire                 pg_ready,

    // Range entry reads
    input wire                    ar_valid,
    input wire                    ar_ready,
    input wire [  `SMB_MID_W-1:0] ar_id,
    input wire [`SMB_HADDR_W-1:0] ar_addr,
    input wire [  `SMB_LEN_W-1:0] ar_len,
    input wire                    r_valid,
    input wire                    r_last,

    // Descriptors
    input wire                   desc_valid,
    input wire                   desc_ready,
    input wire [`SMB_DESC_W-1:0] desc_data,
    input wire                   desc_cmd,

    // Back-end completions
    input wire                  bec_valid,
    input wire [`SMB_TAG_W-1:0] bec_tag,

    // Buffer DRAM
    input wire                    dram_arvalid,
    input wire                    dram_arready,
    input wire [  `SMB_DID_W-1:0] dram_arid,
    input wire [`SMB_DADDR_W-1:0] dram_araddr,
    input wire [  `SMB_LEN_W-1:0] dram_arlen,
    input wire                    dram_rvalid,
    input wire                    dram_rlast,
    input wire                    dram_awvalid,
    input wire                    dram_awready,
    input wire [  `SMB_DID_W-1:0] dram_awid,
    input wire [`SMB_DADDR_W-1:0] dram_awaddr,
    input wire [  `SMB_LEN_W-1:0] dram_awlen,
    input wire                    dram_wvalid,
    input wire                    dram_wready,
    input wire [ `SMB_DATA_W-1:0] dram_wdata,
    input wire [ `SMB_STRB_W-1:0] dram_wstrb,
    input wire                    dram_wlast,
    input wire                    dram_bvalid,

    // Completions
    input wire                     done_valid,
    input wire [   `SMB_TAG_W-1:0] done_tag,
    input wire [`SMB_STATUS_W-1:0] done_status,

    // Status
    input wire                 ev_valid,
    input wire [`SMB_EV_W-1:0] ev_data,
    input wire                 idle,

    // Inside the unit
    input wire [7:0] bank_state,
    input wire       list_start,
    input wire       list_done,
    input wire       list_busy,
    input wire [2:0] list_state,
    input wire       ver_start,
    input wire       ver_done,
    input wire       ver_busy,
    input wire [2:0] ev_in_valid,
    input wire [2:0] ev_hold,
    input wire [2:0] ev_grant,
    input wire       desc_head_valid,
    input wire       dst_drop
);

  localparam [3:0] ST_LIST = 4'd2;
  localparam [3:0] ST_VER = 4'd6;

  // Hold rst_n from the falling edge, as the other checkers do
  logic rst_n_sampled;
  initial begin
    rst_n_sampled = 1'b0;
    forever @(negedge clk) rst_n_sampled <= rst_n;
  end

  wire [3:0] state0 = bank_state[3:0];
  wire [3:0] state1 = bank_state[7:4];

  // Valid held until ready, payload stable
  a_walk_hold :
  assert property (@(posedge clk) disable iff (!rst_n_sampled || qsc_clear)
    walk_valid && !walk_ready |=> walk_valid && $stable(
      walk_xfer
  ));
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n_sampled || qsc_clear)
    ar_valid && !ar_ready |=> ar_valid && $stable(
      {ar_id, ar_addr, ar_len}
  ));
  // A destination descriptor of a stopped Copy is withdrawn before its take
  a_desc_hold :
  assert property (@(posedge clk) disable iff (!rst_n_sampled || qsc_clear)
    desc_valid && !desc_ready |=> (desc_valid && $stable(
      {desc_data, desc_cmd}
  )) || dst_drop);
  a_drop_dst_only :
  assert property (@(posedge clk) disable iff (!rst_n_sampled || qsc_clear)
    dst_drop && desc_head_valid |-> desc_cmd && desc_data[`SMB_DESC_COPY_STEP]);
  a_dram_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n_sampled || qsc_clear)
    dram_arvalid && !dram_arready |=> dram_arvalid && $stable(
      {dram_arid, dram_araddr, dram_arlen}
  ));
  a_dram_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n_sampled || qsc_clear)
    dram_awvalid && !dram_awready |=> dram_awvalid && $stable(
      {dram_awid, dram_awaddr, dram_awlen}
  ));
  a_dram_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n_sampled || qsc_clear)
    dram_wvalid && !dram_wready |=> dram_wvalid && $stable(
      {dram_wdata, dram_wstrb, dram_wlast}
  ));

  // Entry reads use their own ID, start on a line and stay inside a 512-byte block
  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
    ar_valid |-> (ar_id == `SMB_ID_COPY) && (ar_addr[5:0] == 6'd0) &&
      (({5'd0, ar_addr[8:6]} + ar_len) <= 8'd7));
  a_dram_ids :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
    (dram_arvalid |-> dram_arid == `SMB_DID_COPY_READ) and
    (dram_awvalid |-> dram_awid == `SMB_DID_COPY_WRITE));

  // Nothing new starts while quiescing
  a_stop_no_new_ar :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) ar_valid && !$past(
      ar_valid
  ) |-> !$past(
      qsc_stop
  ));
  a_stop_no_intake :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) qsc_stop && $past(
      qsc_stop
  ) |-> !cpq_ready);
  a_stop_no_done :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) qsc_stop && $past(
      qsc_stop
  ) |-> !done_valid);

  // One list step and one verify step at a time, each started only when its engine is free
  a_one_list :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
    !((state0 == ST_LIST) && (state1 == ST_LIST)));
  a_one_verify :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
    !((state0 == ST_VER) && (state1 == ST_VER)));
  a_list_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) list_start |-> (list_state == 3'd0));
  a_list_done_busy :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) list_done |-> list_busy);
  a_ver_done_busy :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) ver_done |-> ver_busy && !ver_start);

  // No event is dropped inside the unit
  a_ev_no_loss :
  assert property (@(posedge clk) disable iff (!rst_n_sampled || qsc_clear)
    (ev_in_valid & ev_hold & ~ev_grant) == 3'd0);

  // Valids are low from the second cycle of a reset through the first cycle after it
  bit edge_seen;
  always @(posedge clk) edge_seen <= 1'b1;
  a_reset_valid :
  assert property (@(posedge clk) edge_seen && !$past(
      rst_n
  ) |-> !walk_valid && !ar_valid && !desc_valid && !dram_arvalid && !dram_awvalid && !dram_wvalid &&
      !done_valid && !ev_valid && !cpq_ready);

  // Track each Copy from intake to done, with its reads and descriptors
  int host_reads;
  int dram_reads;
  int dram_writes;
  bit live[int];
  bit cmd_sent[int];
  int next_range[int];
  int last_range[int];
  bit src_sent[int];
  bit dst_sent[int];
  int queue_of[int];
  bit stop_seen[int];

  always @(posedge clk) begin
    if (!rst_n || qsc_clear) begin
      host_reads  = 0;
      dram_reads  = 0;
      dram_writes = 0;
      live.delete();
      cmd_sent.delete();
      next_range.delete();
      last_range.delete();
      src_sent.delete();
      dst_sent.delete();
      queue_of.delete();
      stop_seen.delete();
    end else begin
      int tag;

      // Reads and writes in flight
      if (ar_valid && ar_ready) host_reads++;
      if (r_valid && r_last) begin
        a_r_expected : assert (host_reads > 0);
        host_reads--;
      end
      if (dram_arvalid && dram_arready) dram_reads++;
      if (dram_rvalid && dram_rlast) begin
        a_dram_r_expected : assert (dram_reads > 0);
        dram_reads--;
      end
      if (dram_awvalid && dram_awready) dram_writes++;
      if (dram_bvalid) begin
        a_dram_b_expected : assert (dram_writes > 0);
        dram_writes--;
      end

      // A step ends only once its reads and writes are answered
      if (list_done) begin
        a_list_reads_answered : assert (host_reads == 0 && !ar_valid);
      end
      if (ver_done) begin
        a_verify_dram_answered :
        assert (dram_reads == 0 && dram_writes == 0 && !dram_arvalid && !dram_awvalid);
      end

      // Descriptors of a Copy: ranges in list order, then the source, then the destination
      if (desc_valid && desc_ready) begin
        tag = int'(desc_data[`SMB_DESC_TAG]);
        a_desc_live : assert (live.exists(tag));
        if (live.exists(tag)) begin
          if (!desc_cmd) begin
            a_range_type : assert (desc_data[`SMB_DESC_TYPE] == `SMB_DT_RANGE);
            a_range_order :
            assert (!src_sent[tag] && (int'(desc_data[`SMB_DESC_RANGE_IDX]) == next_range[tag]));
            next_range[tag]++;
          end else begin
            a_cmd_type :
            assert ((desc_data[`SMB_DESC_TYPE] == `SMB_DT_CMD) &&
                                 (desc_data[`SMB_DESC_OPC] == `SMB_OPC_COPY));
            if (!desc_data[`SMB_DESC_COPY_STEP]) begin
              a_src_once : assert (!src_sent[tag]);
              a_src_ranges : assert (next_range[tag] == last_range[tag] + 1);
              a_src_nr : assert (int'(desc_data[`SMB_DESC_COPY_NR]) == last_range[tag]);
              src_sent[tag] = 1;
            end else begin
              a_dst_after_src : assert (src_sent[tag] && !dst_sent[tag]);
              a_dst_not_stopped : assert (!stop_seen[tag]);
              dst_sent[tag] = 1;
            end
            cmd_sent[tag] = 1;
          end
        end
      end
      if (bec_valid && live.exists(int'(bec_tag))) begin
        cmd_sent[int'(bec_tag)] = 0;
      end

      // Note stops from the next cycle on
      foreach (live[t]) begin
        if ((stop_valid && (int'(stop_tag) == t)) || sq_deleting[queue_of[t]]) stop_seen[t] = 1;
      end

      // One done per Copy taken, never while its command descriptor is at the back end
      if (done_valid) begin
        tag = int'(done_tag);
        a_done_live : assert (live.exists(tag));
        if (live.exists(tag)) begin
          a_done_after_bec : assert (!cmd_sent[tag]);
          if (dst_sent[tag]) begin
            a_done_src_first : assert (src_sent[tag]);
          end
        end
        live.delete(tag);
        cmd_sent.delete(tag);
        next_range.delete(tag);
        last_range.delete(tag);
        src_sent.delete(tag);
        dst_sent.delete(tag);
        queue_of.delete(tag);
        stop_seen.delete(tag);
      end
      if (cpq_valid && cpq_ready) begin
        tag = int'(cpq_xfer[`SMB_XF_TAG]);
        a_intake_new : assert (!live.exists(tag));
        a_intake_room : assert (live.size() < `SMB_CP_NBANK);
        live[tag] = 1;
        cmd_sent[tag] = 0;
        next_range[tag] = 0;
        last_range[tag] = int'(cpq_copy[`SMB_CP_NR]);
        src_sent[tag] = 0;
        dst_sent[tag] = 0;
        queue_of[tag] = int'(cpq_xfer[`SMB_XF_QID]);
        stop_seen[tag] = (stop_valid && (stop_tag == cpq_xfer[`SMB_XF_TAG])) ||
            sq_deleting[cpq_xfer[`SMB_XF_QID]];
      end
    end
  end

  // Idle only with nothing in flight
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n_sampled || qsc_clear)
    idle |-> !ar_valid && !desc_valid && !dram_arvalid && !dram_awvalid);

  c_list_restart :
  cover property (@(posedge clk) disable iff (!rst_n_sampled)
    ev_valid && (ev_data[`SMB_EV_CODE] == `SMB_EVC_COPY_LIST_RETRY));
  c_both_banks :
  cover property (@(posedge clk) disable iff (!rst_n_sampled) (state0 != 4'd0) && (state1 != 4'd0));
  c_done_error :
  cover property (@(posedge clk) disable iff (!rst_n_sampled)
    done_valid && (done_status != `SMB_ST_SUCCESS));
  c_page :
  cover property (@(posedge clk) disable iff (!rst_n_sampled) pg_valid && pg_ready);
  c_dst_drop :
  cover property (@(posedge clk) disable iff (!rst_n_sampled) dst_drop && desc_head_valid);

endmodule

// The bank steps and the engines sit inside the unit, so they are reached by name
bind smb_copy smb_copy_chk u_copy_chk (
    .*,
    .bank_state     ({state_reg[1], state_reg[0]}),
    .list_start     (list_start_reg),
    .list_done      (list_done),
    .list_busy      (list_busy_reg),
    .list_state     (u_list.state_reg),
    .ver_start      (ver_start_reg),
    .ver_done       (ver_done),
    .ver_busy       (ver_busy_reg),
    .ev_in_valid    (ev_in_valid),
    .ev_hold        (ev_hold_reg),
    .ev_grant       (ev_grant),
    .desc_head_valid(desc_head_valid),
    .dst_drop       (emit_drop)
);
