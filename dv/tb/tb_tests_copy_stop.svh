// Copy stop, queue and mix tests

// Descriptors and completions of one Copy at the back-end port, from its first range
// descriptor to the next command on its tag
class tb_copy_port_rec;
  int tag;
  bit [63:0] first_slba;
  int ranges;
  int nr = -1;
  longint t_first = -1;
  longint t_source = -1;
  longint t_source_cpl = -1;
  longint t_dest = -1;
  longint t_dest_cpl = -1;
  bit [10:0] source_status;
  bit [10:0] dest_status;
  longint abort_tag_t[$];
endclass

// Back-end port order of the Copy descriptors, checked as they are taken
class tb_copy_port_watch extends tb_be_observer;
  tb_be_agent be;
  tb_copy_port_rec cur[int];
  tb_copy_port_rec by_slba[bit [63:0]];
  int abort_tags;
  longint t_quiesce = -1;

  // Stall the descriptor port once the first range of this Copy is taken
  bit [63:0] stall_slba = '1;
  bit stalled;

  function new(tb_be_agent be);
    this.be = be;
  endfunction

  virtual function void on_desc(bit [127:0] desc, longint now);
    int tag = desc[`SMB_DESC_TAG];
    tb_copy_port_rec r = cur.exists(tag) ? cur[tag] : null;
    case (desc[`SMB_DESC_TYPE])
      `SMB_DT_RANGE: begin
        int index = desc[`SMB_DESC_RANGE_IDX];
        if (index == 0) begin
          r = new();
          r.tag = tag;
          r.first_slba = desc[`SMB_DESC_SLBA];
          r.t_first = now;
          cur[tag] = r;
          by_slba[r.first_slba] = r;
          if (r.first_slba == stall_slba) begin
            be.desc_ready_pct = 0;
            stalled = 1;
          end
        end else if (r == null || r.ranges != index || r.t_source >= 0) begin
          tb_log::error($sformatf("range descriptor %0d of tag %0d out of order", index, tag));
          return;
        end
        r.ranges++;
      end
      `SMB_DT_CMD: begin
        if (desc[`SMB_DESC_OPC] != `SMB_OPC_COPY) begin
          cur.delete(tag);
          return;
        end
        if (r == null) begin
          tb_log::error($sformatf("Copy command descriptor on tag %0d without range descriptors", tag));
          return;
        end
        if (desc[`SMB_DESC_COPY_STEP] == 1'b0) begin
          r.nr = desc[`SMB_DESC_COPY_NR];
          if (r.t_source >= 0) tb_log::error($sformatf("second source descriptor on tag %0d", tag));
          if (r.ranges != r.nr + 1)
            tb_log::error($sformatf("source descriptor of tag %0d with NR %0d after %0d range descriptors", tag, r.nr,
                                    r.ranges));
          r.t_source = now;
        end else begin
          if (r.t_source_cpl < 0 || r.source_status != `SMB_ST_SUCCESS)
            tb_log::error($sformatf("destination descriptor of tag %0d before a successful source completion", tag));
          if (r.t_dest >= 0) tb_log::error($sformatf("second destination descriptor on tag %0d", tag));
          if (r.abort_tag_t.size() != 0)
            tb_log::error($sformatf("destination descriptor of tag %0d after the abort-tag of its Copy at cycle %0d", tag,
                                    r.abort_tag_t[0]));
          r.t_dest = now;
        end
      end
      `SMB_DT_ABORT_TAG: begin
        abort_tags++;
        if (r == null) return;
        if (r.t_source < 0)
          tb_log::error($sformatf("abort-tag of tag %0d before the source descriptor of its Copy (SLBA %h)", tag,
                                  r.first_slba));
        r.abort_tag_t.push_back(now);
        if (r.abort_tag_t.size() > 1)
          tb_log::error($sformatf("second abort-tag descriptor for the Copy on tag %0d (SLBA %h)", tag, r.first_slba));
      end
      `SMB_DT_QUIESCE: begin
        t_quiesce = now;
        cur.delete();
      end
      default: ;
    endcase
  endfunction

  virtual function void on_cpl(bit [95:0] cpl, longint now);
    int tag = cpl[`SMB_CPL_TAG];
    tb_copy_port_rec r;
    if (cpl[`SMB_CPL_QUIESCE] || !cur.exists(tag)) return;
    r = cur[tag];
    if (r.t_dest >= 0 && r.t_dest_cpl < 0) begin
      r.t_dest_cpl = now;
      r.dest_status = cpl[`SMB_CPL_STATUS];
    end else if (r.t_source >= 0 && r.t_source_cpl < 0) begin
      r.t_source_cpl = now;
      r.source_status = cpl[`SMB_CPL_STATUS];
    end
  endfunction

  function tb_copy_port_rec of(tb_copy_cmd c);
    if (c.ranges.size() == 0 || !by_slba.exists(c.ranges[0].slba)) return null;
    return by_slba[c.ranges[0].slba];
  endfunction

  function void stall_on(tb_copy_cmd c);
    stall_slba = c.ranges[0].slba;
    stalled = 0;
  endfunction

  function void unstall();
    stall_slba = '1;
    stalled = 0;
    be.desc_ready_pct = 100;
  endfunction
endclass

// One read burst of a Copy on m_axi (ID 21) or m_dram (ID 8)
class tb_copy_read;
  bit [63:0] addr;
  int len;
  longint t_valid;
  longint t_ar;
  longint t_last = -1;
  tb_rd_req req;
endclass

// Copy reads and tuple writes of one port, with held responses
class tb_copy_bus_watch extends tb_axi_observer;
  localparam longint HELD = 64'h0100_0000_0000;

  string port;
  int read_id;
  virtual tb_ctl_if ctl;
  tb_copy_read reads[$];
  tb_copy_read open[$];
  tb_wr_rec writes[$];

  // Extra read latency by host line, or for every read, and tuple write responses held
  // or delayed
  int line_delay[bit [63:0]];
  int read_delay;
  bit hold_b;
  int b_delay;
  tb_wr_rec held[$];

  function new(string port, virtual tb_ctl_if ctl);
    this.port = port;
    this.ctl = ctl;
    read_id = (port == "host") ? int'(`SMB_ID_COPY) : int'(`SMB_DID_COPY_READ);
  endfunction

  virtual function void on_ar(string name, tb_rd_req r);
    tb_copy_read x;
    if (name != port || r.id != read_id) return;
    x = new();
    x.addr = r.addr;
    x.len = r.len;
    x.t_valid = r.t_ar_valid;
    x.t_ar = r.t_ar;
    x.req = r;
    reads.push_back(x);
    open.push_back(x);
    if (line_delay.exists(r.addr >> 6)) r.due = r.t_ar + line_delay[r.addr>>6];
    else if (read_delay > 0) r.due = r.t_ar + read_delay;
  endfunction

  virtual function void on_rbeat(string name, tb_rd_req r, bit [1:0] resp, bit poison);
    if (name != port || r.id != read_id || r.beat != r.len - 1) return;
    foreach (open[i])
      if (open[i].req == r) begin
        open[i].t_last = ctl.cycle;
        open.delete(i);
        return;
      end
  endfunction

  virtual function void on_aw(string name, tb_wr_rec w);
    if (name == port && port == "dram" && w.id == `SMB_DID_COPY_WRITE) writes.push_back(w);
  endfunction

  virtual function void on_write(string name, tb_wr_rec w);
    if (name != port || port != "dram" || w.id != `SMB_DID_COPY_WRITE) return;
    if (hold_b) begin
      w.b_due = HELD;
      held.push_back(w);
    end else if (b_delay > 0) begin
      w.b_due = ctl.cycle + b_delay;
    end
  endfunction

  // Delay every list read that touches a line of the Copy's entries
  function void delay_list(tb_copy_cmd c, int cycles);
    for (int x = 0; x < c.entry_bytes(); x += 16) line_delay[c.host_addr(x) >> 6] = cycles;
    line_delay[c.host_addr(c.entry_bytes() - 1) >> 6] = cycles;
  endfunction

  // Let every delayed read return now and stop delaying
  function void release_reads();
    line_delay.delete();
    read_delay = 0;
    foreach (open[i]) if (open[i].req.due > ctl.cycle) open[i].req.due = ctl.cycle;
  endfunction

  function void release_b();
    hold_b = 0;
    foreach (held[i]) if (!held[i].b_done) held[i].b_due = ctl.cycle;
    held.delete();
  endfunction
endclass

// Common set-up and checks of the Copy stop tests
class tb_copy_stop_test extends tb_review_test;
  localparam int ABORT = 0;
  localparam int TIMEOUT = 1;
  localparam int DELETION = 2;
  localparam int DISABLE = 3;

  // Source step with its group of descriptors not yet sent
  localparam int GROUP = 7;

  localparam int SWEEP_PERIOD = 3;
  localparam int SWEEP_CYCLES = 1024 * SWEEP_PERIOD;
  localparam int LIST_DELAY = 12000;

  // Cycles allowed between a stop and the last Copy read or write it lets start. An Abort
  // counts from its answer, an SQ deletion from the write of the queue operation.
  localparam int ABORT_SLACK = 4;
  localparam int DELETE_SLACK = 16;

  tb_copy_model copy;
  tb_copy_port_watch ports;
  tb_copy_bus_watch list_bus;
  tb_copy_bus_watch dram_bus;
  bit entry_lines[int][bit [63:0]];
  bit deletion_done;
  int deletion_status;
  int trials;

  function new(tb_env env);
    super.new(env);
    watchdog = 20_000_000;
    copy = new(env);
    ports = new(env.be);
    list_bus = new("host", env.ctl);
    dram_bus = new("dram", env.ctl);
    env.be.observers.push_back(ports);
    env.host.observers.push_back(list_bus);
    env.dram.observers.push_back(dram_bus);
  endfunction

  // Reset, bring-up, I/O queues, Copy enabled with wide limits
  task start(int queue_count, int sq_size = 64);
    env.hw_reset();
    env.bringup(0, 4);
    env.create_io_queues(queue_count, sq_size, sq_size, 4);
    copy.set_ctrl(TB_COPY_ALL);
    for (int nsid = 1; nsid <= 6; nsid++) copy.set_limits(nsid, 256, 255, 256);
    set_timeout(0, SWEEP_PERIOD);
    env.be.set_at_once();
  endtask

  // Copy of the given range lengths at fresh LBAs, its entries through PRPs or an SGL
  function tb_copy_cmd make_copy(int sqid, int nsid, int nlbs[$], bit sgl = 0);
    tb_copy_cmd c = copy.new_copy(sqid, nsid);
    foreach (nlbs[i]) void'(copy.add_range(c, nlbs[i]));
    copy.set_dest(c, copy.fresh_lbas(c.sectors_total()));
    if (sgl) copy.lay_sgl(c);
    else copy.lay_prp(c, 4 * tb_urand_range(0, 1023));
    copy.write_entries(c);
    return c;
  endfunction

  // Range lengths with at most total sectors in all
  function void random_nlbs(int ranges, int max_nlb, int total, ref int nlbs[$]);
    nlbs.delete();
    for (int i = 0; i < ranges && total > 0; i++) begin
      int nlb = tb_urand_range(0, (max_nlb < total - 1) ? max_nlb : total - 1);
      nlbs.push_back(nlb);
      total -= nlb + 1;
    end
  endfunction

  function tb_copy_cmd copy_of(int sqid, int nsid, int ranges, int max_nlb, bit sgl = 0);
    int nlbs[$];
    int total = env.be.ns[nsid-1].lba4k ? 32 : 256;
    random_nlbs(ranges, max_nlb, total, nlbs);
    return make_copy(sqid, nsid, nlbs, sgl);
  endfunction

  // Host lines that hold the Copy's entries
  function void note_entries(tb_copy_cmd c);
    for (int x = 0; x < c.entry_bytes(); x++) entry_lines[c.serial][c.host_addr(x)>>6] = 1;
  endfunction

  function void list_reads(tb_copy_cmd c, ref tb_copy_read out[$]);
    out.delete();
    if (!entry_lines.exists(c.serial)) note_entries(c);
    foreach (list_bus.reads[i]) begin
      tb_copy_read r = list_bus.reads[i];
      for (int k = 0; k < r.len; k++)
        if (entry_lines[c.serial].exists((r.addr >> 6) + 64'(k))) begin
          out.push_back(r);
          break;
        end
    end
  endfunction

  function int list_read_count(tb_copy_cmd c);
    tb_copy_read found[$];
    list_reads(c, found);
    return found.size();
  endfunction

  function bit in_slots(bit [63:0] addr, int tag);
    bit [63:0] data = 64'(env.be.data_base) + (64'(tag) << `SMB_SLOT_SHIFT);
    bit [63:0] meta = 64'(env.be.meta_base) + (64'(tag) << `SMB_MSLOT_SHIFT);
    return (addr >= data && addr < data + (64'd1 << `SMB_SLOT_SHIFT)) ||
        (addr >= meta && addr < meta + (64'd1 << `SMB_MSLOT_SHIFT));
  endfunction

  function int tuple_writes(int tag);
    int count = 0;
    foreach (dram_bus.writes[i]) if (in_slots(dram_bus.writes[i].addr, tag)) count++;
    return count;
  endfunction

  task submit(tb_copy_cmd c);
    note_entries(c);
    copy.submit(c);
  endtask

  // Wait for the port record of a Copy to reach a point: 0 first range, 1 source
  // descriptor, 2 source completion, 3 destination descriptor
  task wait_port(tb_copy_cmd c, int point, int timeout, string what);
    int waited = 0;
    tb_copy_port_rec r = ports.of(c);
    while (waited < timeout && !c.cqe_seen &&
           (r == null || (point == 1 && r.t_source < 0) || (point == 2 && r.t_source_cpl < 0) ||
            (point == 3 && r.t_dest < 0))) begin
      @(posedge env.ctl.clk);
      waited++;
      r = ports.of(c);
    end
    if (r == null || (point == 1 && r.t_source < 0) || (point == 2 && r.t_source_cpl < 0) ||
        (point == 3 && r.t_dest < 0))
      tb_log::error($sformatf("%s: %s did not reach port point %0d in %0d cycles%s", what, c.name(), point, timeout,
                              c.cqe_seen ? $sformatf(", CQE %03h", c.cqe[123:113]) : ""));
  endtask

  task wait_list_read(tb_copy_cmd c, int timeout, string what);
    int waited = 0;
    while (list_read_count(c) == 0 && !c.cqe_seen && waited < timeout) begin
      env.drv.wait_cycles(4);
      waited += 4;
    end
    if (list_read_count(c) == 0) tb_log::error($sformatf("%s: %s read no entry in %0d cycles", what, c.name(), timeout));
  endtask

  task wait_tuple_write(tb_copy_cmd c, int timeout, string what);
    int waited = 0;
    tb_copy_port_rec r = ports.of(c);
    while ((r == null || tuple_writes(r.tag) == 0) && !c.cqe_seen && waited < timeout) begin
      env.drv.wait_cycles(4);
      waited += 4;
      r = ports.of(c);
    end
    if (r == null || tuple_writes(r.tag) == 0)
      tb_log::error($sformatf("%s: %s wrote no tuple line in %0d cycles", what, c.name(), timeout));
  endtask

  task wait_abort_tag(tb_copy_cmd c, int timeout, string what);
    int waited = 0;
    tb_copy_port_rec r = ports.of(c);
    while (r != null && r.abort_tag_t.size() == 0 && !c.cqe_seen && waited < timeout) begin
      @(posedge env.ctl.clk);
      waited++;
    end
    if (r == null || r.abort_tag_t.size() == 0)
      tb_log::error($sformatf("%s: no abort-tag descriptor for %s in %0d cycles", what, c.name(), timeout));
  endtask

  // Delete an SQ through the queue registers and note when its done bit rises
  task delete_sq_direct(int sqid, output longint t_write);
    deletion_done = 0;
    rfw.direct_qop = 1;
    rfw.write(16'(SMB_APB_QOP_CMD), 32'(QOP_DELETE_SQ) | (32'(sqid) << SMB_QOP_CMD_QID_SHIFT));
    t_write = env.ctl.cycle;
    fork
      poll_deletion(sqid);
    join_none
  endtask

  task poll_deletion(int sqid);
    bit [31:0] value;
    int waited = 0;
    do begin
      rfw.read(16'(SMB_APB_QOP_STATUS), value);
      waited++;
    end while (!(value & SMB_QOP_STATUS_DONE_MASK) && waited < 100000);
    deletion_status = int'((value >> SMB_QOP_STATUS_ST_SHIFT) & 7);
    if (value & SMB_QOP_STATUS_DONE_MASK) rfw.write(16'(SMB_APB_QOP_STATUS), SMB_QOP_STATUS_DONE_MASK);
    else tb_log::error($sformatf("Delete SQ %0d never finished", sqid));
    rfw.direct_qop = 0;
    deletion_done = 1;
  endtask

  // Wait for the deletion to finish, check it, and create the SQ again
  task finish_deletion(int sqid, string what);
    int waited = 0;
    while (!deletion_done && waited < 400000) begin
      env.drv.wait_cycles(20);
      waited += 20;
    end
    if (deletion_done && deletion_status != 0)
      tb_log::error($sformatf("%s: Delete SQ %0d ended with status %0d", what, sqid, deletion_status));
    env.drv.sqs[sqid].created = 0;
    env.ref_model.sq[sqid].created = 0;
    env.drv.create_sq(sqid, env.drv.sqs[sqid].size, sqid);
  endtask

  function void expect_status(tb_cmd c, bit [10:0] want, string what);
    if (!c.cqe_seen) begin
      tb_log::error($sformatf("%s: %s has no CQE", what, c.name()));
      return;
    end
    if (c.cqe[123:113] != want)
      tb_log::error($sformatf("%s: %s completed with %03h, expected %03h", what, c.name(), c.cqe[123:113], want));
    else tb_log::info($sformatf("%s: %s completed with %03h", what, c.name(), want));
    if (c.cqe[63:0] != 0) tb_log::error($sformatf("%s: %s has dwords 0 and 1 of %h", what, c.name(), c.cqe[63:0]));
  endfunction

  // A stopped Copy starts no list read after the stop and completes after every one it issued
  function void check_list_stop(tb_copy_cmd c, longint t_stop, int slack, string what);
    tb_copy_read found[$];
    list_reads(c, found);
    foreach (found[i]) begin
      if (found[i].t_valid > t_stop + slack)
        tb_log::error($sformatf("%s: entry read at %h first shown at cycle %0d, after the stop at %0d", what,
                                found[i].addr, found[i].t_valid, t_stop));
      if (c.cqe_seen && (found[i].t_last < 0 || found[i].t_last >= c.t_cqe))
        tb_log::error($sformatf("%s: CQE at cycle %0d, entry read at %h ends at %0d", what, c.t_cqe, found[i].addr,
                                found[i].t_last));
    end
  endfunction

  // A stopped Copy starts no DRAM read or tuple write after the stop, and its CQE follows
  // every response of those it issued
  function void check_verify_stop(tb_copy_cmd c, int tag, longint t_stop, int slack, string what);
    int late = 0;
    foreach (dram_bus.reads[i]) begin
      tb_copy_read r = dram_bus.reads[i];
      if (!in_slots(r.addr, tag) || r.t_ar > c.t_cqe) continue;
      if (r.t_valid > t_stop + slack && late++ < 3)
        tb_log::error($sformatf("%s: DRAM read at %h first shown at cycle %0d, after the stop at %0d", what, r.addr,
                                r.t_valid, t_stop));
      if (r.t_last < 0 || r.t_last >= c.t_cqe)
        tb_log::error($sformatf("%s: CQE at cycle %0d before the last beat of the DRAM read at %h (%0d)", what,
                                c.t_cqe, r.addr, r.t_last));
    end
    foreach (dram_bus.writes[i]) begin
      tb_wr_rec w = dram_bus.writes[i];
      if (!in_slots(w.addr, tag) || w.t_aw_valid < c.t_submit) continue;
      if (w.t_aw_valid > t_stop + slack && late++ < 3)
        tb_log::error($sformatf("%s: tuple write at %h first shown at cycle %0d, after the stop at %0d", what, w.addr,
                                w.t_aw_valid, t_stop));
      if (!w.b_done || w.t_b >= c.t_cqe)
        tb_log::error($sformatf("%s: CQE at cycle %0d, tuple write at %h has its response at %0d", what, c.t_cqe, w.addr,
                                w.b_done ? w.t_b : -1));
    end
  endfunction

  // Abort-tag descriptors of a trial: the Copy's own and the total at the port
  function void check_abort_tags(tb_copy_cmd c, int low, int high, int total, string what);
    tb_copy_port_rec r = ports.of(c);
    int own = (r == null) ? 0 : r.abort_tag_t.size();
    if (own < low || own > high)
      tb_log::error($sformatf("%s: %0d abort-tag descriptors for %s, expected %0d to %0d", what, own, c.name(), low,
                              high));
    if (total != own)
      tb_log::error($sformatf("%s: %0d abort-tag descriptors at the port, %0d of them for %s", what, total, own,
                              c.name()));
  endfunction

  // Sample a stop that met a Copy, counting the source group as the source step
  function void sample_stop(int step, int stop);
    if (env.cov != null) env.cov.copy_stop((step == GROUP) ? TB_COPY_SOURCE : step, stop);
  endfunction

  function void check_no_dest(tb_copy_cmd c, string what);
    tb_copy_port_rec r = ports.of(c);
    if (r != null && r.t_dest >= 0)
      tb_log::error($sformatf("%s: destination descriptor of stopped %s at cycle %0d", what, c.name(), r.t_dest));
  endfunction

  function void check_success(tb_copy_cmd c, string what);
    tb_copy_port_rec r = ports.of(c);
    expect_status(c, `SMB_ST_SUCCESS, what);
    if (r == null || r.t_dest < 0) tb_log::error($sformatf("%s: %s has no destination descriptor", what, c.name()));
    if (r != null && r.abort_tag_t.size() != 0)
      tb_log::error($sformatf("%s: abort-tag descriptor for %s, which was not stopped", what, c.name()));
  endfunction
endclass

// Abort, timeout, SQ deletion and CC.EN clear in each step of a Copy, and a stop in
// the verify step whose tag is taken at once by the next command
class test_copy_stops extends tb_copy_stop_test;
  localparam int QUEUES = 10;
  localparam int SQ_SIZE = 160;
  localparam int TAGS = 1024;
  localparam longint PARKED = 64'h0100_0000_0000;
  localparam bit [63:0] FILL_LBA = 64'hC000_0000;

  // Handover into the destination step: where the stop falls, and the Writes that hold
  // every other tag
  localparam int HELD = 0;
  localparam int PARTLY = 1;
  localparam int AT_END = 2;
  localparam int SHOWN = 3;
  localparam int BEFORE = 4;
  localparam int HANDOVERS = 22;
  localparam int HANDOVER_TIMEOUT = 200;
  localparam bit [63:0] HOLD_LBA = FILL_LBA + 64'(TAGS);

  bit parking;
  bit refused;
  int disabled_runs;
  int reuse_runs;
  bit early_writes;
  tb_cmd holders[$];
  int handovers;
  int handover_dests;
  int first_write;
  longint t_end;
  longint t_shown;

  function new(tb_env env);
    super.new(env);
  endfunction

  static function string stop_name(int stop);
    case (stop)
      ABORT: return "Abort";
      TIMEOUT: return "timeout";
      DELETION: return "SQ deletion";
      default: return "CC.EN clear";
    endcase
  endfunction

  static function string step_name(int step);
    return (step == GROUP) ? "source group" : tb_copy_step_name(step);
  endfunction

  // Keep the back end from answering the filler Reads while parking is on
  task park_watch();
    forever begin
      @(negedge env.ctl.clk);
      if (!parking) continue;
      foreach (env.be.jobs[i]) if (filler(env.be.jobs[i])) env.be.jobs[i].due = PARKED;
    end
  endtask

  function bit filler(tb_be_job j);
    return j.opc == `SMB_OPC_READ && j.slba >= FILL_LBA && j.slba < FILL_LBA + 64'(TAGS);
  endfunction

  function void unpark();
    parking = 0;
    foreach (env.be.jobs[i]) if (filler(env.be.jobs[i])) env.be.jobs[i].due = env.ctl.cycle;
  endfunction

  // Let go of everything a trial holds
  function void release_all();
    env.be.hold = 0;
    list_bus.release_reads();
    dram_bus.release_b();
    ports.unstall();
  endfunction

  // Clear CC.EN with the Copy where it is, releasing the holds while the quiesce runs
  task disable_now(tb_copy_cmd c, string what);
    longint cycles;
    fork
      begin
        env.drv.wait_cycles(300);
        release_all();
      end
    join_none
    env.disable_controller(60000, cycles);
    tb_log::info($sformatf("%s: CSTS.RDY fell %0d cycles after CC.EN was cleared", what, cycles));
    disabled_runs++;
  endtask

  task enable_again();
    set_timeout(0, SWEEP_PERIOD);
    reenable();
    env.create_io_queues(QUEUES, SQ_SIZE, SQ_SIZE, 4);
    env.be.set_at_once();
  endtask

  // What may follow a CC.EN clear: no CQE after it and no descriptor after the quiesce
  function void check_disabled(tb_copy_cmd c, tb_copy_cmd blockers[$], string what);
    tb_copy_cmd all[$] = blockers;
    all.push_back(c);
    foreach (all[i]) begin
      tb_copy_port_rec r = ports.of(all[i]);
      if (all[i].cqe_seen && all[i].t_cqe > env.t_disabled + env.stop_slack)
        tb_log::error($sformatf("%s: %s completed at cycle %0d, after CC.EN was cleared at %0d", what, all[i].name(),
                                all[i].t_cqe, env.t_disabled));
      if (!all[i].cqe_seen && !all[i].cancelled)
        tb_log::error($sformatf("%s: %s neither completed nor cancelled", what, all[i].name()));
      if (r == null) continue;
      if (ports.t_quiesce < 0) tb_log::error($sformatf("%s: no quiesce descriptor", what));
      else if (r.t_first > ports.t_quiesce || r.t_source > ports.t_quiesce || r.t_dest > ports.t_quiesce)
        tb_log::error($sformatf("%s: descriptor of %s after the quiesce descriptor at %0d", what, all[i].name(),
                                ports.t_quiesce));
    end
  endfunction

  // One Copy brought to one step and stopped there
  task trial(int step, int stop);
    int sqid = (stop == DELETION) ? 2 : 1;
    int nsid = (step == TB_COPY_VERIFY || step == TB_COPY_LIST) ? 1 + 2 * ($urandom % 3) : tb_urand_range(1, 6);
    int ranges = (step == GROUP) ? tb_urand_range(4, 12) : (step == TB_COPY_LIST) ? tb_urand_range(30, 80) :
        tb_urand_range(2, 10);
    tb_copy_cmd c;
    tb_copy_cmd blockers[$];
    tb_copy_port_rec r;
    string what = $sformatf("trial %0d, %s in the %s step", trials, stop_name(stop), step_name(step));
    int timeouts_before = count_code(tb_recovery_reg::EV_TIMEOUT);
    int abort_tags_before = ports.abort_tags;
    int abort_low = 0;
    int abort_high = 0;
    int timeouts;
    longint t_stop = -1;
    bit [10:0] want = `SMB_ST_SUCCESS;
    bit stopped = stop != TIMEOUT;

    trials++;
    tb_log::info({what, ": start"});
    if (step == TB_COPY_VERIFY && nsid == 1) nsid = 3;
    c = copy_of(sqid, nsid, ranges, (step == TB_COPY_VERIFY) ? 40 : (step == TB_COPY_LIST) ? 1 : 15, tb_chance(30));
    tb_log::info({what, ": ", c.describe()});

    // Bring the Copy to its step
    case (step)
      TB_COPY_WAITING: begin
        for (int i = 0; i < 2; i++) begin
          tb_copy_cmd b = copy_of(1, tb_urand_range(1, 6), tb_urand_range(1, 8), 15);
          list_bus.delay_list(b, LIST_DELAY);
          submit(b);
          blockers.push_back(b);
        end
        foreach (blockers[i]) wait_list_read(blockers[i], 20000, what);
        submit(c);
        wait_sqe_ar(c, 20000);
        env.drv.wait_cycles(800);
        if (list_read_count(c) != 0 || ports.of(c) != null)
          tb_log::error($sformatf("%s: %s left its turn while two Copies were in their list step", what, c.name()));
      end
      TB_COPY_LIST: begin
        list_bus.delay_list(c, LIST_DELAY);
        submit(c);
        wait_list_read(c, 20000, what);
        env.drv.wait_cycles(20);
      end
      GROUP: begin
        ports.stall_on(c);
        submit(c);
        wait_port(c, 0, 20000, what);
        env.drv.wait_cycles(40);
        r = ports.of(c);
        if (r != null && (r.ranges != 1 || r.t_source >= 0))
          tb_log::error($sformatf("%s: %0d range descriptors taken while the port was stalled", what, r.ranges));
      end
      TB_COPY_SOURCE: begin
        env.be.hold = 1;
        submit(c);
        wait_port(c, 1, 20000, what);
        env.drv.wait_cycles(tb_urand_range(5, 100));
      end
      TB_COPY_VERIFY: begin
        dram_bus.hold_b = 1;
        submit(c);
        wait_tuple_write(c, 40000, what);
        env.drv.wait_cycles(tb_urand_range(10, 60));
      end
      default: begin
        void'(env.be.copy_fault(1, `SMB_ST_SUCCESS, 0, 1, c.ranges[0].slba));
        submit(c);
        wait_port(c, 3, 40000, what);
        env.drv.wait_cycles(tb_urand_range(5, 100));
      end
    endcase
    r = ports.of(c);
    if (c.cqe_seen) tb_log::error($sformatf("%s: %s completed before its stop", what, c.name()));

    // End the test early when the block refuses Copy, because every later wait would run out
    if (c.cqe_seen && c.cqe[123:113] == `SMB_ST_INVALID_OPCODE) begin
      tb_log::error($sformatf("%s: Copy refused at admission with 001", what));
      refused = 1;
      release_all();
      env.be.clear_copy_faults();
      return;
    end

    // Stop it
    case (stop)
      ABORT: begin
        direct_abort(c, 1, what);
        sample_stop(step, stop);
        if (rfw.answers.size() != 0) t_stop = rfw.answers[$].t_ans;
        want = `SMB_ST_ABORT_REQUESTED;
        if (step == GROUP || step == TB_COPY_SOURCE || step == TB_COPY_DESTINATION) abort_low = 1;
        abort_high = (step == TB_COPY_WAITING || step == TB_COPY_LIST) ? 0 : 1;
      end
      DELETION: begin
        delete_sq_direct(sqid, t_stop);
        sample_stop(step, stop);
        c.exp_status = '{`SMB_ST_ABORT_SQ_DELETE};
        want = `SMB_ST_ABORT_SQ_DELETE;
      end
      TIMEOUT: begin
        if (step == TB_COPY_SOURCE || step == TB_COPY_DESTINATION) begin
          set_timeout(64, SWEEP_PERIOD);
          wait_abort_tag(c, 3 * SWEEP_CYCLES, what);
          sample_stop(step, stop);
          t_stop = env.ctl.cycle;
          abort_low = 1;
          abort_high = 1;
          stopped = 1;
        end else begin
          // Nothing of the Copy is at the back end, so the sweep passes its tag twice in vain
          set_timeout(1, SWEEP_PERIOD);
          env.drv.wait_cycles(2 * SWEEP_CYCLES + 200);
          if (c.cqe_seen)
            tb_log::error($sformatf("%s: %s completed with %03h while it could not time out", what, c.name(),
                                    c.cqe[123:113]));
        end
        set_timeout(0, SWEEP_PERIOD);
      end
      default: begin
        disable_now(c, what);
        sample_stop(step, stop);
        check_disabled(c, blockers, what);
        if (ports.abort_tags != abort_tags_before && step != TB_COPY_SOURCE && step != TB_COPY_DESTINATION)
          tb_log::error($sformatf("%s: %0d abort-tag descriptors", what, ports.abort_tags - abort_tags_before));
        enable_again();
        env.be.clear_copy_faults();
        c = copy_of(1, nsid, ranges, 15);
        submit(c);
        copy.wait_done(c);
        check_success(c, {what, ", first Copy after the enable"});
        return;
      end
    endcase

    // Let it finish
    env.drv.wait_cycles(tb_urand_range(50, 300));
    release_all();
    // Without an abort-tag the agent answers a held destination only when told
    if (step == TB_COPY_DESTINATION && stop == DELETION && r != null) begin
      env.drv.wait_cycles(500);
      env.be.release_copy(r.tag, `SMB_ST_SUCCESS);
    end
    wait_done(c, 200000);
    if (!c.done && r != null) begin
      env.be.release_copy(r.tag, `SMB_ST_SUCCESS);
      wait_done(c, 100000);
    end
    foreach (blockers[i]) wait_done(blockers[i]);
    if (stop == DELETION) finish_deletion(sqid, what);
    env.be.clear_copy_faults();
    rfw.drain_log();
    r = ports.of(c);

    // Status of the stop, or the back end's error after a timeout
    if (stop == TIMEOUT && stopped) begin
      bit [10:0] be_status = (r == null) ? 11'h0 : (step == TB_COPY_SOURCE) ? r.source_status : r.dest_status;
      want = (be_status != `SMB_ST_SUCCESS) ? be_status : `SMB_ST_INTERNAL_ERROR;
    end
    expect_status(c, want, what);
    foreach (blockers[i]) check_success(blockers[i], {what, ", Copy ahead of it"});
    if (stopped && step != TB_COPY_DESTINATION) check_no_dest(c, what);
    if (!stopped && c.cqe_seen && (r == null || r.t_dest < 0))
      tb_log::error($sformatf("%s: %s has no destination descriptor", what, c.name()));
    check_abort_tags(c, abort_low, abort_high, ports.abort_tags - abort_tags_before, what);

    // What each step lets start after the stop
    if (stopped && stop != TIMEOUT) begin
      int slack = (stop == ABORT) ? ABORT_SLACK : DELETE_SLACK;
      if (step == TB_COPY_WAITING && (list_read_count(c) != 0 || r != null))
        tb_log::error($sformatf("%s: %s read entries or sent descriptors after its stop", what, c.name()));
      if (step == TB_COPY_LIST) begin
        check_list_stop(c, t_stop, slack, what);
        if (r != null) tb_log::error($sformatf("%s: %s sent range descriptors after its stop", what, c.name()));
      end
      if (step == TB_COPY_VERIFY && r != null) check_verify_stop(c, r.tag, t_stop, slack, what);
      if (step == GROUP && (r == null || r.t_source < 0 || r.ranges != c.ranges.size()))
        tb_log::error($sformatf("%s: the descriptor group of %s was split by the stop", what, c.name()));
    end
    if ((step == TB_COPY_SOURCE || step == TB_COPY_DESTINATION || step == GROUP) && c.cqe_seen && r != null) begin
      longint t_cpl = (step == TB_COPY_DESTINATION) ? r.t_dest_cpl : r.t_source_cpl;
      if (t_cpl < 0 || t_cpl >= c.t_cqe)
        tb_log::error($sformatf("%s: CQE at cycle %0d before the back end completed the command descriptor (%0d)",
                                what, c.t_cqe, t_cpl));
    end
    timeouts = count_code(tb_recovery_reg::EV_TIMEOUT) - timeouts_before;
    if (timeouts != ((stop == TIMEOUT && stopped) ? 1 : 0))
      tb_log::error($sformatf("%s: %0d timeout log entries", what, timeouts));
  endtask

  // A Copy stopped in its verify step while its tuple writes wait for their responses,
  // with every other tag held by the back end, so the next command gets its tag at once.
  // No tuple write of the stopped Copy may start or get its response after its CQE.
  task verify_reuse(int stop);
    int sqid = (stop == DELETION) ? 2 : 1;
    string what = $sformatf("tag reuse after %s in the verify step", stop_name(stop));
    tb_copy_cmd c = copy_of(sqid, 3, tb_urand_range(6, 12), 40);
    tb_cmd fillers[$];
    tb_cmd next;
    tb_copy_port_rec r;
    longint t_stop;
    int admitted = 0;
    int waited = 0;
    int late = 0;
    bit [39:0] mslot;

    tb_log::info({what, ": ", c.describe()});
    env.be.at_once = 0;
    env.be.lat_min = 4;
    env.be.lat_max = 12;
    env.be.cpl_valid_pct = 100;
    env.be.desc_ready_pct = 100;
    parking = 1;
    dram_bus.hold_b = 1;
    submit(c);
    wait_tuple_write(c, 40000, what);
    r = ports.of(c);

    // Take every other tag with Reads the back end does not answer
    for (int i = 0; i < TAGS - 1; i++) begin
      tb_cmd f = env.make_io(`SMB_OPC_READ, 3 + i % (QUEUES - 2), 1, 0);
      f.slba = FILL_LBA + 64'(i);
      env.drv.submit(f, 0);
      fillers.push_back(f);
      if (i % 64 == 63) for (int q = 3; q <= QUEUES; q++) env.drv.ring_sq(q);
    end
    for (int q = 3; q <= QUEUES; q++) env.drv.ring_sq(q);
    while (admitted < fillers.size() && waited < 100000) begin
      env.drv.wait_cycles(50);
      waited += 50;
      admitted = 0;
      foreach (fillers[i]) admitted += fillers[i].desc_seen;
    end
    tb_log::info($sformatf("%s: %0d Reads hold their tags at the back end", what, admitted));
    next = env.make_io(`SMB_OPC_WRITE, 3 - sqid, 3, tb_urand_range(7, 63));
    env.drv.submit(next);
    env.drv.wait_cycles(300);
    if (next.desc_seen) tb_log::error($sformatf("%s: %s found a free tag, so the pool was not full", what, next.name()));

    // Stop the Copy, then let its tuple writes be answered
    if (stop == ABORT) begin
      direct_abort(c, 1, what);
      t_stop = (rfw.answers.size() != 0) ? rfw.answers[$].t_ans : env.ctl.cycle;
    end else begin
      delete_sq_direct(sqid, t_stop);
      c.exp_status = '{`SMB_ST_ABORT_SQ_DELETE};
    end
    env.drv.wait_cycles(tb_urand_range(100, 400));
    dram_bus.release_b();
    wait_done(c, 100000);
    wait_done(next, 100000);
    expect_status(c, (stop == ABORT) ? `SMB_ST_ABORT_REQUESTED : `SMB_ST_ABORT_SQ_DELETE, what);
    check_no_dest(c, what);
    if (r != null) begin
      check_verify_stop(c, r.tag, t_stop, (stop == ABORT) ? ABORT_SLACK : DELETE_SLACK, what);
      if (next.tag != r.tag)
        tb_log::error($sformatf("%s: %s took tag %0d, not the stopped Copy's tag %0d", what, next.name(), next.tag,
                                r.tag));
      else tb_log::info($sformatf("%s: tag %0d freed by the CQE at cycle %0d and taken by %s at cycle %0d", what,
                                  r.tag, c.t_cqe, next.name(), next.t_desc));

      // Tuple writes of the Copy after its CQE, and the tuples of the Write on the same tag
      foreach (dram_bus.writes[i]) begin
        tb_wr_rec w = dram_bus.writes[i];
        if (in_slots(w.addr, r.tag) && w.t_aw_valid >= c.t_cqe && late++ < 3)
          tb_log::error($sformatf("%s: tuple write at %h shown at cycle %0d, after the Copy's CQE at %0d", what, w.addr,
                                  w.t_aw_valid, c.t_cqe));
      end
      mslot = env.be.meta_base + (40'(r.tag) << `SMB_MSLOT_SHIFT);
      if (next.tag == r.tag && next.cqe_seen && next.cqe[123:113] == `SMB_ST_SUCCESS)
        for (int s = 0; s <= next.nlb; s++) begin
          bit [127:0] got = env.be.read_entry(64'(mslot) + 64'(8 * s), 8);
          bit [127:0] expected = env.ref_model.write_tuple(next, s);
          if (got != expected && late++ < 6)
            tb_log::error($sformatf("%s: tuple of sector %0d of %s is %h, expected %h", what, s, next.name(), got,
                                    expected));
        end
    end
    if (r != null)
      tb_log::info($sformatf("%s: %0d tuple writes of the Copy, %0d found late or wrong", what, tuple_writes(r.tag),
                             late));

    // Answer the Reads and restore the back end
    unpark();
    foreach (fillers[i]) wait_done(fillers[i], 200000);
    if (stop == DELETION) finish_deletion(sqid, what);
    env.be.set_at_once();
    reuse_runs++;
  endtask

  // Let the back end answer the holding Writes before their data-done
  task early_watch();
    forever begin
      @(negedge env.ctl.clk);
      if (!early_writes) continue;
      foreach (env.be.jobs[i]) if (holder(env.be.jobs[i])) env.be.jobs[i].wait_dd = 0;
    end
  endtask

  function bit holder(tb_be_job j);
    return j.opc == `SMB_OPC_WRITE && j.slba >= HOLD_LBA && j.slba < HOLD_LBA + 64'(TAGS);
  endfunction

  // Take every tag but one with Writes that have no credit. Their back-end completions
  // are sent at once, so the timeout sweep passes them by, and each Copy and the command
  // after it must share the one free tag.
  task fill_pool();
    int admitted = 0;
    int waited = 0;
    env.drain();
    env.be.credit_window = 0;
    early_writes = 1;
    env.drv.wait_cycles(50);
    for (int i = 0; i < TAGS - 1; i++) begin
      tb_cmd h = env.make_io(`SMB_OPC_WRITE, 3 + i % (QUEUES - 2), 1, 0);
      h.slba = HOLD_LBA + 64'(i);
      env.drv.submit(h, 0);
      holders.push_back(h);
      if (i % 64 == 63) for (int q = 3; q <= QUEUES; q++) env.drv.ring_sq(q);
    end
    for (int q = 3; q <= QUEUES; q++) env.drv.ring_sq(q);
    while (admitted < holders.size() && waited < 100000) begin
      env.drv.wait_cycles(50);
      waited += 50;
      admitted = 0;
      foreach (holders[i]) admitted += holders[i].desc_seen && holders[i].bec_seen;
    end
    tb_log::info($sformatf("handover: %0d Writes without credit hold their tags", admitted));
    if (admitted != holders.size())
      tb_log::error($sformatf("handover: %0d of %0d holding Writes were admitted and answered", admitted,
                              holders.size()));
  endtask

  task release_pool();
    int good = 0;
    early_writes = 0;
    env.be.credit_window = 64'd1 << 30;
    foreach (holders[i]) wait_done(holders[i], 400000);
    foreach (holders[i]) good += holders[i].cqe_seen && holders[i].cqe[123:113] == `SMB_ST_SUCCESS;
    tb_log::info($sformatf("handover: %0d of %0d holding Writes completed with success", good, holders.size()));
    if (good != holders.size()) tb_log::error("handover: not every holding Write completed with success");
    holders.delete();
  endtask

  static function string where_name(int where, int delay);
    case (where)
      HELD: return "with its tuple writes held";
      PARTLY: return "with part of its tuple writes answered";
      AT_END: return (delay < 0) ? $sformatf("with %0d tuple lines of its verify step unanswered", -delay) :
          $sformatf("%0d cycles after its verify step", delay);
      SHOWN: return $sformatf("%0d cycles after its destination descriptor showed", delay);
      default: return "with CMD_TIMEOUT set before it started";
    endcase
  endfunction

  // Tuple lines of this Copy written, or written and answered, so far
  function int tuple_lines(tb_copy_cmd c, int tag, bit answered);
    int lines = 0;
    for (int i = first_write; i < dram_bus.writes.size(); i++) begin
      tb_wr_rec w = dram_bus.writes[i];
      if (in_slots(w.addr, tag) && w.t_aw_valid >= c.t_submit && (w.b_done || !answered)) lines += w.len;
    end
    return lines;
  endfunction

  // Earlier Copies wrote the same slots, so only writes from this Copy's submission count
  task wait_own_tuple(tb_copy_cmd c, int timeout, string what);
    int waited = 0;
    tb_copy_port_rec r = ports.of(c);
    while ((r == null || tuple_lines(c, r.tag, 0) == 0) && !c.cqe_seen && waited < timeout) begin
      @(posedge env.ctl.clk);
      waited++;
      r = ports.of(c);
    end
    if (r == null || tuple_lines(c, r.tag, 0) == 0)
      tb_log::error($sformatf("%s: %s wrote no tuple line in %0d cycles", what, c.name(), timeout));
  endtask

  // Every tuple line written and answered, and no Copy read of the slots open
  function bit verify_over(tb_copy_cmd c, int tag, int lines);
    foreach (dram_bus.open[i]) if (in_slots(dram_bus.open[i].addr, tag)) return 0;
    return tuple_lines(c, tag, 1) >= lines;
  endfunction

  function bit dest_shown(int tag);
    bit [127:0] d = env.be.vif.desc_data;
    return env.be.vif.desc_valid === 1'b1 && d[`SMB_DESC_TYPE] == `SMB_DT_CMD && d[`SMB_DESC_OPC] == `SMB_OPC_COPY &&
        d[`SMB_DESC_COPY_STEP] == 1'b1 && d[`SMB_DESC_TAG] == tag;
  endfunction

  // Note the end of the verify step and the first cycle the destination descriptor shows
  task follow(tb_copy_cmd c, int tag, int lines);
    int waited = 0;
    t_end = -1;
    t_shown = -1;
    while (!c.done && waited < 400000) begin
      @(posedge env.ctl.clk);
      waited++;
      if (t_end < 0 && verify_over(c, tag, lines)) t_end = env.ctl.cycle;
      if (t_shown < 0 && dest_shown(tag)) t_shown = env.ctl.cycle;
    end
  endtask

  // A negative delay at the end of the step counts the tuple lines still unanswered
  task wait_point(int where, int delay, tb_copy_cmd c, int tag, int lines, int timeout, string what);
    int waited = 0;
    while (!c.cqe_seen && waited < timeout &&
           ((where == PARTLY && tuple_lines(c, tag, 1) == 0) || (where == AT_END && delay >= 0 && t_end < 0) ||
            (where == AT_END && delay < 0 && t_end < 0 && tuple_lines(c, tag, 1) < lines + delay) ||
            (where == SHOWN && t_shown < 0))) begin
      @(posedge env.ctl.clk);
      waited++;
    end
    if (waited >= timeout) tb_log::error($sformatf("%s: %s did not get there in %0d cycles", what, c.name(), timeout));
  endtask

  // Drain cycle and age of the last timeout entry in the error log
  function string last_timeout();
    for (int i = rfw.events.size() - 1; i >= 0; i--)
      if (rfw.events[i].data[7:0] == tb_recovery_reg::EV_TIMEOUT)
        return $sformatf(", the last read at cycle %0d with an age of %0d cycles", rfw.events[i].t,
                         rfw.events[i].data[63:32]);
    return "";
  endfunction

  task stop_copy(tb_copy_cmd c, int stop, int sqid, output longint t_stop, input string what);
    t_stop = env.ctl.cycle;
    case (stop)
      ABORT: begin
        direct_abort(c, 1, what);
        if (rfw.answers.size() != 0) t_stop = rfw.answers[$].t_ans;
      end
      DELETION: begin
        delete_sq_direct(sqid, t_stop);
        c.exp_status = '{`SMB_ST_ABORT_SQ_DELETE};
      end
      default: set_timeout(HANDOVER_TIMEOUT, SWEEP_PERIOD);
    endcase
  endtask

  // A Copy on a protected namespace stopped around the end of its verify step while the
  // descriptor port is stalled, then the next command on its tag. A timeout cannot stop
  // the Copy before its destination descriptor is taken, so that case waits out a full
  // sweep at the stalled port first.
  task handover(int stop, int where, int delay);
    int sqid = (stop == DELETION) ? 2 : 1;
    int nsid = tb_urand_range(3, 6);
    int nlbs[$];
    string what = $sformatf("handover %0d, %s %s", handovers, stop_name(stop), where_name(where, delay));
    int timeouts_before = count_code(tb_recovery_reg::EV_TIMEOUT);
    int abort_tags_before = ports.abort_tags;
    int lines;
    int timeouts;
    longint t_stop = -1;
    longint t_release;
    bit [10:0] want;
    tb_copy_cmd c;
    tb_copy_port_rec r;
    tb_cmd next;

    handovers++;

    // Build a Copy of at least two tuple lines
    random_nlbs(tb_urand_range(1, 7), 40, (env.be.ns[nsid-1].lba4k ? 32 : 256) - 16, nlbs);
    nlbs.push_front(15);
    c = make_copy(sqid, nsid, nlbs, tb_chance(30));
    lines = int'((c.sectors_total() * env.be.ns[nsid-1].meta_bytes() + 63) / 64);
    tb_log::info({what, ": ", c.describe()});
    if (stop == TIMEOUT) void'(env.be.copy_fault(1, `SMB_ST_SUCCESS, 0, 1, c.ranges[0].slba));
    if (where == BEFORE) set_timeout(HANDOVER_TIMEOUT, SWEEP_PERIOD);

    // Bring it into its verify step and stall the descriptor port
    first_write = dram_bus.writes.size();
    dram_bus.hold_b = 1;
    submit(c);
    wait_own_tuple(c, 40000, what);
    r = ports.of(c);
    if (r == null || c.cqe_seen) begin
      tb_log::error($sformatf("%s: %s never reached its verify step", what, c.name()));
      release_all();
      wait_done(c, 100000);
      set_timeout(0, SWEEP_PERIOD);
      env.be.clear_copy_faults();
      return;
    end
    fork
      follow(c, r.tag, lines);
    join_none
    env.be.desc_ready_pct = 0;
    env.drv.wait_cycles(tb_urand_range(10, 40));

    // Stop it while its tuple writes wait, or keep a timeout in force there for a full sweep
    if (where == HELD && stop != TIMEOUT) stop_copy(c, stop, sqid, t_stop, what);
    if (stop == TIMEOUT && (where == HELD || where == BEFORE)) begin
      if (where == HELD) stop_copy(c, stop, sqid, t_stop, what);
      env.drv.wait_cycles(HANDOVER_TIMEOUT + SWEEP_CYCLES + 200);
    end
    dram_bus.release_b();
    t_release = env.ctl.cycle;

    // Or stop it at its point after the responses are let go
    if (where == PARTLY || where == AT_END || where == SHOWN) begin
      wait_point(where, delay, c, r.tag, lines, 20000, what);
      if (where == PARTLY && t_end >= 0)
        tb_log::info($sformatf("%s: every tuple write was answered at once, so the stop falls after the step", what));
      if (delay > 0) env.drv.wait_cycles(delay);
      stop_copy(c, stop, sqid, t_stop, what);
    end

    // Hold the port, a full sweep for a timeout, then let it go
    if (stop == TIMEOUT) begin
      wait_point(SHOWN, 0, c, r.tag, lines, 20000, what);
      env.drv.wait_cycles(HANDOVER_TIMEOUT + SWEEP_CYCLES + 200);
      rfw.drain_log();
      if (count_code(tb_recovery_reg::EV_TIMEOUT) != timeouts_before || r.abort_tag_t.size() != 0 || c.cqe_seen)
        tb_log::error($sformatf("%s: %s timed out before its destination descriptor was taken (%0d log entries%s, %0d abort-tags%s)",
                                what, c.name(), count_code(tb_recovery_reg::EV_TIMEOUT) - timeouts_before,
                                last_timeout(), r.abort_tag_t.size(), c.cqe_seen ? ", CQE" : ""));
    end else begin
      env.drv.wait_cycles(tb_urand_range(20, 200));
    end
    ports.unstall();
    if (stop == TIMEOUT) wait_abort_tag(c, HANDOVER_TIMEOUT + 2 * SWEEP_CYCLES + 500, what);
    wait_done(c, 200000);
    if (!c.done) begin
      env.be.release_copy(r.tag, `SMB_ST_SUCCESS);
      wait_done(c, 100000);
    end
    if (stop == DELETION) finish_deletion(sqid, what);
    set_timeout(0, SWEEP_PERIOD);
    env.be.clear_copy_faults();
    env.drv.wait_cycles(300);
    rfw.drain_log();
    tb_log::info($sformatf("%s: responses let go at cycle %0d, verify step over at %0d, destination shown at %0d, stop at %0d, destination taken at %0d, abort-tag at %0d, CQE at %0d",
                           what, t_release, t_end, t_shown, t_stop, r.t_dest,
                           r.abort_tag_t.size() != 0 ? r.abort_tag_t[0] : -1, c.cqe_seen ? c.t_cqe : -1));

    // Status of the stop, or the back end's answer to the timed-out destination
    want = (stop == ABORT) ? `SMB_ST_ABORT_REQUESTED : (stop == DELETION) ? `SMB_ST_ABORT_SQ_DELETE :
        (r.t_dest_cpl >= 0 && r.dest_status != `SMB_ST_SUCCESS) ? r.dest_status : `SMB_ST_INTERNAL_ERROR;
    expect_status(c, want, what);

    // The destination descriptor, if sent, comes before any abort-tag and the CQE
    if (r.t_dest >= 0) begin
      handover_dests++;
      foreach (r.abort_tag_t[i])
        if (r.abort_tag_t[i] < r.t_dest)
          tb_log::error($sformatf("%s: abort-tag at cycle %0d, destination descriptor after it at %0d", what,
                                  r.abort_tag_t[i], r.t_dest));
      if (c.cqe_seen && r.t_dest >= c.t_cqe)
        tb_log::error($sformatf("%s: destination descriptor at cycle %0d, after the CQE at %0d", what, r.t_dest,
                                c.t_cqe));
      if (c.cqe_seen && (r.t_dest_cpl < 0 || r.t_dest_cpl >= c.t_cqe))
        tb_log::error($sformatf("%s: CQE at cycle %0d before the back end completed the destination (%0d)", what,
                                c.t_cqe, r.t_dest_cpl));
    end else if (stop == TIMEOUT) begin
      tb_log::error($sformatf("%s: %s sent no destination descriptor", what, c.name()));
    end
    if (where == HELD && stop != TIMEOUT) check_no_dest(c, what);
    if (stop != TIMEOUT) check_verify_stop(c, r.tag, t_stop, (stop == ABORT) ? ABORT_SLACK : DELETE_SLACK, what);
    timeouts = count_code(tb_recovery_reg::EV_TIMEOUT) - timeouts_before;
    if (timeouts != ((stop == TIMEOUT) ? 1 : 0)) tb_log::error($sformatf("%s: %0d timeout log entries", what, timeouts));

    // The next command on the tag: a Read of the same namespace through the metadata slot
    next = env.make_io(`SMB_OPC_READ, 1, nsid, tb_urand_range(0, env.be.ns[nsid-1].lba4k ? 7 : 31));
    env.drv.submit(next);
    wait_done(next, 100000);
    expect_status(next, `SMB_ST_SUCCESS, {what, ", next command"});
    if (next.tag != r.tag)
      tb_log::error($sformatf("%s: %s took tag %0d, not the Copy's tag %0d", what, next.name(), next.tag, r.tag));

    // One abort-tag at most, none for an SQ deletion, exactly one once the destination was sent
    if (stop == DELETION) check_abort_tags(c, 0, 0, ports.abort_tags - abort_tags_before, what);
    else if (stop == TIMEOUT || r.t_dest >= 0) check_abort_tags(c, 1, 1, ports.abort_tags - abort_tags_before, what);
    else check_abort_tags(c, 0, 1, ports.abort_tags - abort_tags_before, what);
  endtask

  task handover_trials();
    int stops_list[2] = '{ABORT, DELETION};
    fork
      early_watch();
    join_none
    fill_pool();
    foreach (stops_list[s]) begin
      int stop = stops_list[s];
      handover(stop, HELD, 0);
      handover(stop, PARTLY, 0);
      handover(stop, AT_END, -2);
      handover(stop, AT_END, -1);
      handover(stop, AT_END, 0);
      handover(stop, AT_END, 1);
      handover(stop, AT_END, tb_urand_range(2, 6));
      handover(stop, SHOWN, 0);
      handover(stop, SHOWN, tb_urand_range(10, 60));
    end
    // Timeouts with the port held run apart under +HANDOVER_TIMEOUT, a listed known issue
    if ($test$plusargs("HANDOVER_TIMEOUT")) begin
      handover(TIMEOUT, BEFORE, 0);
      handover(TIMEOUT, HELD, 0);
      handover(TIMEOUT, AT_END, 1);
      handover(TIMEOUT, SHOWN, 10);
    end
    release_pool();
    env.be.set_at_once();
  endtask

  virtual task body();
    int steps[6] = '{TB_COPY_WAITING, TB_COPY_LIST, GROUP, TB_COPY_SOURCE, TB_COPY_VERIFY, TB_COPY_DESTINATION};
    start(QUEUES, SQ_SIZE);
    fork
      park_watch();
    join_none
    foreach (steps[s])
      for (int stop = ABORT; stop <= DISABLE && !refused; stop++) trial(steps[s], stop);
    if (!refused) verify_reuse(ABORT);
    if (!refused) verify_reuse(DELETION);
    if (!refused) handover_trials();
    env.drain();
    copy.final_check();
    tb_log::info($sformatf("%0d trials, %0d of them with CC.EN cleared, %0d tag reuses, %0d handovers (%0d with a destination descriptor)",
                           trials, disabled_runs, reuse_runs, handovers, handover_dests));
    if (trials != 24 || reuse_runs != 2 ||
        handovers != ($test$plusargs("HANDOVER_TIMEOUT") ? HANDOVERS : HANDOVERS - 4))
      tb_log::error("not every trial ran");
  endtask
endclass

// Many Copies behind a slow back end under a short command timeout, with one whose
// source the back end answers only after its abort-tag
class test_copy_queue extends tb_copy_stop_test;
  localparam int COPIES = 40;
  localparam int QUEUES = 4;
  localparam int CMD_TIMEOUT = 2000;

  function new(tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    tb_copy_cmd cmds[$];
    tb_copy_cmd stuck;
    tb_copy_port_rec r;
    int timeouts_before;
    int timeouts;
    int waited_long = 0;
    int listed_long = 0;
    int verified_long = 0;
    int stuck_at = tb_urand_range(5, 15);

    start(QUEUES);
    env.be.at_once = 0;
    env.be.lat_min = 200;
    env.be.lat_max = 700;
    env.be.cpl_valid_pct = 100;
    env.be.desc_ready_pct = 100;
    list_bus.read_delay = CMD_TIMEOUT + 200;
    dram_bus.b_delay = CMD_TIMEOUT + 200;
    rfw.drain_log();
    timeouts_before = count_code(tb_recovery_reg::EV_TIMEOUT);
    set_timeout(CMD_TIMEOUT, SWEEP_PERIOD);

    tb_log::info($sformatf("%0d Copies on %0d queues, CMD_TIMEOUT %0d, back end 200 to 700 cycles, entry reads and tuple write responses %0d cycles",
                           COPIES, QUEUES, CMD_TIMEOUT, CMD_TIMEOUT + 200));
    for (int i = 0; i < COPIES; i++) begin
      int nsid = 1 + i % 6;
      tb_copy_cmd c = copy_of(1 + i % QUEUES, nsid, tb_urand_range(1, 12), env.be.ns[nsid-1].pitype != 0 ? 3 : 15,
                              tb_chance(30));
      if (i == stuck_at) begin
        stuck = c;
        void'(env.be.copy_fault(0, `SMB_ST_SUCCESS, 0, 1, c.ranges[0].slba));
        copy.predict(c);
        c.exp_status = '{`SMB_ST_INTERNAL_ERROR};
        tb_log::info($sformatf("%s: the back end answers its source only after the abort-tag", c.name()));
      end
      submit(c);
      cmds.push_back(c);
    end
    foreach (cmds[i]) wait_done(cmds[i], 2000000);
    set_timeout(0, SWEEP_PERIOD);
    rfw.drain_log();

    // Each Copy: success without an abort-tag, or the timed-out one
    foreach (cmds[i]) begin
      tb_copy_cmd c = cmds[i];
      tb_copy_read found[$];
      longint t_fetch = sqe_ar_cycle(c);
      r = ports.of(c);
      list_reads(c, found);
      if (c == stuck) continue;
      check_success(c, "queue");
      if (found.size() != 0 && t_fetch >= 0 && found[0].t_valid - t_fetch > CMD_TIMEOUT) waited_long++;
      if (found.size() != 0 && found[$].t_last - found[0].t_valid > CMD_TIMEOUT) listed_long++;
      if (r != null && r.t_dest >= 0 && env.be.ns[c.nsid-1].pitype != 0 && r.t_dest - r.t_source_cpl > CMD_TIMEOUT)
        verified_long++;
    end
    tb_log::info($sformatf("Copies longer than CMD_TIMEOUT: %0d waiting for their turn, %0d in the list step, %0d in the verify step",
                           waited_long, listed_long, verified_long));
    if (waited_long == 0 || listed_long == 0 || verified_long == 0)
      tb_log::error("no Copy waited, listed or verified for longer than CMD_TIMEOUT");

    r = ports.of(stuck);
    // The back end answers the abort-tag with 0/07h, the first error after the timeout
    expect_status(stuck, `SMB_ST_ABORT_REQUESTED, "timed-out source");
    check_no_dest(stuck, "timed-out source");
    if (r == null || r.abort_tag_t.size() != 1)
      tb_log::error($sformatf("timed-out source: %0d abort-tag descriptors, expected 1", (r == null) ? 0 :
                              r.abort_tag_t.size()));
    else if (r.t_source_cpl < r.abort_tag_t[0])
      tb_log::error($sformatf("timed-out source: completion at cycle %0d before the abort-tag at %0d", r.t_source_cpl,
                              r.abort_tag_t[0]));
    if (ports.abort_tags != 1) tb_log::error($sformatf("%0d abort-tag descriptors at the port, expected 1", ports.abort_tags));
    timeouts = count_code(tb_recovery_reg::EV_TIMEOUT) - timeouts_before;
    if (timeouts != 1) tb_log::error($sformatf("%0d timeout log entries, expected 1", timeouts));

    list_bus.read_delay = 0;
    dram_bus.b_delay = 0;
    env.be.clear_copy_faults();
    env.drain();
    copy.final_check();
  endtask
endclass

// Copies among Reads, Writes and Zone Appends on several queues and namespaces, with
// back-end errors on Copy steps and host read errors on entry lists
class test_copy_mix extends tb_copy_stop_test;
  localparam int COMMANDS = 240;
  localparam int QUEUES = 4;
  localparam int ZONED_NSID = 7;
  localparam int ZSZE = 12;

  int copies;
  int list_errors;
  int be_errors;
  int next_zone;

  function new(tb_env env);
    super.new(env);
  endfunction

  // Plain zoned namespace for the Zone Appends
  function void zoned_ns();
    tb_ns_cfg n = env.be.ns[ZONED_NSID-1];
    n.valid = 1;
    n.size = 64'h1_0000_0000;
    n.lba4k = 0;
    n.ms = 0;
    n.pitype = 0;
    env.zoned_namespace(ZONED_NSID, ZSZE);
  endfunction

  function tb_copy_cmd mixed_copy(int sqid);
    int nsid = tb_urand_range(1, 6);
    tb_copy_cmd c = copy_of(sqid, nsid, tb_urand_range(1, 16), tb_chance(20) ? 63 : 7, tb_chance(35));
    int roll = $urandom % 100;
    copy.predict(c);
    if (roll < 12) begin
      // Fail an entry line once or twice
      int kind = $urandom % 3;
      int count = tb_urand_range(1, 2);
      bit [63:0] a = c.host_addr(tb_urand_range(0, c.entry_bytes() - 1));
      void'(env.host.add_rd_rule({a[63:6], 6'd0}, {a[63:6], 6'd0}, kind, count));
      if (count == 2 && c.exp_status.size() == 1 && c.exp_status[0] == `SMB_ST_SUCCESS)
        c.exp_status = '{`SMB_ST_DATA_XFER_ERROR};
      list_errors++;
      tb_log::info($sformatf("%s: entry line %h fails %0d time%s", c.name(), {a[63:6], 6'd0}, count,
                             count > 1 ? "s" : ""));
    end else if (roll < 24) begin
      // Fail the source or the destination at the back end
      int step = $urandom % 2;
      bit [10:0] st = step ? `SMB_ST_WRITE_FAULT : `SMB_ST_READ_ERROR;
      void'(env.be.copy_fault(step, st, 0, 0, c.ranges[0].slba));
      if (c.exp_status.size() == 1 && c.exp_status[0] == `SMB_ST_SUCCESS) c.exp_status = '{st};
      be_errors++;
      tb_log::info($sformatf("%s: the back end fails its %s with %03h", c.name(), step ? "destination" : "source", st));
    end
    copies++;
    return c;
  endfunction

  virtual task body();
    tb_cmd cmds[$];
    int appends = 0;
    zoned_ns();
    env.drv.cc_css = `SMB_CC_CSS_ALL;
    start(QUEUES);
    env.be.at_once = 0;
    env.be.lat_min = 5;
    env.be.lat_max = 300;
    env.be.desc_ready_pct = 80;
    env.be.cpl_valid_pct = 90;

    for (int i = 0; i < COMMANDS; i++) begin
      int sqid = 1 + $urandom % QUEUES;
      int roll = $urandom % 100;
      tb_cmd c;
      if (roll < 40) begin
        tb_copy_cmd k = mixed_copy(sqid);
        submit(k);
        c = k;
      end else if (roll < 85) begin
        int nsid = tb_urand_range(1, 6);
        c = env.make_io(roll < 62 ? `SMB_OPC_READ : `SMB_OPC_WRITE, sqid, nsid,
                        tb_urand_range(0, env.be.ns[nsid-1].lba4k ? 7 : 63), 4 * tb_urand_range(0, 1023));
        env.drv.submit(c);
      end else begin
        c = env.make_append(sqid, ZONED_NSID, 64'(++next_zone) << ZSZE, tb_urand_range(0, 31));
        env.drv.submit(c);
        appends++;
      end
      cmds.push_back(c);
      while (env.outstanding() >= 48) env.drv.wait_cycles(16);
      if (tb_chance(30)) env.drv.wait_cycles(tb_urand_range(1, 200));
      if ((i + 1) % 40 == 0) tb_log::info($sformatf("%0d of %0d submitted, %0d outstanding", i + 1, COMMANDS,
                                                    env.outstanding()));
    end
    foreach (cmds[i]) wait_done(cmds[i], 400000);
    env.drain();
    rfw.drain_log();
    env.be.clear_copy_faults();
    copy.final_check();
    tb_log::info($sformatf("%0d Copies (%0d with entry read errors, %0d with back-end errors), %0d Zone Appends, %0d others",
                           copies, list_errors, be_errors, appends, cmds.size() - copies - appends));
    if (copies < 40 || list_errors == 0 || be_errors == 0) tb_log::error("too few Copies or faults in the mix");
  endtask
endclass

function automatic tb_test tb_create_copy_stop_test(string name, tb_env env);
  test_copy_stops t_copy_stops;
  test_copy_queue t_copy_queue;
  test_copy_mix t_copy_mix;
  case (name)
    "copy_stops": begin
      t_copy_stops = new(env);
      return t_copy_stops;
    end
    "copy_queue": begin
      t_copy_queue = new(env);
      return t_copy_queue;
    end
    "copy_mix": begin
      t_copy_mix = new(env);
      return t_copy_mix;
    end
    default: return null;
  endcase
endfunction
