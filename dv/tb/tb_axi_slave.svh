// AXI4 512-bit memory slave

class tb_rd_req;
  int id;
  bit [63:0] addr;
  int len;
  int beat;
  longint t_ar;
  longint t_ar_valid;
  longint due;
  bit dropped;
endclass

class tb_wr_rec;
  int id;
  bit [63:0] addr;
  int len;
  bit [511:0] data[$];
  bit [63:0] strb[$];
  longint t_aw;
  longint t_aw_valid;
  longint t_issue;
  longint t_wlast;
  longint t_b;
  longint b_due;
  bit [1:0] resp;
  bit b_done;
  // Filled in by the scoreboard
  int kind;
  int owner;
endclass

// Injection rule over an address range
class tb_err_rule;
  localparam int POISON = 0;
  localparam int SLVERR = 1;
  localparam int DECERR = 2;
  bit [63:0] lo;
  bit [63:0] hi;
  int kind;
  int count;
  int permille;
  int hits;
  longint from_ar;

  function new(bit [63:0] lo, bit [63:0] hi, int kind, int count, int permille = 1000);
    this.lo = lo;
    this.hi = hi;
    this.kind = kind;
    this.count = count;
    this.permille = permille;
  endfunction
endclass

class tb_axi_observer;
  virtual function void on_ar(string name, tb_rd_req r);
  endfunction
  virtual function void on_rbeat(string name, tb_rd_req r, bit [1:0] resp, bit poison);
  endfunction
  virtual function void on_aw(string name, tb_wr_rec w);
  endfunction
  virtual function void on_write(string name, tb_wr_rec w);
  endfunction
  virtual function void on_bresp(string name, tb_wr_rec w);
  endfunction
endclass

