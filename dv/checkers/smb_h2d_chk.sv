// Host-to-device assertions

`include "smb_defs.vh"

module smb_h2d_chk (
    input logic clk,
    input logic rst_n,
    input logic qsc_stop,
    input logic qsc_clear,

    input logic                    ar_valid,
    input logic                    ar_ready,
    input logic [  `SMB_MID_W-1:0] ar_id,
    input logic [`SMB_HADDR_W-1:0] ar_addr,
    input logic [  `SMB_LEN_W-1:0] ar_len,

    input logic                    h2dq_valid,
    input logic                    h2dq_ready,
    input logic [`SMB_NSTREAM-1:0] pg_ready,
    input logic [  `SMB_DID_W-1:0] m_dram_awid,
    input logic [`SMB_DADDR_W-1:0] m_dram_awaddr,
    input logic [  `SMB_LEN_W-1:0] m_dram_awlen,
    input logic [             2:0] m_dram_awsize,
    input logic [             1:0] m_dram_awburst,
    input logic                    m_dram_awvalid,
    input logic                    m_dram_awready,
    input logic [ `SMB_DATA_W-1:0] m_dram_wdata,
    input logic                    m_dram_wlast,
    input logic                    m_dram_wvalid,
    input logic                    m_dram_wready,
    input logic                    m_dram_bvalid,

    input logic                  crd_rsv_valid,
    input logic                  crd_rsv_ready,
    input logic [`SMB_BLK_W-1:0] crd_rsv_blocks,
    input logic                  crd_use_valid,
    input logic                  crd_free_valid,
    input logic [`SMB_BLK_W-1:0] crd_free_blocks,

    input logic                     dd_valid,
    input logic                     dd_ready,
    input logic [   `SMB_TAG_W-1:0] dd_tag,
    input logic [   `SMB_BLK_W-1:0] dd_blocks,
    input logic                     walk_valid,
    input logic [ `SMB_NSTREAM-1:0] walk_ready,
    input logic [`SMB_STREAM_W-1:0] walk_stream,
    input logic                     stop_valid,
    input logic [`SMB_STATUS_W-1:0] stop_status,

    // Staging pointers inside the unit
    input logic [`SMB_NSTREAM*7-1:0] s_wr_ptr,
    input logic [`SMB_NSTREAM*7-1:0] s_boundary_ptr,
    input logic [`SMB_NSTREAM*7-1:0] s_rd_ptr,
    input logic                      beat_valid_reg,
    input logic [               2:0] beat_stream_reg,
    input logic [  `SMB_NSTREAM-1:0] s_write,
    input logic [`SMB_NSTREAM*6-1:0] s_entry,
    input logic                      ram_rd_en,
    input logic [               8:0] ram_rd_addr,
    input logic [              31:0] stop_hit,

    // Checked commits and metadata beats
    input logic [`SMB_NSTREAM-1:0] s_commit,
    input logic [`SMB_NSTREAM-1:0] s_rollback,
    input logic [`SMB_NSTREAM-1:0] s_meta,
    input logic [`SMB_NSTREAM-1:0] s_meta_accept,
    input logic [`SMB_NSTREAM-1:0] s_meta_load,
    input logic [`SMB_NSTREAM-1:0] s_accept,
    input logic [             2:0] commit_stream,

    // Tuple checks
    input logic                    write_valid,
    input logic [`SMB_NSTREAM-1:0] check_fail
);

  // Hold rst_n from the falling edge, so that the disable reads the reset of the coming
  // rising edge alike before and after that edge, in either simulator. It starts low to
  // disable the first rising edge too. The benches change rst_n only at a rising edge.
  logic rst_n_sampled;

  initial begin
    rst_n_sampled = 1'b0;
    forever @(negedge clk) rst_n_sampled <= rst_n;
  end

  // Nothing accepted in the cycle after a reset edge
  // The form with |=> leaves out the first edge of a run, where $past has no sample and a
  // random start state may hold a ready high.
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |=> !h2dq_ready && (pg_ready == '0));

  // AR handshake
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      ar_valid && !ar_ready |=> ar_valid && $stable(
      ar_addr
  ) && $stable(
      ar_id
  ) && $stable(
      ar_len
  ));
  a_ar_id :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) ar_valid |-> ar_id[4:3] == 2'b01);
  a_ar_size :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      ar_valid |-> (ar_len < 8) && (({1'b0, ar_addr[8:6]} + ar_len[3:0]) < 4'd8));

  // AW and W handshakes
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      m_dram_awvalid && !m_dram_awready |=> m_dram_awvalid && $stable(
      m_dram_awaddr
  ) && $stable(
      m_dram_awlen
  ) && $stable(
      m_dram_awid
  ));
  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      m_dram_awvalid |-> (m_dram_awsize == 3'd6) && (m_dram_awburst == 2'b01) &&
      (m_dram_awaddr[5:0] == 6'd0) && ({1'b0, m_dram_awaddr[11:6]} + {1'b0, m_dram_awlen[5:0]} < 7'd64) &&
      (m_dram_awlen[7:6] == 2'd0));
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      m_dram_wvalid && !m_dram_wready |=> m_dram_wvalid && $stable(
      m_dram_wdata
  ) && $stable(
      m_dram_wlast
  ));

  // Other handshakes
  // A clear withdraws the request together with every reservation in smb_be
  a_rsv_hold :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      crd_rsv_valid && !crd_rsv_ready && !qsc_clear |=> crd_rsv_valid && $stable(
      crd_rsv_blocks
  ));
  a_dd_hold :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      dd_valid && !dd_ready |=> dd_valid && $stable(
      dd_tag
  ) && $stable(
      dd_blocks
  ));
  // The requester holds the intake from the second cycle of a stop, which the ready leaves
  // out. A record taken in the first cycle waits in the intake until the clear drops it.
  a_intake_stop :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) qsc_stop && $past(
      qsc_stop
  ) |-> !h2dq_valid);
  a_walk_hold :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      walk_valid && !walk_ready[walk_stream] |=> walk_valid && $stable(
      walk_stream
  ));

  // A stop carries an error and finds at most one slot
  a_stop_status :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      stop_valid |-> (stop_status != `SMB_ST_SUCCESS));
  a_stop_one_slot :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) $onehot0(stop_hit));

  // W beats match the accepted bursts
  int unsigned w_left;
  int unsigned aw_len_q[$];
  always @(posedge clk) begin
    if (!rst_n) begin
      aw_len_q.delete();
      w_left = 0;
    end else begin
      if (m_dram_awvalid && m_dram_awready) begin
        aw_len_q.push_back(m_dram_awlen + 1);
      end
      if (m_dram_wvalid && m_dram_wready) begin
        if (w_left == 0) begin
          assert (aw_len_q.size() > 0)
          else $error("h2d chk: W beat before its AW");
          if (aw_len_q.size() > 0) begin
            w_left = aw_len_q.pop_front();
          end
        end
        w_left = w_left - 1;
        assert (m_dram_wlast == (w_left == 0))
        else $error("h2d chk: WLAST wrong");
      end
    end
  end

  // Credit is used only under a reservation
  longint reserved;
  always @(posedge clk) begin
    if (!rst_n) begin
      reserved = 0;
    end else begin
      if (crd_rsv_valid && crd_rsv_ready) reserved = reserved + crd_rsv_blocks;
      if (crd_use_valid) begin
        assert (reserved > 0)
        else $error("h2d chk: credit used without a reservation");
        reserved = reserved - 1;
      end
      if (crd_free_valid) begin
        assert (reserved >= crd_free_blocks)
        else $error("h2d chk: more credit freed than reserved");
        reserved = reserved - crd_free_blocks;
      end
    end
  end

  // A commit comes two beats after its own beat, one stream at a time
  a_commit_one :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) $onehot0(s_commit));
  a_commit_carry :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      (s_commit != '0) |-> s_commit[commit_stream]);
  a_commit_not_rollback :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) (s_commit & s_rollback) == '0);

  // A failed check lands two cycles after the staging write of its beat
  // The page commit waits exactly that long, so a later check would let a bad sector reach
  // DRAM.
  a_check_latency :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) (check_fail != '0) |-> $past(
      write_valid, 2
  ) && check_fail[$past(
      beat_stream_reg, 2
  )]);

  // Metadata beats stay out of staging and the carry
  a_meta_no_write :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      beat_valid_reg && s_meta[beat_stream_reg] |-> !s_write[beat_stream_reg] &&
      !s_accept[beat_stream_reg]);
  a_meta_load_accepted :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) (s_meta_load & ~s_meta_accept) == '0);
  a_meta_load_one :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) $onehot0(s_meta_load));

  // Staging pointers: read <= boundary <= write, at most 64 entries held
  genvar g;
  for (g = 0; g < `SMB_NSTREAM; g++) begin : g_ptr
    wire [6:0] wr = s_wr_ptr[g*7+:7];
    wire [6:0] boundary = s_boundary_ptr[g*7+:7];
    wire [6:0] rd = s_rd_ptr[g*7+:7];
    wire [6:0] held = wr - rd;
    wire [6:0] committed = boundary - rd;
    a_occupancy :
    assert property (@(posedge clk) disable iff (!rst_n_sampled) held <= 7'd64);
    a_order :
    assert property (@(posedge clk) disable iff (!rst_n_sampled) committed <= held);
    a_write_room :
    assert property (@(posedge clk) disable iff (!rst_n_sampled)
        beat_valid_reg && (beat_stream_reg == g) && s_write[g] |->
        (held < 7'd64) && (s_entry[g*6+:6] == wr[5:0]));
    a_drain_committed :
    assert property (@(posedge clk) disable iff (!rst_n_sampled)
        ram_rd_en && (ram_rd_addr[8:6] == g) |-> (committed != 7'd0) && (ram_rd_addr[5:0] == rd[5:0]));
  end

endmodule

bind smb_h2d smb_h2d_chk u_chk (.*);

// Stream read accounting

module smb_h2d_stream_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       start_valid,
    input logic       pg_valid,
    input logic       pg_room,
    input logic       beat_valid,
    input logic       beat_last,
    input logic       taking,
    input logic       head_end,
    input logic [1:0] state_reg,
    input logic [6:0] wr_ptr_reg,
    input logic [6:0] boundary_ptr_reg,
    input logic [3:0] queue_head_reg,
    input logic [3:0] queue_tail_reg,
    input logic [3:0] out_reads_reg,
    input logic [6:0] out_beats_reg,
    input logic [6:0] drop_reg,

    // Metadata reads and the check pipeline
    input logic                    issue_meta_reg,
    input logic                    issue_loaded_reg,
    input logic [`SMB_PGLEN_W-1:0] issue_left_reg,
    input logic                    issuing,
    input logic [             8:0] issue_low,
    input logic [            12:0] len_full,
    input logic                    clean_meta,
    input logic [             7:0] meta_sum,
    input logic                    commit,
    input logic                    rollback,
    input logic                    stopping,
    input logic                    check2_valid_reg,
    input logic                    check2_end_reg,
    input logic                    check2_sector_reg,

    // Sector commits and walk restarts
    input logic                    sector_reg,
    input logic [             6:0] start_ptr,
    input logic [             5:0] sector_mask,
    input logic                    whole,
    input logic                    closing,
    input logic [             6:0] commit_ptr,
    input logic [             5:0] commit_fill,
    input logic                    pg_data_page,
    input logic                    rewalk_valid,
    input logic [`SMB_BYTES_W-1:0] rewalk_offset,
    input logic                    rewalk_done
);

  // Hold rst_n from the falling edge, so that the disable reads the reset of the coming
  // rising edge alike before and after that edge, in either simulator. It starts low to
  // disable the first rising edge too. The benches change rst_n only at a rising edge.
  logic rst_n_sampled;

  initial begin
    rst_n_sampled = 1'b0;
    forever @(negedge clk) rst_n_sampled <= rst_n;
  end

  // A read stays within its 512-byte block, which the address step relies on
  a_read_in_block :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      issuing |-> (({4'd0, issue_low} + len_full) <= 13'd512));

  // Start only with nothing in flight
  a_start_quiet :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      start_valid |-> (drop_reg == 7'd0) && (out_reads_reg == 4'd0) && (wr_ptr_reg == boundary_ptr_reg));

  // Pages only with room
  a_page_room :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) pg_valid |-> pg_room);

  // Every kept beat has its read, and the read ends where the host ends it
  a_beat_has_read :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) taking |-> queue_head_reg != queue_tail_reg);
  a_beat_last :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) taking |-> (head_end == beat_last));

  // Counters stay in range
  a_reads_bound :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) out_reads_reg <= 4'd8);
  a_drop_bound :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) drop_reg <= out_beats_reg);
  a_reads_beats :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      (out_reads_reg == 4'd0) |-> (out_beats_reg == 7'd0) && !beat_valid);
  a_descs_bound :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      (queue_tail_reg - queue_head_reg) <= {1'b0, out_reads_reg[2:0]} + {out_reads_reg[3], 3'd0});
  // Entries of one page fit the two halves of the host block
  a_meta_read_len :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      issue_loaded_reg && issue_meta_reg |-> issue_left_reg <= 13'd128);
  a_meta_fill :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) clean_meta |-> meta_sum <= 8'd128);

  // Commit only a checked page or sector end, never with a rollback
  a_commit_checked :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      commit |-> check2_valid_reg && (check2_end_reg || check2_sector_reg));
  a_commit_rollback :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) !(commit && rollback));
  a_pipe_flush :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      (rollback || stopping) |=> !check2_valid_reg);

  a_boundary_order :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) (wr_ptr_reg - boundary_ptr_reg) <= 7'd64);

  // A command that commits whole sectors commits a page end only at its last page, and
  // otherwise a sector end
  a_sector_whole_last :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      (commit && sector_reg && whole) |-> closing);
  a_sector_end :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      (commit && sector_reg && !whole) |->
      ((((commit_ptr - start_ptr) & {1'b0, sector_mask}) == 7'd0) && (commit_fill == 6'd0)));

  // A restart request starts at a sector and holds until confirmed, and meanwhile the
  // stream records no page, issues no read and commits nothing
  a_rewalk_sector :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) $rose(
      rewalk_valid
  ) |-> sector_reg && ((rewalk_offset[11:0] & {sector_mask, 6'h3f}) == 12'd0));
  a_rewalk_hold :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      (rewalk_valid && !rewalk_done) |=> (rewalk_valid && $stable(
      rewalk_offset
  )));
  a_rewalk_quiet :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      rewalk_valid |-> !pg_data_page && !issuing && !commit);

endmodule

bind smb_h2d_stream smb_h2d_stream_chk u_chk (
    .*,
    .issue_low(issue_addr_reg[8:0])
);

// Host-to-device metadata unit

module smb_h2d_meta_chk (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     block_valid,
    input logic [ `SMB_DADDR_W-1:0] block_addr,
    input logic [ `SMB_DADDR_W-1:0] meta_base,
    input logic [  `SMB_STRB_W-1:0] block_strb,
    input logic                     block_tuple16_reg,
    input logic [ `SMB_NSTREAM-1:0] commit_reg,
    input logic [`SMB_STREAM_W-1:0] snap2_stream_reg,
    input logic [ `SMB_NSTREAM-1:0] host_reg,
    input logic [ `SMB_NSTREAM-1:0] check_fail
);

  // Hold rst_n from the falling edge, so that the disable reads the reset of the coming
  // rising edge alike before and after that edge, in either simulator. It starts low to
  // disable the first rising edge too. The benches change rst_n only at a rising edge.
  logic rst_n_sampled;

  initial begin
    rst_n_sampled = 1'b0;
    forever @(negedge clk) rst_n_sampled <= rst_n;
  end

  // The checkpoint snapshot belongs to the committing stream
  a_snapshot_stream :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) (commit_reg != '0) |-> $onehot(
      commit_reg
  ) && commit_reg[snap2_stream_reg]);

  // Host tuples are checked only for streams with host metadata
  a_check_host :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) (check_fail & ~host_reg) == '0);
  a_check_one :
  assert property (@(posedge clk) disable iff (!rst_n_sampled) $onehot0(check_fail));

  // Metadata blocks lie in their 4 KiB slot and carry whole entries from lane 0
  a_block_aligned :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      block_valid |-> (block_addr[5:0] == 6'd0) && (meta_base[11:0] == 12'd0));
  a_block_strobes :
  assert property (@(posedge clk) disable iff (!rst_n_sampled)
      block_valid |-> (block_strb != '0) && ((block_strb & (block_strb + 1'b1)) == '0) &&
      (!block_tuple16_reg || (block_strb[15:0] == 16'hffff)));

endmodule

bind smb_h2d_meta smb_h2d_meta_chk u_chk (.*);
