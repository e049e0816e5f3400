// Host driver

class tb_host_sq;
  int qid;
  bit [63:0] base;
  int size;
  int cqid;
  int prio;
  int tail;
  int head;
  int rung;
  longint submitted;
  bit created;
  int next_cid;
endclass

class tb_host_cq;
  int qid;
  bit [63:0] base;
  int size;
  int head;
  bit phase;
  int vector;
  bit ien;
  bit created;
  bit hold;
endclass

class tb_host_driver;
  virtual tb_axil_if bar;
  virtual tb_ctl_if ctl;
  tb_mem hmem;
  tb_scoreboard sb;
  tb_ref_model ref_model;
  tb_alloc qalloc;
  tb_alloc dalloc;
  semaphore wlock;
  semaphore rlock;
  tb_host_sq sqs[129];
  tb_host_cq cqs[129];
  tb_cmd by_key[int];
  bit [63:0] msix_base = 64'h0000_00FE_E000_0000;
  int cq_db_delay_max = 20;
  bit batch_doorbells;
  bit [2:0] cc_css;
  bit aborted;

  function new(virtual tb_axil_if bar, virtual tb_ctl_if ctl, tb_mem hmem, tb_scoreboard sb,
               tb_ref_model ref_model);
    this.bar = bar;
    this.ctl = ctl;
    this.hmem = hmem;
    this.sb = sb;
    this.ref_model = ref_model;
    qalloc = new(64'h0000_0001_0000_0000);
    dalloc = new(64'h0000_0040_0000_0000);
    wlock = new(1);
    rlock = new(1);
    foreach (sqs[i]) sqs[i] = new();
    foreach (cqs[i]) cqs[i] = new();
  endfunction

  function void reset_queues();
    foreach (sqs[i]) sqs[i] = new();
    foreach (cqs[i]) cqs[i] = new();
    by_key.delete();
  endfunction

  function void idle_bus();
    bar.awvalid <= 1'b0;
    bar.wvalid <= 1'b0;
    bar.arvalid <= 1'b0;
    bar.bready <= 1'b1;
    bar.rready <= 1'b1;
  endfunction

  // Write one BAR0 register and wait for B
  task bar_write(bit [15:0] addr, bit [31:0] data);
    bit aw_done = 0;
    bit w_done = 0;
    longint mark = ctl.reset_edges;
    wlock.get();

    // Drop a write that waited through a reset, since what it rings is gone
    if (ctl.reset_edges != mark) begin
      wlock.put();
      return;
    end
    if (sb.cov != null) sb.cov.bar_write(addr, data);
    bar.awid <= 4'h1;
    bar.awaddr <= addr;
    bar.awlen <= 8'd0;
    bar.awsize <= 3'd2;
    bar.awburst <= 2'b01;
    bar.awvalid <= 1'b1;
    bar.wdata <= data;
    bar.wstrb <= 4'hF;
    bar.wlast <= 1'b1;
    bar.wvalid <= 1'b1;
    bar.bready <= 1'b1;
    while (!(aw_done && w_done)) begin
      @(posedge bar.clk);
      if (ctl.rst_n !== 1'b1) begin
        idle_bus();
        wlock.put();
        return;
      end
      if (bar.awvalid === 1'b1 && bar.awready === 1'b1) begin
        aw_done = 1;
        bar.awvalid <= 1'b0;
      end
      if (bar.wvalid === 1'b1 && bar.wready === 1'b1) begin
        w_done = 1;
        bar.wvalid <= 1'b0;
      end
    end
    do begin
      @(posedge bar.clk);
      if (ctl.rst_n !== 1'b1) break;
    end while (bar.bvalid !== 1'b1);
    if (ctl.rst_n === 1'b1 && bar.bresp !== 2'b00)
      tb_log::error($sformatf("BAR0 write %h: BRESP %0d", addr, bar.bresp));
    wlock.put();
  endtask

  task bar_read(bit [15:0] addr, output bit [31:0] data);
    rlock.get();
    bar.arid <= 4'h2;
    bar.araddr <= addr;
    bar.arlen <= 8'd0;
    bar.arsize <= 3'd2;
    bar.arburst <= 2'b01;
    bar.arvalid <= 1'b1;
    bar.rready <= 1'b1;
    do begin
      @(posedge bar.clk);
      if (ctl.rst_n !== 1'b1) begin
        idle_bus();
        data = 0;
        rlock.put();
        return;
      end
    end while (bar.arready !== 1'b1);
    bar.arvalid <= 1'b0;
    while (bar.rvalid !== 1'b1) begin
      @(posedge bar.clk);
      if (ctl.rst_n !== 1'b1) break;
    end
    data = bar.rdata;
    if (ctl.rst_n === 1'b1 && (bar.rresp !== 2'b00 || bar.rlast !== 1'b1))
      tb_log::error($sformatf("BAR0 read %h: RRESP %0d RLAST %0d", addr, bar.rresp, bar.rlast));
    rlock.put();
  endtask

  // Write a multi-beat BAR0 burst of full words and wait for B
  task bar_burst_write(bit [15:0] addr, bit [1:0] burst, bit [31:0] data[$]);
    int beat = 0;
    wlock.get();
    bar.awid <= 4'h3;
    bar.awaddr <= addr;
    bar.awlen <= 8'(data.size() - 1);
    bar.awsize <= 3'd2;
    bar.awburst <= burst;
    bar.awvalid <= 1'b1;
    bar.bready <= 1'b1;
    do begin
      @(posedge bar.clk);
    end while (bar.awready !== 1'b1 && ctl.rst_n === 1'b1);
    bar.awvalid <= 1'b0;

    // Send the beats back to back
    while (beat < data.size() && ctl.rst_n === 1'b1) begin
      bar.wdata <= data[beat];
      bar.wstrb <= 4'hF;
      bar.wlast <= (beat == data.size() - 1);
      bar.wvalid <= 1'b1;
      do begin
        @(posedge bar.clk);
      end while (bar.wready !== 1'b1 && ctl.rst_n === 1'b1);
      beat++;
    end
    bar.wvalid <= 1'b0;
    while (bar.bvalid !== 1'b1 && ctl.rst_n === 1'b1) @(posedge bar.clk);
    if (ctl.rst_n === 1'b1 && bar.bresp !== 2'b00)
      tb_log::error($sformatf("BAR0 burst write %h: BRESP %0d", addr, bar.bresp));
    @(posedge bar.clk);
    wlock.put();
  endtask

  // Read a multi-beat BAR0 burst of full words
  task bar_burst_read(bit [15:0] addr, bit [1:0] burst, int beats, output bit [31:0] data[$]);
    data = {};
    rlock.get();
    bar.arid <= 4'h4;
    bar.araddr <= addr;
    bar.arlen <= 8'(beats - 1);
    bar.arsize <= 3'd2;
    bar.arburst <= burst;
    bar.arvalid <= 1'b1;
    bar.rready <= 1'b1;
    do begin
      @(posedge bar.clk);
    end while (bar.arready !== 1'b1 && ctl.rst_n === 1'b1);
    bar.arvalid <= 1'b0;

    // Collect the beats and check the last flag
    while (data.size() < beats && ctl.rst_n === 1'b1) begin
      @(posedge bar.clk);
      if (bar.rvalid === 1'b1) begin
        data.push_back(bar.rdata);
        if (bar.rresp !== 2'b00 || bar.rlast !== (data.size() == beats))
          tb_log::error($sformatf("BAR0 burst read %h beat %0d: RRESP %0d RLAST %0d", addr,
                                  data.size() - 1, bar.rresp, bar.rlast));
      end
    end
    rlock.put();
  endtask

  // Read BAR0 bursts with the next address offered while the previous burst still runs.
  // With align set, a last beat is left waiting until the next address has been offered
  // for a cycle, so the address is taken at the edge that takes that beat.
  task bar_read_pipe(bit [15:0] addr[$], int beats[$], bit [1:0] burst[$], int rready_pct, bit align,
                     output bit [31:0] data[$], output int overlaps);
    int next_ar = 0;
    int cur = 0;
    int got = 0;
    bit offering = 0;
    bit [3:0] ids[$];
    data = {};
    overlaps = 0;
    rlock.get();
    bar.arvalid <= 1'b0;
    bar.rready <= 1'b0;
    @(posedge bar.clk);
    while (cur < addr.size() && ctl.rst_n === 1'b1) begin
      bit ar_taken = 0;
      bit last_taken = 0;
      bit last_waiting = 0;

      // Sample both channels at this edge
      if (bar.arvalid === 1'b1 && bar.arready === 1'b1) begin
        ar_taken = 1;
        offering = 0;
        next_ar++;
      end
      if (bar.rvalid === 1'b1 && bar.rready === 1'b1) begin
        data.push_back(bar.rdata);
        if (bar.rresp !== 2'b00 || bar.rlast !== (got == beats[cur] - 1) || bar.rid !== ids[cur])
          tb_log::error($sformatf("BAR0 read %h beat %0d: RRESP %0d RLAST %0d RID %0d, expected RID %0d", addr[cur],
                                  got, bar.rresp, bar.rlast, bar.rid, ids[cur]));
        got++;
        if (got == beats[cur]) begin
          last_taken = 1;
          cur++;
          got = 0;
        end
      end else if (bar.rvalid === 1'b1 && bar.rlast === 1'b1) last_waiting = 1;
      if (ar_taken && last_taken) overlaps++;

      // Offer the next address at most one burst ahead
      if (!offering && next_ar < addr.size() && next_ar <= cur + 1) begin
        if (!align || next_ar == cur || last_waiting) begin
          ids.push_back(4'(5 + next_ar % 8));
          bar.arid <= 4'(5 + next_ar % 8);
          bar.araddr <= addr[next_ar];
          bar.arlen <= 8'(beats[next_ar] - 1);
          bar.arsize <= 3'd2;
          bar.arburst <= burst[next_ar];
          bar.arvalid <= 1'b1;
          offering = 1;
          bar.rready <= (align && last_waiting) ? 1'b1 : tb_chance(rready_pct);
        end else begin
          bar.arvalid <= 1'b0;
          bar.rready <= (got == beats[cur] - 1) ? 1'b0 : tb_chance(rready_pct);
        end
      end else begin
        if (!offering) bar.arvalid <= 1'b0;
        bar.rready <= tb_chance(rready_pct);
      end
      @(posedge bar.clk);
    end
    bar.arvalid <= 1'b0;
    bar.rready <= 1'b1;
    rlock.put();
  endtask

  task wait_cycles(int n);
    repeat (n) @(posedge bar.clk);
  endtask

  // Program vector v and unmask it
  task msix_setup(int v, bit unmask = 1);
    bit [63:0] addr = msix_base + 64'(16 * v);
    bit [31:0] data = 32'h0000_4000 + 32'(v);
    bar_write(16'(SMB_BAR_MSIX_TABLE + 16 * v), addr[31:0]);
    bar_write(16'(SMB_BAR_MSIX_TABLE + 16 * v + 4), addr[63:32]);
    bar_write(16'(SMB_BAR_MSIX_TABLE + 16 * v + 8), data);
    sb.set_msix(v, addr, data);
    if (unmask) msix_mask(v, 0);
  endtask

  task msix_mask(int v, bit masked);
    if (masked) begin
      sb.msix_masked[v] = 1;
      sb.msix_masked_ever[v] = 1;
    end
    // Clear the model's mask first, since the pending message may follow the write at once
    if (!masked) sb.msix_masked[v] = 0;
    sb.mask_write_start(v, masked);
    bar_write(16'(SMB_BAR_MSIX_TABLE + 16 * v + 12), {31'd0, masked});
    sb.mask_write_done(v);
  endtask

  // Enable the controller with admin queues of the given sizes
  task enable(int asq_size, int acq_size, bit wrr, output bit ok);
    bit [31:0] value;
    bit [63:0] asq = qalloc.pages(asq_size * 64 / 4096 + 1);
    bit [63:0] acq = qalloc.pages(acq_size * 16 / 4096 + 1);
    int waited = 0;
    tb_host_sq s = sqs[0];
    tb_host_cq q = cqs[0];
    s.qid = 0;
    s.base = asq;
    s.size = asq_size;
    s.cqid = 0;
    s.created = 1;
    s.next_cid = 16'h100;
    q.qid = 0;
    q.base = acq;
    q.size = acq_size;
    q.phase = 1;
    q.vector = 0;
    q.ien = 1;
    q.created = 1;
    model_cq(q);
    model_sq(s);
    ref_model.wrr = wrr;
    sb.reads_forbidden = 0;
    sb.writes_forbidden = 0;
    bar_write(16'(SMB_BAR_AQA), {4'd0, 12'(acq_size - 1), 4'd0, 12'(asq_size - 1)});
    bar_write(16'(SMB_BAR_ASQ_LO), asq[31:0]);
    bar_write(16'(SMB_BAR_ASQ_HI), asq[63:32]);
    bar_write(16'(SMB_BAR_ACQ_LO), acq[31:0]);
    bar_write(16'(SMB_BAR_ACQ_HI), acq[63:32]);
    ref_model.cc_css = cc_css;
    bar_write(16'(SMB_BAR_CC), (32'd4 << SMB_CC_IOCQES_SHIFT) | (32'd6 << SMB_CC_IOSQES_SHIFT) |
                                   (32'(wrr) << SMB_CC_AMS_SHIFT) | (32'(cc_css) << SMB_CC_CSS_SHIFT) | SMB_CC_EN_MASK);
    ok = 0;
    while (waited < 20000) begin
      bar_read(16'(SMB_BAR_CSTS), value);
      if (value & SMB_CSTS_RDY_MASK) begin
        ok = 1;
        break;
      end
      wait_cycles(20);
      waited += 20;
    end
    if (!ok) tb_log::error("CSTS.RDY did not rise after CC.EN");
  endtask

  function void model_cq(tb_host_cq q);
    tb_cq_model m = ref_model.cq[q.qid];
    for (int l = 0; l < (q.size * 16 + 63) / 64; l++) hmem.write_line(q.base + 64'(64 * l), '0, '1);
    m.created = 1;
    m.base = q.base;
    m.size = q.size;
    m.tail = 0;
    m.phase = 1;
    m.vector = q.vector;
    m.ien = q.ien;
    m.host_head = 0;
    sb.add_cq(q.qid);
  endfunction

  function void model_sq(tb_host_sq s);
    tb_sq_model m = ref_model.sq[s.qid];
    m.created = 1;
    m.base = s.base;
    m.size = s.size;
    m.cqid = s.cqid;
    m.prio = s.prio;
    m.host_tail = 0;
    m.rung_total = 0;
  endfunction

  function int sq_room(int qid);
    tb_host_sq s = sqs[qid];
    return s.size - 1 - (s.tail - s.head + s.size) % s.size;
  endfunction

  // Place one command in its SQ and ring unless batched
  task submit(tb_cmd c, bit ring = 1);
    tb_host_sq s = sqs[c.sqid];
    if (!s.created) begin
      tb_log::error($sformatf("%s: SQ %0d not created", c.name(), c.sqid));
      return;
    end
    while (sq_room(c.sqid) == 0) wait_cycles(4);
    c.cqid = s.cqid;
    c.slot = s.tail;
    c.sq_seq = s.submitted++;
    c.cid = 16'(s.next_cid);
    s.next_cid = (s.next_cid + 1) % 65536;
    if (c.admin && c.bytes > 0) c.data_key = tb_admin_data_key(c.cid);
    c.urgent = ref_model.wrr && s.prio == 0 && c.sqid != 0;
    if (c.exp_status.size() == 0) ref_model.predict(c);
    hmem.write_line(s.base + 64'(64 * s.tail), c.sqe(), '1);
    s.tail = (s.tail + 1) % s.size;
    c.t_submit = ctl.cycle;
    by_key[c.sqid*65536+c.cid] = c;
    sb.submitted(c);
    if (ring) ring_sq(c.sqid);
  endtask

  task ring_sq(int qid);
    tb_host_sq s = sqs[qid];
    if (s.rung == s.tail) return;
    s.rung = s.tail;
    ref_model.sq[qid].host_tail = s.tail;
    ref_model.sq[qid].rung_total = s.submitted;
    bar_write(16'(SMB_BAR_DB_BASE + 8 * qid), 32'(s.tail));
  endtask

  // Consume completions as the scoreboard reports them
  task cq_service();
    forever begin
      int qid;
      sb.cq_notify.get(qid);
      consume(qid);
    end
  endtask

  task consume(int qid);
    tb_host_cq q = cqs[qid];
    int taken = 0;
    longint mark = ctl.reset_edges;
    if (!q.created || q.hold) return;
    forever begin
      bit [127:0] e;
      bit [511:0] line = hmem.read_line(q.base + 64'(16 * q.head));
      e = line[128*((q.head)%4)+:128];
      if (e[`SMB_CQE_PHASE] != q.phase) break;
      begin
        int sqid = e[`SMB_CQE_SQID];
        if (sqid < 129 && sqs[sqid].created) sqs[sqid].head = e[`SMB_CQE_SQHD];
      end
      q.head = (q.head + 1) % q.size;
      if (q.head == 0) q.phase = !q.phase;
      taken++;
    end
    if (taken > 0) begin
      if (cq_db_delay_max > 0) wait_cycles(tb_urand_range(0, cq_db_delay_max));

      // A reset during the wait has removed the queue, so its head is not rung
      if (ctl.rst_n !== 1'b1 || ctl.reset_edges != mark) return;
      ref_model.cq[qid].host_head = q.head;
      bar_write(16'(SMB_BAR_DB_BASE + 8 * qid + 4), 32'(q.head));
    end
  endtask

  task release_cq(int qid);
    cqs[qid].hold = 0;
    consume(qid);
  endtask

  // Admin command and wait for its CQE
  task admin(tb_cmd c, int timeout = 200000);
    int waited = 0;
    c.admin = 1;
    c.sqid = 0;
    ref_model.predict(c);
    submit(c);
    while (!c.done && waited < timeout) begin
      wait_cycles(10);
      waited += 10;
    end
    if (!c.done) tb_log::error($sformatf("%s: admin command got no CQE", c.name()));
  endtask

  function tb_cmd new_admin(bit [7:0] opc, bit [31:0] cdw10, bit [31:0] cdw11, bit [63:0] prp1 = 0);
    tb_cmd c = new();
    c.admin = 1;
    c.opc = opc;
    c.cdw10 = cdw10;
    c.cdw11 = cdw11;
    c.prp1 = prp1;
    return c;
  endfunction

  task identify(int cns);
    tb_cmd c = new_admin(8'h06, 32'(cns), 0);
    c.to_host = 1;
    c.bytes = 4096;
    c.prp1_off = 0;
    c.pages.push_back(dalloc.page());
    c.prp1 = c.pages[0];
    admin(c);
  endtask

  // Firmware Image Download of a host buffer of one or two pages
  task fw_download(int bytes);
    tb_cmd c = new_admin(8'h11, 32'(bytes / 4 - 1), 0);
    c.bytes = bytes;
    c.prp1_off = 0;
    c.pages.push_back(dalloc.page());
    if (bytes > 4096) c.pages.push_back(dalloc.page());
    c.prp1 = c.pages[0];
    c.prp2 = (bytes > 4096) ? c.pages[1] : 0;
    admin(c);
  endtask

  task create_cq(int qid, int size, int vector, bit ien = 1, bit [10:0] exp = 0);
    tb_cmd c;
    bit [63:0] base = qalloc.pages((size * 16 + 4095) / 4096);
    c = new_admin(8'h05, {16'(size - 1), 16'(qid)}, {16'(vector), 14'd0, ien, 1'b1}, base);
    c.exp_status.push_back(exp);
    c.admin = 1;
    c.sqid = 0;
    submit(c);
    wait_done(c);
    if (c.cqe_seen && c.cqe[123:113] == 0) begin
      tb_host_cq q = cqs[qid];
      q.qid = qid;
      q.base = base;
      q.size = size;
      q.head = 0;
      q.phase = 1;
      q.vector = vector;
      q.ien = ien;
      q.created = 1;
      q.hold = 0;
      model_cq(q);
    end
  endtask

  task create_sq(int qid, int size, int cqid, int prio = 3, bit [10:0] exp = 0);
    tb_cmd c;
    bit [63:0] base = qalloc.pages((size * 64 + 4095) / 4096);
    c = new_admin(8'h01, {16'(size - 1), 16'(qid)}, {16'(cqid), 13'd0, 2'(prio), 1'b1}, base);
    c.exp_status.push_back(exp);
    c.admin = 1;
    c.sqid = 0;
    submit(c);
    wait_done(c);
    if (c.cqe_seen && c.cqe[123:113] == 0) begin
      tb_host_sq s = sqs[qid];
      s.qid = qid;
      s.base = base;
      s.size = size;
      s.cqid = cqid;
      s.prio = prio;
      s.tail = 0;
      s.head = 0;
      s.rung = 0;
      s.submitted = 0;
      s.created = 1;
      s.next_cid = 16'(qid * 256);
      model_sq(s);
    end
  endtask

  task delete_sq(int qid, bit [10:0] exp = 0);
    tb_cmd c = new_admin(8'h00, 32'(qid), 0);
    c.exp_status.push_back(exp);
    c.admin = 1;
    c.sqid = 0;
    submit(c);
    wait_done(c);
    if (c.cqe_seen && c.cqe[123:113] == 0) begin
      sqs[qid].created = 0;
      ref_model.sq[qid].created = 0;
    end
  endtask

  task delete_cq(int qid, bit [10:0] exp = 0);
    tb_cmd c = new_admin(8'h04, 32'(qid), 0);
    c.exp_status.push_back(exp);
    c.admin = 1;
    c.sqid = 0;
    submit(c);
    wait_done(c);
    if (c.cqe_seen && c.cqe[123:113] == 0) begin
      cqs[qid].created = 0;
      sb.remove_cq(qid);
      ref_model.cq[qid].created = 0;
    end
  endtask

  task set_features(bit [7:0] fid, bit [31:0] value);
    tb_cmd c = new_admin(8'h09, 32'(fid), value);
    c.exp_status.push_back(0);
    c.admin = 1;
    c.sqid = 0;
    submit(c);
    wait_done(c);
  endtask

  task wait_done(tb_cmd c, int timeout = 200000);
    int waited = 0;
    while (!c.done && waited < timeout) begin
      wait_cycles(10);
      waited += 10;
    end
    if (!c.done) tb_log::error($sformatf("%s: admin command got no CQE", c.name()));
  endtask
endclass