class tb_axi_slave;
  string name;
  virtual tb_axi_if vif;
  virtual tb_ctl_if ctl;
  tb_mem mem;
  bit [63:0] addr_mask;
  bit [4:0] id_mask;

  // Knobs
  int rd_lat_min = 20;
  int rd_lat_max = 200;
  int b_lat_min = 2;
  int b_lat_max = 60;
  int arready_pct = 80;
  int awready_pct = 80;
  int wready_pct = 85;
  int rvalid_pct = 90;
  int bvalid_pct = 90;
  bit interleave = 1;
  bit fixed_mode = 0;
  int fixed_lat = 320;
  int id_lat[int];

  // Write address hold
  int aw_hold_id_lo;
  int aw_hold_id_hi;
  bit [63:0] aw_hold_addr_lo;
  bit [63:0] aw_hold_addr_hi;
  bit aw_hold_armed;
  bit aw_holding;
  int aw_held_id;
  bit [63:0] aw_held_addr;
  longint aw_held_since = -1;

  // Injection
  tb_err_rule rd_rules[$];
  tb_err_rule wr_rules[$];

  tb_axi_observer observers[$];
  bit record = 1;
  tb_wr_rec log[$];

  // State
  tb_rd_req rd_q[$];
  tb_rd_req cur;
  bit r_pending;
  tb_wr_rec aw_q[$];
  longint aw_valid_since = -1;
  longint ar_valid_since = -1;
  longint last_aw_t = -2;
  longint last_aw_issue = -1;
  tb_wr_rec b_q[$];
  tb_wr_rec b_cur;
  bit b_pending;
  bit [511:0] wbuf_data[$];
  bit [63:0] wbuf_strb[$];
  bit wbuf_last[$];

  int since_reset;
  int ready_errors;

  // Statistics
  longint rd_bursts;
  longint rd_beats;
  longint wr_bursts;
  longint wr_beats;
  longint rd_outstanding_max;

  function new(string name, virtual tb_axi_if vif, virtual tb_ctl_if ctl, tb_mem mem,
               bit [63:0] addr_mask, bit [4:0] id_mask);
    this.name = name;
    this.vif = vif;
    this.ctl = ctl;
    this.mem = mem;
    this.addr_mask = addr_mask;
    this.id_mask = id_mask;
  endfunction

  function void set_fixed(int latency);
    fixed_mode = 1;
    fixed_lat = latency;
    arready_pct = 100;
    awready_pct = 100;
    wready_pct = 100;
    rvalid_pct = 100;
    bvalid_pct = 100;
    interleave = 0;
    b_lat_min = 1;
    b_lat_max = 1;
  endfunction

  function void set_fast();
    set_fixed(2);
  endfunction

  function void drop_all();
    rd_q.delete();
    aw_q.delete();
    b_q.delete();
    wbuf_data.delete();
    wbuf_strb.delete();
    wbuf_last.delete();
    cur = null;
    b_cur = null;
    r_pending = 0;
    b_pending = 0;
    aw_hold_armed = 0;
    aw_holding = 0;
  endfunction

  // Hold the next write address within the given IDs and addresses on the port until
  // release_aw. Until one is caught, every address waits at least one cycle, because
  // awready for the cycle in which a new address first shows is driven before it is known.
  function void hold_aw(int id_lo, int id_hi, bit [63:0] addr_lo = '0, bit [63:0] addr_hi = '1);
    aw_hold_id_lo = id_lo;
    aw_hold_id_hi = id_hi;
    aw_hold_addr_lo = addr_lo;
    aw_hold_addr_hi = addr_hi;
    aw_hold_armed = 1;
    aw_holding = 0;
    aw_held_since = -1;
  endfunction

  function void release_aw();
    aw_hold_armed = 0;
    aw_holding = 0;
  endfunction

  function bit next_awready(longint now);
    int id = vif.awid & id_mask;
    bit [63:0] addr = vif.awaddr & addr_mask;
    bit waiting = vif.awvalid === 1'b1 && vif.awready !== 1'b1;
    if (aw_holding) return 1'b0;
    if (!aw_hold_armed) return tb_chance(awready_pct);
    if (!waiting) return 1'b0;
    if (id >= aw_hold_id_lo && id <= aw_hold_id_hi && addr >= aw_hold_addr_lo && addr <= aw_hold_addr_hi) begin
      aw_hold_armed = 0;
      aw_holding = 1;
      aw_held_id = id;
      aw_held_addr = addr;
      aw_held_since = now;
      return 1'b0;
    end
    return tb_chance(awready_pct);
  endfunction

  function bit outstanding();
    return rd_q.size() != 0 || aw_q.size() != 0 || b_q.size() != 0 || b_pending;
  endfunction

  function tb_err_rule add_rd_rule(bit [63:0] lo, bit [63:0] hi, int kind, int count, int permille = 1000);
    tb_err_rule r = new(lo, hi, kind, count, permille);
    rd_rules.push_back(r);
    return r;
  endfunction

  function tb_err_rule add_wr_rule(bit [63:0] lo, bit [63:0] hi, int kind, int count, int permille = 1000);
    tb_err_rule r = new(lo, hi, kind, count, permille);
    wr_rules.push_back(r);
    return r;
  endfunction

  // Find an injection for one beat
  // A read rule skips the beats of reads accepted before its from_ar cycle, so that beats
  // still in flight from an earlier attempt cannot use it up.
  function int match_rule(ref tb_err_rule rules[$], input bit [63:0] addr, input longint issued = 0);
    foreach (rules[i]) begin
      if (rules[i].count != 0 && addr >= rules[i].lo && addr <= rules[i].hi && issued >= rules[i].from_ar &&
          int'($urandom % 1000) < rules[i].permille) begin
        if (rules[i].count > 0) rules[i].count--;
        rules[i].hits++;
        return rules[i].kind;
      end
    end
    return -1;
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      if (ctl.rst_n !== 1'b1) begin
        drop_all();
        since_reset = 0;
        aw_valid_since = -1;
        ar_valid_since = -1;
        vif.arready <= 1'b0;
        vif.awready <= 1'b0;
        vif.wready  <= 1'b0;
        vif.rvalid  <= 1'b0;
        vif.bvalid  <= 1'b0;
        vif.ruser   <= 1'b0;
        vif.rlast   <= 1'b0;
        vif.rresp   <= 2'b00;
        vif.rid     <= '0;
        vif.bid     <= '0;
        vif.bresp   <= 2'b00;
        continue;
      end
      step();
    end
  endtask

  function void step();
    longint now = ctl.cycle;

    // Check the master never holds back read data or write responses
    if (since_reset++ > 0 && (vif.rready !== 1'b1 || vif.bready !== 1'b1) && ready_errors++ < 3)
      tb_log::error($sformatf("%s: RREADY %b BREADY %b outside reset", name, vif.rready, vif.bready));

    // Sample handshakes of the cycle that just ended
    if (vif.arvalid === 1'b1 && ar_valid_since < 0) ar_valid_since = now;
    if (vif.arvalid === 1'b1 && vif.arready === 1'b1) accept_ar(now);
    if (vif.awvalid === 1'b1 && aw_valid_since < 0) aw_valid_since = now;
    if (vif.awvalid === 1'b1 && vif.awready === 1'b1) accept_aw(now);
    if (vif.wvalid === 1'b1 && vif.wready === 1'b1) begin
      wbuf_data.push_back(vif.wdata);
      wbuf_strb.push_back(vif.wstrb);
      wbuf_last.push_back(vif.wlast);
    end
    if (r_pending && vif.rready === 1'b1) finish_rbeat();
    if (b_pending && vif.bready === 1'b1) finish_b(now);

    // Pair W beats with bursts in AW order
    while (wbuf_data.size() != 0 && aw_q.size() != 0) take_wbeat(now);

    drive_r(now);
    drive_b(now);

    vif.arready <= tb_chance(arready_pct);
    vif.awready <= next_awready(now);
    vif.wready  <= tb_chance(wready_pct);
  endfunction

  function void accept_ar(longint now);
    tb_rd_req r = new();
    r.id   = vif.arid & id_mask;
    r.addr = vif.araddr & addr_mask;
    r.len  = vif.arlen + 1;
    r.t_ar = now;
    r.t_ar_valid = ar_valid_since;
    ar_valid_since = -1;
    if (id_lat.exists(r.id)) r.due = now + id_lat[r.id];
    else r.due = now + (fixed_mode ? fixed_lat : tb_urand_range(rd_lat_min, rd_lat_max));
    if (vif.arsize !== 3'd6 || vif.arburst !== 2'b01)
      tb_log::error($sformatf("%s: AR size %0d burst %0d, expected INCR of 64 bytes", name,
                              vif.arsize, vif.arburst));
    if (r.addr[11:0] + 64 * r.len > 4096 + r.addr[5:0])
      tb_log::error($sformatf("%s: AR addr %h len %0d crosses 4 KiB", name, r.addr, r.len));
    rd_q.push_back(r);
    rd_bursts++;
    if (rd_q.size() > rd_outstanding_max) rd_outstanding_max = rd_q.size();
    foreach (observers[i]) observers[i].on_ar(name, r);
  endfunction

  function void accept_aw(longint now);
    tb_wr_rec w = new();
    w.id = vif.awid & id_mask;
    w.addr = vif.awaddr & addr_mask;
    w.len = vif.awlen + 1;
    w.t_aw = now;
    w.t_aw_valid = aw_valid_since;
    aw_valid_since = -1;
    // An address shown in the cycle after the previous handshake waited in the block's
    // queue behind it, so it counts as issued when the previous one was shown
    w.t_issue = (w.t_aw_valid == last_aw_t + 1) ? last_aw_issue : w.t_aw_valid;
    last_aw_t = now;
    last_aw_issue = w.t_aw_valid;
    w.owner = -1;
    if (vif.awsize !== 3'd6 || vif.awburst !== 2'b01)
      tb_log::error($sformatf("%s: AW size %0d burst %0d, expected INCR of 64 bytes", name,
                              vif.awsize, vif.awburst));
    if (w.addr[11:0] + 64 * w.len > 4096 + w.addr[5:0])
      tb_log::error($sformatf("%s: AW addr %h len %0d crosses 4 KiB", name, w.addr, w.len));
    aw_q.push_back(w);
    foreach (observers[i]) observers[i].on_aw(name, w);
  endfunction

  function void take_wbeat(longint now);
    tb_wr_rec w = aw_q[0];
    bit [511:0] data = wbuf_data.pop_front();
    bit [63:0] strb = wbuf_strb.pop_front();
    bit last = wbuf_last.pop_front();
    bit [63:0] line_addr = {w.addr[63:6], 6'd0} + 64 * w.data.size();
    bit [511:0] seen;
    if (name == "host" && w.id >= 16 && w.id < 20 && strb[0] && tb_fault::fire(tb_fault::READ_DATA)) data[0] ^= 1'b1;
    if (name == "host" && w.id == 20 && $countones(strb) == 4 && tb_fault::fire(tb_fault::MSIX_DATA)) data ^= {512{1'b1}};
    if (name == "dram" && w.id == 0 && tb_fault::fire(tb_fault::DRAM_DATA)) data[7] ^= 1'b1;
    mem.write_line(line_addr, data, strb);

    // Corrupt only the reported copy of a CQE, so the host still consumes the real one
    seen = data;
    for (int k = 0; k < 4; k++) begin
      if (name != "host" || w.id != 20 || $countones(strb) != 16 || !strb[16*k]) continue;
      if (tb_fault::fire(tb_fault::CQE_PHASE)) seen[128*k+112] ^= 1'b1;
      if (tb_fault::fire(tb_fault::CQE_CID)) seen[128*k+96] ^= 1'b1;
      if (tb_fault::fire(tb_fault::CQE_STATUS)) seen[128*k+114] ^= 1'b1;
    end
    w.data.push_back(seen);
    w.strb.push_back(strb);
    wr_beats++;
    if (last != (w.data.size() == w.len))
      tb_log::error($sformatf("%s: WLAST %0d on beat %0d of %0d (addr %h id %0d)", name, last,
                              w.data.size(), w.len, w.addr, w.id));
    if (w.data.size() == w.len) begin
      int kind;
      void'(aw_q.pop_front());
      w.t_wlast = now;
      w.b_due = now + (fixed_mode ? 1 : tb_urand_range(b_lat_min, b_lat_max));
      w.resp = 2'b00;
      kind = match_rule(wr_rules, w.addr);
      if (kind == tb_err_rule::SLVERR) w.resp = 2'b10;
      if (kind == tb_err_rule::DECERR) w.resp = 2'b11;
      wr_bursts++;
      b_q.push_back(w);
      if (record) log.push_back(w);
      foreach (observers[i]) observers[i].on_write(name, w);
    end
  endfunction

  // Pick the next R beat from the oldest due request of each ID
  function void drive_r(longint now);
    bit [511:0] data;
    bit [1:0] resp;
    bit poison;
    int kind;
    bit [63:0] line_addr;

    if (r_pending) return;
    vif.rvalid <= 1'b0;
    if (rd_q.size() == 0) return;
    if (!tb_chance(rvalid_pct)) return;

    if (cur == null || !interleave) begin
      if (cur == null) cur = pick_read(now);
    end else begin
      cur = pick_read(now);
    end
    if (cur == null) return;

    line_addr = {cur.addr[63:6], 6'd0} + 64 * cur.beat;
    data = mem.read_line(line_addr);
    resp = 2'b00;
    poison = 1'b0;
    kind = match_rule(rd_rules, line_addr, cur.t_ar);
    if (kind == tb_err_rule::POISON) poison = 1'b1;
    if (kind == tb_err_rule::SLVERR) resp = 2'b10;
    if (kind == tb_err_rule::DECERR) resp = 2'b11;
    if (kind >= 0) data = tb_pattern_line(64'hBAD0_0000_0000 ^ line_addr ^ now);
    vif.rvalid <= 1'b1;
    vif.rid <= 5'(cur.id);
    vif.rdata <= data;
    vif.rresp <= resp;
    vif.ruser <= poison;
    vif.rlast <= (cur.beat == cur.len - 1);
    r_pending = 1;
    foreach (observers[i]) observers[i].on_rbeat(name, cur, resp, poison);
  endfunction

  function tb_rd_req pick_read(longint now);
    tb_rd_req cand[$];
    bit seen[int];
    foreach (rd_q[i]) begin
      if (seen.exists(rd_q[i].id)) continue;
      seen[rd_q[i].id] = 1;
      if (rd_q[i].due <= now) begin
        if (fixed_mode) return rd_q[i];
        cand.push_back(rd_q[i]);
      end
    end
    if (cand.size() == 0) return null;
    if (!interleave) begin
      tb_rd_req best = cand[0];
      foreach (cand[i]) if (cand[i].due < best.due) best = cand[i];
      return best;
    end
    return cand[$urandom%cand.size()];
  endfunction

  function void finish_rbeat();
    r_pending = 0;
    rd_beats++;
    cur.beat++;
    if (cur.beat == cur.len) begin
      foreach (rd_q[i]) begin
        if (rd_q[i] == cur) begin
          rd_q.delete(i);
          break;
        end
      end
      cur = null;
    end
  endfunction

  function void drive_b(longint now);
    if (b_pending) return;
    vif.bvalid <= 1'b0;
    if (b_q.size() == 0 || !tb_chance(bvalid_pct)) return;
    begin
      int pick = -1;
      bit seen[int];
      foreach (b_q[i]) begin
        if (seen.exists(b_q[i].id)) continue;
        seen[b_q[i].id] = 1;
        if (b_q[i].b_due <= now) begin
          if (pick < 0 || (!fixed_mode && tb_chance(50))) pick = i;
          if (fixed_mode) break;
        end
      end
      if (pick < 0) return;
      b_cur = b_q[pick];
      b_q.delete(pick);
    end
    vif.bvalid <= 1'b1;
    vif.bid <= 5'(b_cur.id);
    vif.bresp <= b_cur.resp;
    b_pending = 1;
  endfunction

  function void finish_b(longint now);
    b_pending = 0;
    b_cur.t_b = now;
    if (name == "host" && b_cur.id >= 16 && b_cur.id < 20 && tb_fault::fire(tb_fault::LATE_B)) b_cur.t_b = now + 100000;
    b_cur.b_done = 1;
    foreach (observers[i]) observers[i].on_bresp(name, b_cur);
    b_cur = null;
  endfunction
endclass
