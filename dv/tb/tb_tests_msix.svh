// MSI-X masking tests

// MSI-X Enable, Function Mask and vector masks changed while CQEs are posted
class test_msix_enable_mask extends tb_traffic_test;
  localparam int ROUNDS = 6;
  localparam int SETTLE = 500;
  localparam int UNIT = 40000;
  localparam int COAL_THRESHOLD = 3;
  localparam int COAL_TIME = 2;
  localparam int PORT_KINDS = 7;
  int vectors[$];
  int plain[$];
  bit port_enable = 1;
  bit port_func_mask = 0;
  bit traffic_done;
  int port_actions[PORT_KINDS];
  int table_writes;
  int table_writes_after_cqe;
  int pba_checks;
  int unsure_bits;

  function new(tb_env env);
    super.new(env);
    watchdog = 1_000_000;
    max_nlb_512 = 7;
    max_nlb_4k = 1;

    // CQ q is on vector q for q up to 7, then on vectors 0, 40 and 99
    vectors = '{1, 2, 3, 4, 5, 6, 7, 0, 40, 99};
    plain = '{2, 4, 6, 99};
  endfunction

  // Drive both port bits from the next edge on
  task drive_port(bit enable, bit func_mask);
    @(posedge env.ctl.clk);
    env.ctl.cfg_msix_enable <= enable;
    env.ctl.cfg_msix_func_mask <= func_mask;
    port_enable = enable;
    port_func_mask = func_mask;
  endtask

  function bit port_open();
    return port_enable && !port_func_mask;
  endfunction

  // Wait for a CQE write address to be taken on the host port, and give its vector
  task wait_cqe_aw(int timeout, output int vector);
    vector = -1;
    for (int waited = 0; waited < timeout; waited++) begin
      bit [63:0] pfn;
      @(posedge env.ctl.clk);
      pfn = env.host.vif.awaddr >> 12;
      if (env.host.vif.awvalid === 1'b1 && env.host.vif.awready === 1'b1 &&
          env.host.vif.awid === 5'(`SMB_ID_CQ) && env.sb.cq_page.exists(pfn)) begin
        vector = env.sb.ref_model.cq[env.sb.cq_page[pfn]].vector;
        return;
      end
    end
  endtask

  task port_action(int kind);
    bit enable = port_enable;
    bit func_mask = port_func_mask;
    port_actions[kind]++;
    case (kind)
      0: drive_port(enable, !func_mask);
      1: drive_port(!enable, func_mask);
      2: drive_port(0, 1);
      3: drive_port(1, 0);
      4: drive_port(!enable, !func_mask);
      5: begin
        // Open or close the function for one to three cycles only
        if (!port_open()) drive_port(1, 0);
        else if (tb_chance(50)) drive_port(1, 1);
        else drive_port(0, 0);
        repeat (tb_urand_range(0, 2)) @(posedge env.ctl.clk);
        drive_port(enable, func_mask);
      end
      default: begin
        int vector;
        // Close the function just after a CQE write, while its message is on the way
        if (!port_open()) drive_port(1, 0);
        wait_cqe_aw(3000, vector);
        repeat (tb_urand_range(0, 3)) @(posedge env.ctl.clk);
        case ($urandom % 3)
          0: drive_port(1, 1);
          1: drive_port(0, 0);
          default: drive_port(0, 1);
        endcase
      end
    endcase
  endtask

  task toggle_port();
    while (!traffic_done) begin
      env.drv.wait_cycles(tb_chance(25) ? tb_urand_range(1, 3) : tb_urand_range(20, 400));
      if (traffic_done) break;
      port_action($urandom % PORT_KINDS);
    end
  endtask

  task toggle_vectors();
    while (!traffic_done) begin
      int v = vectors[$urandom%vectors.size()];
      env.drv.wait_cycles(tb_urand_range(20, 500));
      if (traffic_done) break;

      // Mask the vector of a CQE just written, or flip a random one
      if (tb_chance(30)) begin
        wait_cqe_aw(3000, v);
        if (v < 0 || env.sb.msix_masked[v]) continue;
        env.drv.msix_mask(v, 1);
        table_writes_after_cqe++;
      end else begin
        env.drv.msix_mask(v, !env.sb.msix_masked[v]);
      end
      table_writes++;
    end
  endtask

  // Read the PBA once everything has settled and compare it with the model
  task check_pba(string when);
    bit [31:0] words[4];
    int unsure;
    int count;
    env.drv.wait_cycles(SETTLE);
    for (int k = 0; k < 4; k++) env.drv.bar_read(16'(SMB_BAR_MSIX_PBA + 4 * k), words[k]);
    count = env.sb.check_pba(words, when, unsure);
    pba_checks++;
    unsure_bits += unsure;
    tb_log::info($sformatf("%s: PBA %h_%h_%h_%h, %0d pending, %0d left open by the coalescing timer, %0d messages",
                           when, words[3], words[2], words[1], words[0], count, unsure, env.sb.msix_total));
  endtask

  task unmask_all();
    foreach (vectors[i]) if (env.sb.msix_masked[vectors[i]]) env.drv.msix_mask(vectors[i], 0);
  endtask

  // Leave bits pending with the function closed, then open it in steps
  task pending_steps(int round);
    string name = $sformatf("round %0d", round);
    case (round % 3)
      0: drive_port(1, 1);
      1: drive_port(0, 0);
      default: drive_port(0, 1);
    endcase
    run_traffic(20, 0);
    env.drain();
    check_pba({name, ", closed with bits pending"});

    case (round % 3)
      0: begin
        drive_port(0, 1);
        env.drv.wait_cycles(100);
        drive_port(0, 0);
        check_pba({name, ", function unmasked while MSI-X is disabled"});
        drive_port(1, 1);
        check_pba({name, ", enabled and masked in one cycle"});
        drive_port(1, 0);
      end
      1: begin
        drive_port(0, 1);
        drive_port(1, 0);
        drive_port(0, 1);
        check_pba({name, ", opened for one cycle"});
        drive_port(1, 0);
        repeat (2) @(posedge env.ctl.clk);
        drive_port(1, 1);
        check_pba({name, ", opened for three cycles"});
        drive_port(1, 0);
      end
      default: begin
        drive_port(1, 0);
      end
    endcase
    check_pba({name, ", open with the vectors masked in the table still pending"});
    unmask_all();
    check_pba({name, ", every vector unmasked"});
  endtask

  virtual task body();
    env.hw_reset();
    env.host.awready_pct = 70;
    env.bringup(0, 8);
    env.msix_exact = 0;
    env.drv.msix_setup(40);
    env.drv.msix_setup(99);
    env.drv.set_features(8'h08, {16'd0, 8'(COAL_TIME), 8'(COAL_THRESHOLD)});
    foreach (plain[i]) env.drv.set_features(8'h09, {15'd0, 1'b1, 16'(plain[i])});
    env.sb.coal_thr = COAL_THRESHOLD;
    env.sb.coal_time = COAL_TIME;
    foreach (vectors[i]) env.sb.coal_vec[vectors[i]] = vectors[i] != 0;
    foreach (plain[i]) env.sb.coal_vec[plain[i]] = 0;
    for (int q = 1; q <= vectors.size(); q++) begin
      env.drv.create_cq(q, 64, vectors[q-1]);
      env.drv.create_sq(q, 64, q);
      queues.push_back(q);
    end
    tb_log::info($sformatf("%0d I/O queue pairs on vectors 0 to 7, 40 and 99, coalescing all but 0, 2, 4, 6 and 99",
                           vectors.size()));

    for (int round = 1; round <= ROUNDS; round++) begin
      tb_log::info($sformatf("round %0d: traffic with MSI-X Enable, Function Mask and vector masks changing",
                             round));
      traffic_done = 0;
      fork
        begin
          run_traffic(80, 30);
          env.drain();
          traffic_done = 1;
        end
        toggle_port();
        toggle_vectors();
      join
      check_pba($sformatf("round %0d, after traffic (enable %0d, function mask %0d)", round, port_enable,
                          port_func_mask));
      pending_steps(round);
    end

    tb_log::info("waiting out the aggregation time with every vector open");
    env.drv.wait_cycles(COAL_TIME * UNIT + 2000);
    check_pba("after the aggregation time");

    tb_log::info($sformatf("port changes: %0d function mask, %0d enable, %0d both closed, %0d both open, %0d both flipped, %0d short, %0d after a CQE",
                           port_actions[0], port_actions[1], port_actions[2], port_actions[3], port_actions[4],
                           port_actions[5], port_actions[6]));
    tb_log::info($sformatf("%0d vector mask writes (%0d just after a CQE), %0d PBA reads, %0d bits left open by the coalescing timer",
                           table_writes, table_writes_after_cqe, pba_checks, unsure_bits));
    tb_log::info($sformatf("messages issued 0, 1 and 2 cycles after the function closed: %0d, %0d, %0d; within two cycles of a vector mask write: %0d",
                           env.sb.port_grace[0], env.sb.port_grace[1], env.sb.port_grace[2], env.sb.table_grace));
  endtask
