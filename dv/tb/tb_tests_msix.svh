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

function automatic tb_test tb_create_msix_test(string name, tb_env env);
  test_msix_enable_mask t_msix_enable_mask;
  case (name)
    "msix_enable_mask": begin
      t_msix_enable_mask = new(env);
      return t_msix_enable_mask;
    end
    default: return null;
  endcase
endfunction