endclass

// A vector masked over BAR0 while its messages wait behind long Read data writes
class test_msix_vector_mask extends tb_traffic_test;
  localparam int VECTOR = 5;
  localparam int ROUNDS = 4;
  localparam int SMALL_BEFORE = 6;
  localparam int SMALL_AFTER = 4;
  localparam int SETTLE = 500;
  localparam int UNMASK_WAIT = 400;
  localparam int HOLD_TRIES = 10;
  localparam int HOLD_WAIT = 2000;
  localparam int BACKLOG_WAIT = 400;

  bit [63:0] message_line;
  bit [15:0] control_addr;

  // Host port as the block shows it
  bit masked;
  bit mask_aw_seen;
  longint mask_b = -1;
  longint unmask_start = -1;
  int unannounced;
  int cqes_shown;
  int messages;
  int messages_after_unmask;
  int data_bursts;
  int waiting_at_mask;
  int held_rounds;
  int data_holds;

  function new(tb_env env);
    super.new(env);
    watchdog = 2_000_000;
  endfunction

  // Note every write address the first cycle it is shown, and the masking write's response
  task watch_ports();
    bit aw_waiting = 0;
    forever begin
      @(posedge env.ctl.clk);
      if (env.ctl.rst_n !== 1'b1) begin
        aw_waiting = 0;
        continue;
      end
      if (env.host.vif.awvalid === 1'b1 && !aw_waiting) shown(env.host.vif.awaddr, env.host.vif.awid);
      aw_waiting = env.host.vif.awvalid === 1'b1 && env.host.vif.awready !== 1'b1;

      if (mask_aw_seen && mask_b < 0 && env.drv.bar.bvalid === 1'b1) begin
        mask_b = env.ctl.cycle;
        if (unannounced > 0) waiting_at_mask++;
      end
      if (masked && env.drv.bar.awvalid === 1'b1 && env.drv.bar.awready === 1'b1 &&
          env.drv.bar.awaddr == control_addr)
        mask_aw_seen = 1;
    end
  endtask

  function void shown(bit [63:0] addr, bit [4:0] id);
    bit [63:0] pfn = addr >> 12;
    if (id >= 16 && id < 20) data_bursts++;
    if (id != `SMB_ID_CQ) return;
    if (env.sb.cq_page.exists(pfn)) begin
      if (env.sb.cq_page[pfn] == 1) begin
        unannounced++;
        cqes_shown++;
      end
      return;
    end
    if (addr[63:6] != message_line[63:6]) return;

    // One message per CQE at most, so CQE, CQE, message, message is allowed
    messages++;
    if (messages > cqes_shown)
      tb_log::error($sformatf("vector %0d: message %0d shown after only %0d CQEs of CQ 1", VECTOR,
                              messages, cqes_shown));
    unannounced = 0;
    if (masked && mask_b >= 0 && env.ctl.cycle > mask_b)
      tb_log::error($sformatf("vector %0d: message shown at cycle %0d, after the response of the masking write at cycle %0d",
                              VECTOR, env.ctl.cycle, mask_b));
    if (!masked && unmask_start >= 0) messages_after_unmask++;
  endfunction

  task read_pba_bit(output bit pending);
    bit [31:0] word;
    env.drv.bar_read(16'(SMB_BAR_MSIX_PBA + 4 * (VECTOR / 32)), word);
    pending = word[VECTOR%32];
  endtask

  // Compare the whole PBA with the reference model
  task check_pba(string when);
    bit [31:0] words[4];
    int unsure;
    for (int k = 0; k < 4; k++) env.drv.bar_read(16'(SMB_BAR_MSIX_PBA + 4 * k), words[k]);
    void'(env.sb.check_pba(words, when, unsure));
  endtask

  task submit_small(int count);
    for (int i = 0; i < count; i++) begin
      env.drv.submit(env.make_io(tb_chance(50) ? `SMB_OPC_WRITE : `SMB_OPC_FLUSH, 1, 1, 0));
      env.drv.wait_cycles(tb_urand_range(5, 60));
    end
  endtask

  // Wait for a CQE of CQ 1 to be shown with its message still to come
  task wait_unannounced(int timeout);
    for (int waited = 0; waited < timeout && unannounced == 0; waited++) @(posedge env.ctl.clk);
  endtask

  // Stop the host port at a Read data address while a message of the vector is due behind it
  task hold_behind_data(string name);
    bit [63:0] cq_lo = env.drv.cqs[1].base;
    bit [63:0] cq_hi = cq_lo + 64'(16 * env.drv.cqs[1].size - 1);
    for (int attempt = 1; attempt <= HOLD_TRIES; attempt++) begin
      int bursts_before = data_bursts;
      if (attempt > 1) tb_log::info($sformatf("%s: try %0d at holding a message behind Read data", name, attempt));

      // Hold the next CQE of CQ 1 on the port while the Read data writes queue up behind it
      env.host.hold_aw(`SMB_ID_CQ, `SMB_ID_CQ, cq_lo, cq_hi);
      submit_small(1);
      for (int waited = 0; waited < HOLD_WAIT && !env.host.aw_holding; waited++) @(posedge env.ctl.clk);
      if (env.host.aw_holding) begin
        env.drv.wait_cycles(BACKLOG_WAIT);

        // Let the CQE go and catch the Read data address shown ahead of its message
        env.host.hold_aw(`SMB_ID_D2H0, `SMB_ID_D2H0 + 3);
        for (int waited = 0; waited < HOLD_WAIT && !env.host.aw_holding && unannounced > 0; waited++)
          @(posedge env.ctl.clk);

        // The port is frozen once held, so the count of CQEs without a message is final
        @(posedge env.ctl.clk);
        if (env.host.aw_holding && unannounced > 0) begin
          data_holds++;
          tb_log::info($sformatf("%s: host port held at the Read data write of ID %0d to %h from cycle %0d, %0d CQEs of CQ 1 unannounced",
                                 name, env.host.aw_held_id, env.host.aw_held_addr, env.host.aw_held_since,
                                 unannounced));
          return;
        end
      end
      env.host.release_aw();

      // Start another Read if the data has run out
      if (data_bursts == bursts_before) env.drv.submit(env.make_io(`SMB_OPC_READ, 2, 2, 31));
    end
    tb_log::error($sformatf("%s: no Read data address held with a message of vector %0d due", name, VECTOR));
  endtask

  task run_round(int round);
    bit pending;
    int bursts_before = data_bursts;
    int held;
    string name = $sformatf("round %0d", round);

    // Slow the host's write channel so the Read data writes queue ahead of the messages
    env.host.awready_pct = 30;
    env.host.wready_pct = 30;
    for (int q = 2; q <= 3; q++) env.drv.submit(env.make_io(`SMB_OPC_READ, q, 2, 31));
    for (int waited = 0; waited < 20000 && data_bursts < bursts_before + 4; waited++) @(posedge env.ctl.clk);
    submit_small(SMALL_BEFORE);
    wait_unannounced(5000);
    hold_behind_data(name);

    // Mask the vector with a message due, then let the port go
    tb_log::info($sformatf("%s: masking vector %0d with %0d CQEs of CQ 1 unannounced", name, VECTOR, unannounced));
    masked = 1;
    mask_aw_seen = 0;
    mask_b = -1;
    unmask_start = -1;
    env.drv.msix_mask(VECTOR, 1);
    env.host.release_aw();
    submit_small(SMALL_AFTER);
    env.drain();
    env.host.awready_pct = 100;
    env.host.wready_pct = 100;
    env.drv.wait_cycles(SETTLE);

    // Every CQE since the last message is held in the PBA
    held = unannounced;
    read_pba_bit(pending);
    tb_log::info($sformatf("%s: response of the masking write at cycle %0d, %0d CQEs held, PBA bit %0d", name, mask_b,
                           held, pending));
    if (mask_b < 0) tb_log::error($sformatf("%s: no response seen for the masking write", name));
    if (pending != (held > 0))
      tb_log::error($sformatf("%s: PBA bit of vector %0d is %0d with %0d CQEs held", name, VECTOR, pending, held));
    if (held > 0) held_rounds++;
    check_pba({name, ", vector masked"});

    // Unmasking sends one message for all of them and clears the bit
    messages_after_unmask = 0;
    unmask_start = env.ctl.cycle;
    masked = 0;
    env.drv.msix_mask(VECTOR, 0);
    env.drv.wait_cycles(UNMASK_WAIT);
    read_pba_bit(pending);
    if (messages_after_unmask != (held > 0 ? 1 : 0))
      tb_log::error($sformatf("%s: %0d messages after unmasking with %0d CQEs held, expected %0d", name,
                              messages_after_unmask, held, held > 0 ? 1 : 0));
    if (pending) tb_log::error($sformatf("%s: PBA bit of vector %0d still set after unmasking", name, VECTOR));
    if (unannounced != 0)
      tb_log::error($sformatf("%s: %0d CQEs of CQ 1 unannounced after unmasking", name, unannounced));
    check_pba({name, ", vector unmasked"});
  endtask

  virtual task body();
    env.hw_reset();
    env.bringup(0, 8);
    message_line = env.drv.msix_base + 64'(16 * VECTOR);
    control_addr = 16'(SMB_BAR_MSIX_TABLE + 16 * VECTOR + 12);
    env.drv.create_cq(1, 64, VECTOR);
    env.drv.create_sq(1, 64, 1);
    for (int q = 2; q <= 3; q++) begin
      env.drv.create_cq(q, 64, 1);
      env.drv.create_sq(q, 64, q);
    end
    tb_log::info($sformatf("CQ 1 on vector %0d, CQs 2 and 3 on vector 1 for 128 KiB Reads", VECTOR));
    fork
      watch_ports();
    join_none

    for (int round = 1; round <= ROUNDS; round++) run_round(round);

    tb_log::info($sformatf("%0d messages of vector %0d, %0d masks with a CQE unannounced at the response, %0d rounds with messages held, %0d held behind Read data",
                           messages, VECTOR, waiting_at_mask, held_rounds, data_holds));
    if (waiting_at_mask == 0) tb_log::error("no mask arrived while a message of its vector was due");
    if (held_rounds == 0) tb_log::error("no round held a message in the PBA");
  endtask
endclass

// CQE writes and messages on the host port
class tb_msix_port_watch extends tb_axi_observer;
  tb_scoreboard sb;
  tb_wr_rec cqes[int][$];
  tb_wr_rec messages[int][$];
  tb_wr_rec message_addresses[$];

  function new(tb_scoreboard sb);
    this.sb = sb;
  endfunction

  virtual function void on_aw(string name, tb_wr_rec w);
    bit [63:0] pfn = w.addr >> 12;
    if (w.id != `SMB_ID_CQ) return;
    if (sb.cq_page.exists(pfn)) cqes[sb.cq_page[pfn]].push_back(w);
    else message_addresses.push_back(w);
  endfunction

  // Tell a message's vector by its strobes, once its data beat is in
  virtual function void on_write(string name, tb_wr_rec w);
    bit [63:0] addr;
    if (w.id != `SMB_ID_CQ || sb.cq_page.exists(w.addr >> 12)) return;
    addr = {w.addr[63:6], 6'd0} + 64'(sb.find_first_lane(w.strb[0]));
    if (sb.msix_vec.exists(addr)) messages[sb.msix_vec[addr]].push_back(w);
  endfunction

  function int cqe_count(int qid);
    return cqes.exists(qid) ? cqes[qid].size() : 0;
  endfunction

  // Messages of vector v first shown at or after the given cycle
  function void messages_since(int v, longint since, output tb_wr_rec found[$]);
    found.delete();
    if (!messages.exists(v)) return;
    foreach (messages[v][i]) if (messages[v][i].t_aw_valid >= since) found.push_back(messages[v][i]);
  endfunction
endclass

// Firmware hook that completes a Keep Alive once the test opens the gate
class tb_msix_admin_gate extends tb_fw_hook;
  localparam bit [7:0] KEEP_ALIVE = 8'h18;
  virtual tb_ctl_if ctl;
  bit closed;
  bit waiting;

  function new(virtual tb_ctl_if ctl);
    this.ctl = ctl;
  endfunction

  virtual function bit claims(bit [7:0] opc, bit [31:0] dw[16]);
    return opc == KEEP_ALIVE;
  endfunction

  virtual task handle(int tag, bit [31:0] dw[16], output bit [10:0] st);
    st = `SMB_ST_SUCCESS;
    waiting = 1;
    while (closed && ctl.rst_n === 1'b1) @(posedge ctl.clk);
    waiting = 0;
  endtask
endclass

// Rounds that watch CQEs and messages on the host port and read the PBA back
class tb_msix_round_test extends tb_traffic_test;
  localparam int CQE_TIMEOUT = 20000;

  tb_msix_port_watch watch;
  string name;

  function new(tb_env env);
    super.new(env);
  endfunction

  task wait_cqe(int qid, int count, output tb_wr_rec w);
    w = null;
    for (int waited = 0; waited < CQE_TIMEOUT && watch.cqe_count(qid) < count; waited++) @(posedge env.ctl.clk);
    if (watch.cqe_count(qid) >= count) w = watch.cqes[qid][count-1];
    else tb_log::error($sformatf("%s: no CQE on CQ %0d within %0d cycles", name, qid, CQE_TIMEOUT));
  endtask

  task read_pba_bit(int v, output bit pending);
    bit [31:0] word;
    env.drv.bar_read(16'(SMB_BAR_MSIX_PBA + 4 * (v / 32)), word);
    pending = word[v%32];
  endtask

  task check_pba(string when);
    bit [31:0] words[4];
    int unsure;
    for (int k = 0; k < 4; k++) env.drv.bar_read(16'(SMB_BAR_MSIX_PBA + 4 * k), words[k]);
    void'(env.sb.check_pba(words, when, unsure));
  endtask

endclass

// A vector unmasked while the message due for its last masked CQE waits behind another
// vector's message
class test_msix_unmask_queued extends tb_msix_round_test;
  localparam int ROUNDS = 8;
  localparam int ATTEMPTS = 4;
  localparam int DATA_QUEUE = 4;
  localparam int READS = 6;
  localparam int READ_NLB = 15;
  localparam int BACKLOG = 8;
  localparam int BACKLOG_WAIT = 3000;
  localparam int HELD = 1_000_000;
  localparam int MIN_MARGIN = 8;
  localparam int MESSAGE_BOUND = 4000;
  localparam int SETTLE = 500;
  localparam int TIMEOUT = 20000;

  tb_msix_admin_gate gate;
  int aimed;
  int aimed_admin;
  int admin_rounds;
  int pairs;
  longint worst_latency;

  // Round in progress
  int masked;
  int other;
  int masked_cqes;
  int other_cqes;
  tb_wr_rec second_cqe;
  tb_wr_rec beside_cqe;

  function new(tb_env env);
    super.new(env);
    watchdog = 2_000_000;
  endfunction

  // Flush on the vector's own SQ, or a Keep Alive for the admin vector. The masked vector's
  // Flushes go to namespace 1 and the other vector's to namespace 2, so that the back end's
  // held jobs can be told apart.
  function tb_cmd masked_cmd();
    tb_cmd c;
    if (masked != 0) return env.make_io(`SMB_OPC_FLUSH, masked, 1, 0);
    c = env.drv.new_admin(tb_msix_admin_gate::KEEP_ALIVE, 0, 0);
    c.sqid = 0;
    c.exp_status.push_back(`SMB_ST_SUCCESS);
    return c;
  endfunction

  function tb_be_job flush_job(int nsidx);
    foreach (env.be.jobs[i])
      if (env.be.jobs[i].opc == `SMB_OPC_FLUSH && env.be.jobs[i].nsidx == nsidx) return env.be.jobs[i];
    return null;
  endfunction

  task open_gate_at(longint cycle);
    while (env.ctl.cycle < cycle) @(posedge env.ctl.clk);
    gate.closed = 0;
  endtask

  // Start Read data and wait until the back end has answered every Read
  task start_reads();
    tb_cmd reads[$];
    for (int i = 0; i < READS; i++) begin
      reads.push_back(env.make_io(`SMB_OPC_READ, DATA_QUEUE, 1, READ_NLB));
      env.drv.submit(reads[i]);
    end
    foreach (reads[i])
      for (int waited = 0; waited < TIMEOUT && !reads[i].bec_seen; waited++) @(posedge env.ctl.clk);
  endtask

  // Post the other vector's CQE and the masked vector's next one a few cycles behind it
  // while Read data bursts wait for the host to take their data. Succeeds when no message
  // of vectors 0 to 3 has been taken by the time the unmask is due.
  task post_pair(int attempt, int lead, output bit kept);
    int spacing = (masked == 0) ? tb_urand_range(-5, -2) : tb_urand_range(1, 3);
    int messages = watch.message_addresses.size();
    tb_be_job beside_job;
    tb_be_job second_job;
    longint start;
    kept = 0;
    start_reads();

    // Hold both completions in the back end and firmware
    env.be.lat_min = HELD;
    env.be.lat_max = HELD;
    env.be.cpl_valid_pct = 100;
    gate.closed = 1;
    env.drv.submit(env.make_io(`SMB_OPC_FLUSH, other, 2, 0));
    env.drv.submit(masked_cmd());
    for (int waited = 0; waited < TIMEOUT; waited++) begin
      @(posedge env.ctl.clk);
      beside_job = flush_job(1);
      second_job = (masked == 0) ? null : flush_job(0);
      if (beside_job != null && (masked == 0 ? gate.waiting : second_job != null)) break;
    end
    env.be.lat_min = 5;
    env.be.lat_max = 150;
    if (beside_job == null || (masked == 0 ? !gate.waiting : second_job == null)) begin
      tb_log::error($sformatf("%s: the Flush of SQ %0d or the second command of vector %0d never arrived", name, other,
                              masked));
      if (beside_job != null) beside_job.due = env.ctl.cycle;
      if (second_job != null) second_job.due = env.ctl.cycle;
      gate.closed = 0;
      return;
    end

    // Let them go a few cycles apart once enough bursts wait for write data. The Keep
    // Alive goes first, because firmware still writes three registers before its CQE.
    for (int waited = 0; waited < BACKLOG_WAIT && env.host.aw_q.size() < BACKLOG; waited++) @(posedge env.ctl.clk);
    start = env.ctl.cycle + 1;
    beside_job.due = start + (spacing < 0 ? -spacing : 0);
    if (masked != 0) second_job.due = start + spacing;
    else begin
      fork
        open_gate_at(start + (spacing < 0 ? 0 : spacing));
      join_none
    end
    wait_cqe(other, other_cqes + attempt, beside_cqe);
    wait_cqe(masked, masked_cqes + 1 + attempt, second_cqe);
    if (beside_cqe == null || second_cqe == null) return;

    // Wait for the unmask to come due. Vectors 0 to 3 share one 64-byte line of message
    // addresses, so a message taken on that line meanwhile spoils the try.
    env.drv.wait_cycles(lead);
    kept = beside_cqe.t_aw < second_cqe.t_aw_valid;
    for (int i = messages; i < watch.message_addresses.size(); i++)
      if (watch.message_addresses[i].addr[63:6] == env.drv.msix_base[63:6]) kept = 0;
    if (!kept)
      tb_log::info($sformatf("%s: try %0d, CQEs at cycles %0d and %0d, a message was taken before the unmask", name,
                             attempt, beside_cqe.t_aw_valid, second_cqe.t_aw_valid));
  endtask

  task run_round(int round);
    tb_wr_rec found[$];
    tb_wr_rec first_cqe;
    tb_cmd first;
    longint round_start;
    longint unmask_start;
    longint unmask_done;
    longint beside_shown = -1;
    longint margin;
    int attempts = 0;
    int lead;
    bit pending;
    bit kept;
    bit waited_across;

    name = $sformatf("round %0d", round);
    round_start = env.ctl.cycle;
    masked_cqes = watch.cqe_count(masked);
    other_cqes = watch.cqe_count(other);
    if (masked == 0) admin_rounds++;

    // Slow the host's write channel. Leave the CQEs unconsumed until the round ends, so
    // that no CQ doorbell write delays the unmask.
    env.host.awready_pct = tb_urand_range(20, 40);
    env.host.wready_pct = tb_urand_range(15, 25);
    tb_log::info($sformatf("%s: vector %0d masked, vector %0d beside it, host takes AW %0d%% and W %0d%%", name, masked,
                           other, env.host.awready_pct, env.host.wready_pct));
    for (int q = 0; q <= 4; q++) env.drv.cqs[q].hold = 1;

    // Mask the vector and post its first CQE
    env.drv.msix_mask(masked, 1);
    env.drv.wait_cycles(tb_urand_range(40, 80));
    gate.closed = 0;
    first = masked_cmd();
    env.drv.submit(first);
    wait_cqe(masked, masked_cqes + 1, first_cqe);
    for (int waited = 0; waited < TIMEOUT && !first.done; waited++) @(posedge env.ctl.clk);
    env.drv.wait_cycles(20);
    read_pba_bit(masked, pending);
    if (!pending) tb_log::error($sformatf("%s: PBA bit of vector %0d clear after a CQE written while masked", name, masked));
    env.drv.wait_cycles(tb_urand_range(100, 300));

    // Post CQE pairs until one leaves the other vector's message inside the block
    do begin
      attempts++;
      lead = tb_urand_range(5, 24);
      post_pair(attempts, lead, kept);
      if (!kept && attempts < ATTEMPTS) env.drv.wait_cycles(tb_urand_range(50, 150));
    end while (!kept && attempts < ATTEMPTS && second_cqe != null);
    pairs += attempts;
    if (first_cqe == null || second_cqe == null || beside_cqe == null) return;

    // Unmask the vector
    unmask_start = env.ctl.cycle;
    env.drv.msix_mask(masked, 0);
    unmask_done = env.ctl.cycle;
    env.be.cpl_valid_pct = 90;

    // Let the Reads finish with the channel fast again
    env.drain();
    env.host.awready_pct = 80;
    env.host.wready_pct = 85;
    for (int q = 0; q <= 4; q++) env.drv.release_cq(q);
    env.drv.wait_cycles(SETTLE);

    // Count the round when the other message waited from before the last CQE until the unmask
    watch.messages_since(other, round_start, found);
    if (found.size() != attempts)
      tb_log::error($sformatf("%s: %0d messages of vector %0d for its %0d CQEs", name, found.size(), other, attempts));
    if (found.size() > 0) beside_shown = found[$].t_aw_valid;
    margin = unmask_done - second_cqe.t_aw_valid;
    waited_across = beside_cqe.t_aw < second_cqe.t_aw_valid && beside_shown > unmask_done && margin >= MIN_MARGIN;
    if (waited_across) begin
      aimed++;
      if (masked == 0) aimed_admin++;
    end

    // Expect exactly one message of the masked vector, after the unmask and after its last CQE
    watch.messages_since(masked, round_start, found);
    foreach (found[i]) begin
      if (found[i].t_aw_valid < unmask_start) begin
        tb_log::error($sformatf("%s: message of vector %0d shown at cycle %0d while masked (unmasked at cycle %0d)",
                                name, masked, found[i].t_aw_valid, unmask_done));
      end else if (i == 0) begin
        if (found[i].t_aw_valid - unmask_done > worst_latency) worst_latency = found[i].t_aw_valid - unmask_done;
        if (found[i].t_aw_valid - unmask_done > MESSAGE_BOUND)
          tb_log::error($sformatf("%s: message of vector %0d shown at cycle %0d, %0d cycles after the unmask", name,
                                  masked, found[i].t_aw_valid, found[i].t_aw_valid - unmask_done));
        if (found[i].t_aw_valid <= second_cqe.t_aw)
          tb_log::error($sformatf("%s: message of vector %0d shown at cycle %0d, before its last CQE was taken at cycle %0d",
                                  name, masked, found[i].t_aw_valid, second_cqe.t_aw));
      end else begin
        tb_log::error($sformatf("%s: message %0d of vector %0d shown at cycle %0d after the unmask at cycle %0d, with no CQE of CQ %0d since cycle %0d",
                                name, i + 1, masked, found[i].t_aw_valid, unmask_done, masked, second_cqe.t_aw_valid));
      end
    end
    if (found.size() == 0)
      tb_log::error($sformatf("%s: no message of vector %0d after the unmask at cycle %0d", name, masked, unmask_done));
    read_pba_bit(masked, pending);
    if (pending) tb_log::error($sformatf("%s: PBA bit of vector %0d still set after the unmask", name, masked));
    check_pba({name, ", settled"});

    tb_log::info($sformatf("%s: %0d CQEs of vector %0d while masked (first at cycle %0d, last at %0d), CQE of vector %0d at %0d and its message at %0d, unmask at %0d, %0d cycles after the last CQE, %0d message%s after it%s",
                           name, attempts + 1, masked, first_cqe.t_aw_valid, second_cqe.t_aw_valid, other,
                           beside_cqe.t_aw_valid, beside_shown, unmask_done, margin, found.size(),
                           found.size() == 1 ? "" : "s", waited_across ? ", the other message waited across both" : ""));
  endtask

  virtual task body();
    int order[$];
    env.hw_reset();
    watch = new(env.sb);
    env.host.observers.push_back(watch);
    gate = new(env.ctl);
    env.fw.hook = gate;
    env.bringup(0, 8);
    for (int q = 1; q <= 4; q++) begin
      env.drv.create_cq(q, 64, q);
      env.drv.create_sq(q, 64, q);
    end
    env.drv.wait_cycles(SETTLE);
    tb_log::info($sformatf("SQ and CQ q on vector q for q = 1 to 4, admin CQ on vector 0, Reads on SQ %0d", DATA_QUEUE));

    // Mask each of vectors 0 to 3 in turn, in a fresh order every four rounds
    for (int round = 1; round <= ROUNDS; round++) begin
      int others[$];
      if (order.size() == 0) begin
        order = '{0, 1, 2, 3};
        order.shuffle();
      end
      masked = order.pop_front();
      for (int v = 1; v <= 3; v++) if (v != masked) others.push_back(v);
      other = others[$urandom%others.size()];
      run_round(round);
    end

    tb_log::info($sformatf("%0d of %0d rounds had the other message waiting across the last masked CQE and the unmask (%0d of %0d on the admin vector), %0d CQE pairs posted, longest wait for a message after an unmask %0d cycles",
                           aimed, ROUNDS, aimed_admin, admin_rounds, pairs, worst_latency));
    if (aimed == 0) tb_log::error("no round kept the other vector's message waiting across the last masked CQE and the unmask");
  endtask
endclass

// A vector opened while its CQE waits inside the controller behind another vector's CQE
// held on the host port, so that the CQE is taken after the opening and its own message
// is queued while the PBA message of the vector is due
class test_msix_unmask_held_cqe extends tb_msix_round_test;
  localparam int ROUNDS = 8;
  localparam int VECTORS = 4;
  localparam int HOLD_WAIT = 2000;
  localparam int QUEUE_WAIT = 50;
  localparam int SETTLE = 500;
  localparam int TIMEOUT = 20000;

  int behind_rounds;

  function new(tb_env env);
    super.new(env);
    watchdog = 1_000_000;
  endfunction

  // Close or open one vector by its mask bit, or every vector by the function mask
  task set_closed(int v, bit by_function, bit closed);
    if (by_function) begin
      env.ctl.cfg_msix_func_mask <= closed;
      @(posedge env.ctl.clk);
    end else begin
      env.drv.msix_mask(v, closed);
    end
  endtask

  task run_round(int round, int v, int beside, bit by_function);
    bit [63:0] cq_lo = env.drv.cqs[beside].base;
    bit [63:0] cq_hi = cq_lo + 64'(16 * env.drv.cqs[beside].size - 1);
    int cqes = watch.cqe_count(v);
    int beside_cqes = watch.cqe_count(beside);
    int delay = tb_urand_range(8, 60);
    longint round_start = env.ctl.cycle;
    longint open_start;
    longint open_done;
    longint cpls;
    tb_cmd second;
    tb_wr_rec first_cqe;
    tb_wr_rec second_cqe;
    tb_wr_rec beside_cqe;
    tb_wr_rec found[$];
    bit pending;

    name = $sformatf("round %0d", round);
    tb_log::info($sformatf("%s: vector %0d closed by %s, vector %0d beside it, host port held for %0d cycles after the opening",
                           name, v, by_function ? "the function mask" : "its mask bit", beside, delay));

    // Close the vector and post a CQE, which sets its PBA bit
    set_closed(v, by_function, 1);
    env.drv.submit(env.make_io(`SMB_OPC_FLUSH, v, 1, 0));
    wait_cqe(v, cqes + 1, first_cqe);
    if (first_cqe == null) return;
    env.drv.wait_cycles(20);
    read_pba_bit(v, pending);
    if (!pending) tb_log::error($sformatf("%s: PBA bit of vector %0d clear after a CQE written while closed", name, v));

    // Hold the other vector's CQE on the host port
    env.host.hold_aw(`SMB_ID_CQ, `SMB_ID_CQ, cq_lo, cq_hi);
    env.drv.submit(env.make_io(`SMB_OPC_FLUSH, beside, 1, 0));
    for (int waited = 0; waited < HOLD_WAIT && !env.host.aw_holding; waited++) @(posedge env.ctl.clk);
    if (!env.host.aw_holding) begin
      tb_log::error($sformatf("%s: no CQE of CQ %0d held within %0d cycles", name, beside, HOLD_WAIT));
      env.host.release_aw();
      return;
    end

    // Let the vector's next CQE reach the write address and wait there. The host interface
    // takes a CQ address only into an empty address queue, so this CQE is taken, and its
    // vector sampled, only after the held one goes.
    cpls = env.be.cpl_count;
    second = env.make_io(`SMB_OPC_FLUSH, v, 1, 0);
    env.drv.submit(second);
    for (int waited = 0; waited < TIMEOUT && env.be.cpl_count == cpls; waited++) @(posedge env.ctl.clk);
    if (env.be.cpl_count == cpls) tb_log::error($sformatf("%s: no completion of %s from the back end", name, second.name()));
    env.drv.wait_cycles(QUEUE_WAIT);

    // Open the vector, then let the port go
    open_start = env.ctl.cycle;
    set_closed(v, by_function, 0);
    open_done = env.ctl.cycle;
    env.drv.wait_cycles(delay);
    env.host.release_aw();
    wait_cqe(beside, beside_cqes + 1, beside_cqe);
    wait_cqe(v, cqes + 2, second_cqe);
    if (second_cqe == null) return;
    env.drv.wait_cycles(SETTLE);
    if (second_cqe.t_aw_valid > open_done) behind_rounds++;

    // The one message after the opening covers both CQEs
    watch.messages_since(v, round_start, found);
    foreach (found[i]) begin
      if (found[i].t_aw_valid < open_start)
        tb_log::error($sformatf("%s: message of vector %0d shown at cycle %0d while closed (opened at cycle %0d)", name,
                                v, found[i].t_aw_valid, open_done));
      else if (i == 0 && found[i].t_aw_valid <= second_cqe.t_aw)
        tb_log::error($sformatf("%s: message of vector %0d shown at cycle %0d, before its last CQE was taken at cycle %0d",
                                name, v, found[i].t_aw_valid, second_cqe.t_aw));
      else if (i > 0)
        tb_log::error($sformatf("%s: message %0d of vector %0d shown at cycle %0d, with no CQE of CQ %0d since cycle %0d",
                                name, i + 1, v, found[i].t_aw_valid, v, second_cqe.t_aw_valid));
    end
    if (found.size() == 0)
      tb_log::error($sformatf("%s: no message of vector %0d after the opening at cycle %0d", name, v, open_done));
    read_pba_bit(v, pending);
    if (pending) tb_log::error($sformatf("%s: PBA bit of vector %0d still set after the opening", name, v));
    check_pba({name, ", settled"});

    tb_log::info($sformatf("%s: CQEs of vector %0d shown at cycles %0d and %0d, opened at cycle %0d, %0d message%s after it",
                           name, v, first_cqe.t_aw_valid, second_cqe.t_aw_valid, open_done, found.size(),
                           found.size() == 1 ? "" : "s"));
  endtask

  virtual task body();
    int order[$];
    env.hw_reset();
    watch = new(env.sb);
    env.host.observers.push_back(watch);
    env.msix_exact = 0;
    env.bringup(0, 8);
    for (int q = 1; q <= VECTORS; q++) begin
      env.drv.create_cq(q, 64, q);
      env.drv.create_sq(q, 64, q);
    end
    env.drv.wait_cycles(SETTLE);
    tb_log::info($sformatf("SQ and CQ q on vector q for q = 1 to %0d", VECTORS));

    // Take each vector in turn, in a fresh order every four rounds, and alternate the masks
    for (int round = 1; round <= ROUNDS; round++) begin
      int v;
      int beside;
      if (order.size() == 0) begin
        for (int q = 1; q <= VECTORS; q++) order.push_back(q);
        order.shuffle();
      end
      v = order.pop_front();
      beside = 1 + (v + tb_urand_range(0, VECTORS - 2)) % VECTORS;
      run_round(round, v, beside, round % 2 == 0);
    end

    tb_log::info($sformatf("%0d of %0d rounds had the last CQE shown after the opening", behind_rounds, ROUNDS));
    if (behind_rounds == 0) tb_log::error("no round had the last CQE of its vector shown after the opening");
  endtask
endclass

// Closing changes that meet a message of their vector in its own cycle
class test_msix_close_edges extends tb_msix_round_test;
  localparam int UNIT = 40000;
  localparam int COAL_VECTOR = 20;
  localparam int COAL_QUEUE = 5;
  localparam int COAL_THRESHOLD = 1;
  localparam int COAL_TIME = 1;
  localparam int SETTLE = 500;
  localparam int TIMEOUT = 20000;
  localparam int HELD = 1_000_000;
  localparam int QUEUED_ROUNDS = 7;
  localparam int SPACING_LO = -19;
  localparam int SPACING_HI = -13;
  localparam int CLEAR = 8;
  localparam int RESPONSE_ROUNDS = 18;
  localparam int PULSE_ROUNDS = 14;
  localparam int THRESHOLD_ROUNDS = 6;
  localparam int PBA_ROUNDS = 3;
  localparam int RESPONSE_LO = -4;
  localparam int RESPONSE_HI = 4;
  localparam int PULSE_HI = 6;
  localparam int TICK_LO = -3;

  int plain[$];
  string window_names[5];
  int rounds[5];
  int reached[5];
  int response_offsets[int];
  int pulse_offsets[int];
  int tick_offsets[int];
  longint message_phase = -1;
  longint tick_phase = -1;

  // Latencies measured as the rounds run
  int response_lead = 6;
  int message_lead = 6;
  int release_lead = 2;

  function new(tb_env env);
    super.new(env);
    watchdog = 4_000_000;
    plain = '{4, 8, 12, 16};
    window_names = '{"", "queued message", "mask response", "port pulse", "coalescing tick"};
  endfunction

  function bit [63:0] cq_low(int q);
    return env.drv.cqs[q].base;
  endfunction

  function bit [63:0] cq_high(int q);
    return env.drv.cqs[q].base + 64'(16 * env.drv.cqs[q].size - 1);
  endfunction

  function bit [63:0] line_of(int v);
    return (env.drv.msix_base + 64'(16 * v)) & ~64'h3F;
  endfunction

  task wait_hold(output bit held);
    for (int waited = 0; waited < TIMEOUT && !env.host.aw_holding; waited++) @(posedge env.ctl.clk);
    held = env.host.aw_holding;
    if (!held) tb_log::error($sformatf("%s: no write address held on the host port within %0d cycles", name, TIMEOUT));
  endtask

  task wait_until(longint cycle);
    while (env.ctl.cycle < cycle) @(posedge env.ctl.clk);
  endtask

  // Edge at which the host takes a CQE address of CQ q, sampled as the host samples it
  task wait_cqe_taken(int q, output longint taken);
    taken = -1;
    for (int waited = 0; waited < TIMEOUT; waited++) begin
      bit [63:0] addr;
      @(posedge env.ctl.clk);
      addr = env.host.vif.awaddr & env.host.addr_mask;
      if (env.host.vif.awvalid === 1'b1 && env.host.vif.awready === 1'b1 && env.host.vif.awid === 5'(`SMB_ID_CQ) &&
          addr >= cq_low(q) && addr <= cq_high(q)) begin
        taken = env.ctl.cycle;
        return;
      end
    end
    tb_log::error($sformatf("%s: no CQE address of CQ %0d taken within %0d cycles", name, q, TIMEOUT));
  endtask

  // Check the count of messages of vector v since the round began, that the last CQE has
  // one after it, the PBA bit, and that no message follows once the round has settled
  task close_round(int v, longint start, int expected, tb_wr_rec last_cqe, output tb_wr_rec found[$]);
    bit pending;
    int count;
    tb_wr_rec later[$];
    env.drv.wait_cycles(SETTLE);
    watch.messages_since(v, start, found);
    count = found.size();
    if (expected >= 0 && count != expected)
      tb_log::error($sformatf("%s: %0d messages of vector %0d since cycle %0d, expected %0d", name, count, v, start,
                              expected));
    if (last_cqe != null && (count == 0 || found[$].t_aw_valid <= last_cqe.t_aw))
      tb_log::error($sformatf("%s: no message of vector %0d after its last CQE, taken at cycle %0d", name, v,
                              last_cqe.t_aw));
    read_pba_bit(v, pending);
    if (pending) tb_log::error($sformatf("%s: PBA bit of vector %0d still set at the end of the round", name, v));
    check_pba({name, ", settled"});

    env.drv.wait_cycles(SETTLE);
    watch.messages_since(v, start, later);
    for (int i = count; i < later.size(); i++)
      tb_log::error($sformatf("%s: message of vector %0d shown at cycle %0d, after the last one expected at cycle %0d",
                              name, v, later[i].t_aw_valid, count > 0 ? found[$].t_aw_valid : start));
  endtask

  // Held Flushes of the namespace with the given index
  function int flush_jobs(int nsidx, output tb_be_job found[$]);
    found.delete();
    foreach (env.be.jobs[i])
      if (env.be.jobs[i].opc == `SMB_OPC_FLUSH && env.be.jobs[i].nsidx == nsidx) found.push_back(env.be.jobs[i]);
    return found.size();
  endfunction

  // Messages that the vector owes in a queued round: those shown by the close, and one more
  // when a withdrawn message or the CQE while masked leaves it pending. Returns -1 where a CQE
  // lies within four cycles of the close or two of the last message sent, since it may then
  // count on either side. Sets hit when a CQE clear of the close still had its message waiting.
  function int queued_expectation(int v, int q, int cqes, longint start, longint close_t, int kind,
                                  longint held_from, output bit hit, output int sent);
    tb_wr_rec found[$];
    longint limit = kind == 1 ? close_t + 2 : close_t;
    longint last_sent = -1;
    int clear = 0;
    bit pending = kind == 2;
    bit unsure = 0;
    watch.messages_since(v, start, found);
    sent = 0;
    foreach (found[i]) begin
      if (found[i].t_aw_valid > limit) break;
      sent++;
      last_sent = found[i].t_aw_valid;
    end
    for (int i = 0; i < 2; i++) begin
      longint shown = watch.cqes[q][cqes+i].t_aw_valid;
      if (shown < close_t - 4) clear++;
      else unsure = 1;
      if (i < sent) continue;
      if (shown > last_sent + 2) pending = 1;
      else if (shown >= last_sent - 2) unsure = 1;
    end
    hit = held_from <= close_t && clear > sent;
    return unsure ? -1 : sent + pending;
  endfunction

  // Window 1: the vector's messages wait behind the message that the coalescing vector sends
  // at the tick, which the host holds
  task queued_round(int round);
    string kinds[3] = '{"masked and unmasked over BAR0", "closed by a one-cycle Function Mask",
                        "masked over BAR0 with a CQE while masked"};
    int pick = round % 4;
    int v = plain[pick];
    int q = pick + 1;
    int kind = round % 3;
    int spacing = SPACING_LO + round % (SPACING_HI - SPACING_LO + 1);
    int cqes = watch.cqe_count(q);
    int coal_cqes = watch.cqe_count(COAL_QUEUE);
    longint start = env.ctl.cycle;
    longint tick = next_phase(env.ctl.cycle + 3000);
    longint close_t = -1;
    longint held_from = -1;
    int expected;
    int sent;
    bit held;
    bit hit;
    tb_be_job own_jobs[$];
    tb_wr_rec coal_cqe;
    tb_wr_rec last_cqe;
    tb_wr_rec found[$];

    name = $sformatf("queued round %0d", round);
    rounds[1]++;
    env.host.awready_pct = 100;
    env.drv.cqs[q].hold = 1;
    env.drv.cqs[COAL_QUEUE].hold = 1;

    // Start an aggregation on the coalescing vector, so that its message comes at the tick
    env.drv.submit(env.make_io(`SMB_OPC_FLUSH, COAL_QUEUE, 2, 0));
    wait_cqe(COAL_QUEUE, coal_cqes + 1, coal_cqe);

    // Hold two Flushes of the vector in the back end and complete them around the tick
    env.be.lat_min = HELD;
    env.be.lat_max = HELD;
    repeat (2) env.drv.submit(env.make_io(`SMB_OPC_FLUSH, q, 1, 0));
    for (int waited = 0; waited < TIMEOUT && flush_jobs(0, own_jobs) != 2; waited++) @(posedge env.ctl.clk);
    env.be.lat_min = 5;
    env.be.lat_max = 150;
    if (own_jobs.size() != 2) begin
      tb_log::error($sformatf("%s: the Flushes of CQ %0d never reached the back end", name, q));
      foreach (own_jobs[i]) own_jobs[i].due = env.ctl.cycle;
      return;
    end
    foreach (own_jobs[i]) own_jobs[i].due = tick + spacing + i;
    wait_until(tick - 100);
    env.host.hold_aw(`SMB_ID_CQ, `SMB_ID_CQ, line_of(COAL_VECTOR), line_of(COAL_VECTOR) + 63);
    wait_hold(held);
    if (!held) begin
      env.host.release_aw();
      return;
    end
    held_from = env.host.aw_held_since;
    env.drv.wait_cycles(CLEAR);

    // Close the vector while the message waits
    case (kind)
      0: begin
        env.drv.msix_mask(v, 1);
        close_t = env.ctl.cycle;
        env.drv.msix_mask(v, 0);
      end
      1: begin
        env.ctl.cfg_msix_func_mask <= 1'b1;
        close_t = env.ctl.cycle + 1;
        @(posedge env.ctl.clk);
        env.ctl.cfg_msix_func_mask <= 1'b0;
        env.drv.wait_cycles(2);
      end
      default: begin
        env.drv.msix_mask(v, 1);
        close_t = env.ctl.cycle;
      end
    endcase

    // Let the held message go and finish the round
    env.host.release_aw();
    if (kind == 2) begin
      env.drv.submit(env.make_io(`SMB_OPC_FLUSH, q, 1, 0));
      wait_cqe(q, cqes + 3, last_cqe);
      env.drv.wait_cycles(20);
      env.drv.msix_mask(v, 0);
    end else begin
      wait_cqe(q, cqes + 2, last_cqe);
    end
    env.drv.wait_cycles(SETTLE);
    expected = queued_expectation(v, q, cqes, start, close_t, kind, held_from, hit, sent);
    if (hit) reached[1]++;
    close_round(v, start, expected, last_cqe, found);
    env.drv.release_cq(q);
    env.drv.release_cq(COAL_QUEUE);

    tb_log::info($sformatf("%s: vector %0d %s at cycle %0d, its CQEs taken at cycles %0d and %0d, the tick message of vector %0d held from cycle %0d, %0d sent before the close, %0d message%s (expected %s)%s",
                           name, v, kinds[kind], close_t, watch.cqes[q][cqes].t_aw, watch.cqes[q][cqes+1].t_aw,
                           COAL_VECTOR, held_from, sent, found.size(), found.size() == 1 ? "" : "s",
                           expected < 0 ? "either" : $sformatf("%0d", expected),
                           hit ? ", window reached" : ", no message of the vector waiting at the close"));
  endtask

  // Window 2: the response of a masking write meets the handshake of the vector's message
  task response_round(int round);
    int pick = round % 4;
    int v = plain[pick];
    int q = pick + 1;
    int target = RESPONSE_LO + round % (RESPONSE_HI - RESPONSE_LO + 1);
    bit hold_message = (round / (RESPONSE_HI - RESPONSE_LO + 1)) % 2;
    bit second = round % 2;
    int cqes = watch.cqe_count(q);
    int lead = hold_message ? release_lead : message_lead;
    int shift = target + lead - response_lead;
    int expected;
    int offset;
    longint start = env.ctl.cycle;
    longint mask_start;
    longint mask_b;
    longint release_t;
    bit held;
    bit sent;
    bit pending;
    tb_wr_rec first_cqe;
    tb_wr_rec last_cqe;
    tb_wr_rec found[$];

    name = $sformatf("response round %0d", round);
    rounds[2]++;
    env.host.awready_pct = 100;
    env.drv.cqs[q].hold = 1;

    // Hold the vector's CQE, or its message, on the host port
    if (hold_message) env.host.hold_aw(`SMB_ID_CQ, `SMB_ID_CQ, line_of(v), line_of(v) + 63);
    else env.host.hold_aw(`SMB_ID_CQ, `SMB_ID_CQ, cq_low(q), cq_high(q));
    env.drv.submit(env.make_io(`SMB_OPC_FLUSH, q, 1, 0));
    wait_hold(held);
    if (!held) begin
      env.host.release_aw();
      return;
    end

    // Start the masking write and let the port go so that its response meets the message
    fork
      begin
        env.drv.wait_cycles(shift > 0 ? shift : 0);
        mask_start = env.ctl.cycle;
        env.drv.msix_mask(v, 1);
        mask_b = env.ctl.cycle;
      end
      begin
        env.drv.wait_cycles(shift < 0 ? -shift : 0);
        release_t = env.ctl.cycle;
        env.host.release_aw();
      end
    join
    response_lead = int'(mask_b - mask_start);
    wait_cqe(q, cqes + 1, first_cqe);
    env.drv.wait_cycles(100);
    watch.messages_since(v, start, found);
    sent = found.size() != 0 && found[0].t_aw_valid <= mask_b;
    if (found.size() != 0 && found[0].t_aw_valid < mask_b + 3) begin
      offset = int'(mask_b - found[0].t_aw);
      if (hold_message) release_lead = int'(found[0].t_aw - release_t);
      else if (first_cqe != null) message_lead = int'(found[0].t_aw - first_cqe.t_aw);
    end else begin
      // Held back, so place the message where it would have been taken
      offset = first_cqe == null ? 99 : int'(mask_b - first_cqe.t_aw - message_lead);
    end
    if (found.size() != 0 && found[0].t_aw_valid > mask_b && found[0].t_aw_valid < mask_b + 3)
      tb_log::error($sformatf("%s: message of vector %0d first shown at cycle %0d, after the response of the masking write at cycle %0d",
                              name, v, found[0].t_aw_valid, mask_b));
    response_offsets[offset]++;
    if (offset >= -2 && offset <= 2) reached[2]++;

    // Add a CQE while masked, then unmask
    last_cqe = first_cqe;
    if (second) begin
      env.drv.submit(env.make_io(`SMB_OPC_FLUSH, q, 1, 0));
      wait_cqe(q, cqes + 2, last_cqe);
    end
    env.drv.wait_cycles(20);
    read_pba_bit(v, pending);
    if (pending != (!sent || second))
      tb_log::error($sformatf("%s: PBA bit of vector %0d is %0d while masked, with the first message %s and %0d CQEs",
                              name, v, pending, sent ? "sent" : "held back", second ? 2 : 1));
    env.drv.msix_mask(v, 0);
    expected = (sent && second) ? 2 : 1;
    close_round(v, start, expected, last_cqe, found);
    env.drv.release_cq(q);

    tb_log::info($sformatf("%s: vector %0d, %s held, mask response at cycle %0d, message %s, response %0d cycles after its handshake%s, %0d CQE%s and %0d message%s",
                           name, v, hold_message ? "message" : "CQE", mask_b, sent ? "sent" : "held back", offset,
                           sent ? "" : " would have been", second ? 2 : 1, second ? "s" : "", found.size(),
                           found.size() == 1 ? "" : "s"));
  endtask

  // Window 3: a one-cycle close of the port just after a CQE of an open vector
  task pulse_round(int round);
    int pick = round % 4;
    int v = plain[pick];
    int q = pick + 1;
    int delay = round % (PULSE_HI + 1);
    bit by_enable = (round / (PULSE_HI + 1)) % 2;
    int cqes = watch.cqe_count(q);
    int shown;
    longint start = env.ctl.cycle;
    longint taken;
    longint pulse_t;
    tb_wr_rec last_cqe;
    tb_wr_rec found[$];

    name = $sformatf("pulse round %0d", round);
    rounds[3]++;
    env.host.awready_pct = 100;
    env.drv.cqs[q].hold = 1;
    env.drv.submit(env.make_io(`SMB_OPC_FLUSH, q, 1, 0));
    wait_cqe_taken(q, taken);
    if (taken < 0) return;

    // Close the port for one cycle, first sampled delay + 1 edges after the CQE
    repeat (delay) @(posedge env.ctl.clk);
    pulse_t = env.ctl.cycle + 1;
    if (by_enable) env.ctl.cfg_msix_enable <= 1'b0;
    else env.ctl.cfg_msix_func_mask <= 1'b1;
    @(posedge env.ctl.clk);
    env.ctl.cfg_msix_enable <= 1'b1;
    env.ctl.cfg_msix_func_mask <= 1'b0;

    wait_cqe(q, cqes + 1, last_cqe);
    close_round(v, start, 1, last_cqe, found);
    env.drv.release_cq(q);
    shown = found.size() == 0 ? 99 : int'(found[0].t_aw_valid - pulse_t);
    pulse_offsets[shown]++;
    // Count a message shown within a cycle of the close or after it, or held back by it
    if (found.size() != 0 && shown >= -1) reached[3]++;

    tb_log::info($sformatf("%s: vector %0d, CQE taken at cycle %0d, %s pulsed at cycle %0d, message first shown %0d cycles after the pulse, %0d message%s",
                           name, v, taken, by_enable ? "MSI-X Enable" : "Function Mask", pulse_t, shown,
                           found.size(), found.size() == 1 ? "" : "s"));
  endtask

  // First message phase of the coalescing tick after the given cycle
  function longint next_phase(longint after);
    longint phase = after - after % UNIT + message_phase;
    if (phase < after) phase += UNIT;
    return phase;
  endfunction

  // Note where a message sent by the aggregation time shows, relative to the tick
  task find_phase();
    int cqes = watch.cqe_count(COAL_QUEUE);
    longint start = env.ctl.cycle;
    tb_wr_rec cqe;
    tb_wr_rec found[$];
    name = "tick phase";
    env.host.awready_pct = 100;
    env.drv.submit(env.make_io(`SMB_OPC_FLUSH, COAL_QUEUE, 1, 0));
    wait_cqe(COAL_QUEUE, cqes + 1, cqe);
    for (int waited = 0; waited < UNIT * (COAL_TIME + 1) && found.size() == 0; waited += 100) begin
      env.drv.wait_cycles(100);
      watch.messages_since(COAL_VECTOR, start, found);
    end
    if (found.size() == 0) begin
      tb_log::error($sformatf("no message of vector %0d within %0d cycles of its CQE", COAL_VECTOR,
                              UNIT * (COAL_TIME + 1)));
      return;
    end
    message_phase = found[0].t_aw_valid % UNIT;

    // Place the tick as far ahead of the message as a message follows its CQE
    cqes = watch.cqe_count(1);
    start = env.ctl.cycle;
    env.drv.submit(env.make_io(`SMB_OPC_FLUSH, 1, 1, 0));
    wait_cqe(1, cqes + 1, cqe);
    env.drv.wait_cycles(100);
    watch.messages_since(plain[0], start, found);
    if (cqe == null || found.size() == 0) begin
      tb_log::error($sformatf("no message of vector %0d for its CQE", plain[0]));
      message_phase = -1;
      return;
    end
    tick_phase = message_phase - (found[0].t_aw_valid - cqe.t_aw);
    tb_log::info($sformatf("vector %0d: message by the aggregation time at phase %0d of %0d, vector %0d: message %0d cycles after its CQE, tick taken at phase %0d",
                           COAL_VECTOR, message_phase, UNIT, plain[0], found[0].t_aw_valid - cqe.t_aw, tick_phase));
  endtask

  // Window 4: the host takes a message of the coalescing vector, sent for its threshold or
  // for its PBA bit after an unmask, as the aggregation time of its CQEs runs out
  task tick_round(int round, int target, bit by_threshold);
    int v = COAL_VECTOR;
    int q = COAL_QUEUE;
    int cqes = watch.cqe_count(q);
    int offset;
    longint start = env.ctl.cycle;
    longint tick;
    longint release_t;
    bit held;
    bit pending;
    tb_wr_rec first_cqe;
    tb_wr_rec last_cqe;
    tb_wr_rec found[$];

    name = $sformatf("tick round %0d", round);
    rounds[4]++;
    env.host.awready_pct = 100;
    env.drv.cqs[q].hold = 1;
    tick = next_phase(env.ctl.cycle + 3000);

    if (by_threshold) begin
      // Start an aggregation after one tick and reach the threshold shortly before the next
      wait_until(tick + 300);
      env.drv.submit(env.make_io(`SMB_OPC_FLUSH, q, 1, 0));
      wait_cqe(q, cqes + 1, first_cqe);
      tick += UNIT;
      wait_until(tick - 600);
      env.host.hold_aw(`SMB_ID_CQ, `SMB_ID_CQ, line_of(v), line_of(v) + 63);
      env.drv.submit(env.make_io(`SMB_OPC_FLUSH, q, 1, 0));
      wait_cqe(q, cqes + 2, last_cqe);
    end else begin
      // Mask the vector and let the aggregation time of a CQE run out, which sets the PBA bit
      env.drv.msix_mask(v, 1);
      env.drv.submit(env.make_io(`SMB_OPC_FLUSH, q, 1, 0));
      wait_cqe(q, cqes + 1, first_cqe);
      wait_until(tick + 300);
      read_pba_bit(v, pending);
      if (!pending)
        tb_log::error($sformatf("%s: PBA bit of vector %0d clear after the aggregation time ran out while masked", name,
                                v));

      // Start a new aggregation with a second CQE while masked, then unmask shortly before
      // the next tick with the host holding the PBA message
      env.drv.submit(env.make_io(`SMB_OPC_FLUSH, q, 1, 0));
      wait_cqe(q, cqes + 2, last_cqe);
      tick += UNIT;
      wait_until(tick - 600);
      env.host.hold_aw(`SMB_ID_CQ, `SMB_ID_CQ, line_of(v), line_of(v) + 63);
      env.drv.msix_mask(v, 0);
    end
    wait_hold(held);
    wait_until(tick - message_phase + tick_phase + target - release_lead);
    release_t = env.ctl.cycle;
    env.host.release_aw();

    close_round(v, start, 1, last_cqe, found);
    env.drv.release_cq(q);
    if (found.size() == 0) return;
    offset = int'(found[0].t_aw - (tick - message_phase + tick_phase));
    release_lead = int'(found[0].t_aw - release_t);
    tick_offsets[offset]++;
    if (offset == 0) reached[4]++;

    tb_log::info($sformatf("%s: vector %0d, CQEs at cycles %0d and %0d, %s message taken at cycle %0d, %0d cycles from the tick, %0d message%s",
                           name, v, first_cqe.t_aw, last_cqe.t_aw, by_threshold ? "threshold" : "PBA", found[0].t_aw,
                           offset, found.size(),
                           found.size() == 1 ? "" : "s"));
  endtask

  function string histogram(int counts[int]);
    string text = "";
    foreach (counts[k]) text = $sformatf("%s %0d:%0d", text, k, counts[k]);
    return text;
  endfunction

  virtual task body();
    int total;
    env.hw_reset();
    watch = new(env.sb);
    env.host.observers.push_back(watch);
    env.msix_exact = 0;
    env.bringup(0, 8);

    // Set up the vectors, with only the last one coalescing
    foreach (plain[i]) if (plain[i] >= 8) env.drv.msix_setup(plain[i]);
    env.drv.msix_setup(COAL_VECTOR);
    env.drv.set_features(8'h08, {16'd0, 8'(COAL_TIME), 8'(COAL_THRESHOLD)});
    foreach (plain[i]) env.drv.set_features(8'h09, {15'd0, 1'b1, 16'(plain[i])});
    env.sb.coal_thr = COAL_THRESHOLD;
    env.sb.coal_time = COAL_TIME;
    env.sb.coal_vec[COAL_VECTOR] = 1;
    foreach (plain[i]) begin
      env.drv.create_cq(i + 1, 64, plain[i]);
      env.drv.create_sq(i + 1, 64, i + 1);
    end
    env.drv.create_cq(COAL_QUEUE, 64, COAL_VECTOR);
    env.drv.create_sq(COAL_QUEUE, 64, COAL_QUEUE);
    env.drv.wait_cycles(SETTLE);
    tb_log::info($sformatf("CQs 1 to 4 on vectors %0d, %0d, %0d and %0d, CQ %0d on vector %0d coalescing over %0d unit and %0d CQEs",
                           plain[0], plain[1], plain[2], plain[3], COAL_QUEUE, COAL_VECTOR, COAL_TIME,
                           COAL_THRESHOLD + 1));

    find_phase();
    if (message_phase >= 0) for (int round = 0; round < QUEUED_ROUNDS; round++) queued_round(round);
    for (int round = 0; round < RESPONSE_ROUNDS; round++) response_round(round);
    for (int round = 0; round < PULSE_ROUNDS; round++) pulse_round(round);
    if (message_phase >= 0) begin
      for (int round = 0; round < THRESHOLD_ROUNDS; round++) tick_round(round, TICK_LO + round, 1);
      for (int round = 0; round < PBA_ROUNDS; round++)
        tick_round(THRESHOLD_ROUNDS + round, TICK_LO + 1 + round, 0);
    end

    tb_log::info($sformatf("mask response minus message handshake, cycles:%s", histogram(response_offsets)));
    tb_log::info($sformatf("message shown minus pulse, cycles:%s", histogram(pulse_offsets)));
    tb_log::info($sformatf("message taken minus tick, cycles:%s", histogram(tick_offsets)));
    for (int w = 1; w <= 4; w++) begin
      tb_log::info($sformatf("window %0d (%s): reached in %0d of %0d rounds", w, window_names[w], reached[w],
                             rounds[w]));
      if (reached[w] == 0) tb_log::error($sformatf("window %0d (%s) never reached", w, window_names[w]));
    end
  endtask
endclass

function automatic tb_test tb_create_msix_test(string name, tb_env env);
  test_msix_enable_mask t_msix_enable_mask;
  test_msix_vector_mask t_msix_vector_mask;
  test_msix_unmask_queued t_msix_unmask_queued;
  test_msix_unmask_held_cqe t_msix_unmask_held_cqe;
  test_msix_close_edges t_msix_close_edges;
  case (name)
    "msix_enable_mask": begin
      t_msix_enable_mask = new(env);
      return t_msix_enable_mask;
    end
    "msix_vector_mask": begin
      t_msix_vector_mask = new(env);
      return t_msix_vector_mask;
    end
    "msix_unmask_queued": begin
      t_msix_unmask_queued = new(env);
      return t_msix_unmask_queued;
    end
    "msix_unmask_held_cqe": begin
      t_msix_unmask_held_cqe = new(env);
      return t_msix_unmask_held_cqe;
    end
    "msix_close_edges": begin
      t_msix_close_edges = new(env);
      return t_msix_close_edges;
    end
    default: return null;
  endcase
endfunction
