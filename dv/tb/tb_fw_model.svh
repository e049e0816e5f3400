// Firmware model on the APB port

class tb_fw_event;
  bit [63:0] data;
  longint t;
endclass

typedef class tb_fw_hook;

class tb_fw_model;
  virtual tb_apb_if apb;
  virtual tb_ctl_if ctl;
  tb_be_agent be;
  tb_mem dmem;
  tb_mem hmem;
  semaphore lock;
  bit [39:0] data_base = 40'h00_4000_0000;
  bit [39:0] meta_base = 40'h00_2000_0000;
  tb_fw_event events[$];
  int handled;
  bit running;
  int qop_wait_max = 400000;
  longint move_poll_count;
  bit [31:0] coal_disable[4];
  longint last_qop_t;
  longint work_mark;
  process run_process;
  tb_fw_hook hook;
  tb_ref_model ref_model;

  // Zone words and ZASL are written only once a test uses them, so the APB traffic of
  // other tests stays as it was
  bit [31:0] zone_word_written[16];
  int zasl;
  bit zasl_written;

  // COPY_CTRL and the Copy table, written under the same rule
  bit [2:0] copy_ctrl;
  bit copy_written;

  function new(virtual tb_apb_if apb, virtual tb_ctl_if ctl, tb_be_agent be, tb_mem dmem);
    this.apb = apb;
    this.ctl = ctl;
    this.be = be;
    this.dmem = dmem;
    lock = new(1);
  endfunction

  // A reset as short as one cycle can fall between two polls, so count its edges
  function bit reset_since(longint mark);
    return ctl.rst_n !== 1'b1 || ctl.reset_edges != mark;
  endfunction

  function void idle_bus();
    apb.psel <= 1'b0;
    apb.penable <= 1'b0;
    apb.pwrite <= 1'b0;
  endfunction

  task apb_access(bit write, bit [15:0] addr, bit [31:0] wdata, output bit [31:0] rdata);
    int waited = 0;
    lock.get();

    // Drop the rest of the interrupt service once a reset has come, so no stale request follows it
    if (run_process != null && process::self() == run_process && reset_since(work_mark)) begin
      rdata = 0;
      lock.put();
      return;
    end
    apb.psel <= 1'b1;
    apb.penable <= 1'b0;
    apb.pwrite <= write;
    apb.paddr <= addr;
    apb.pwdata <= wdata;
    @(posedge apb.clk);
    apb.penable <= 1'b1;
    do begin
      @(posedge apb.clk);
      if (ctl.rst_n !== 1'b1) break;
      waited++;
    end while (apb.pready !== 1'b1);
    rdata = apb.prdata;
    if (ctl.rst_n === 1'b1 && apb.pslverr !== 1'b0)
      tb_log::error($sformatf("APB access %h: PSLVERR", addr));
    idle_bus();
    lock.put();
  endtask

  task write(bit [15:0] addr, bit [31:0] data);
    bit [31:0] unused;
    apb_access(1, addr, data, unused);
  endtask

  task read(bit [15:0] addr, output bit [31:0] data);
    apb_access(0, addr, 0, data);
  endtask

  function bit [31:0] ns_format(tb_ns_cfg c);
    return 32'(c.valid) | (32'(c.lba4k) << SMB_NS_FMT_LBA4K_SHIFT) | (32'(c.ms & 3) << SMB_NS_FMT_MS_SHIFT) |
        (32'(c.pitype & 3) << SMB_NS_FMT_PITYPE_SHIFT) | (32'(c.pif & 3) << SMB_NS_FMT_PIF_SHIFT) |
        (32'(c.sts & 'h7F) << SMB_NS_FMT_STS_SHIFT);
  endfunction

  // Namespace table, slot bases and interrupt enables
  task init();
    bit [31:0] value;
    read(16'(SMB_APB_ID), value);
    if (value != SMB_ID_RESET) tb_log::error($sformatf("APB ID reads %h", value));
    for (int n = 0; n < 16; n++) begin
      tb_ns_cfg c = be.ns[n];
      write(16'(SMB_APB_NS_BASE + 16 * n), c.size[31:0]);
      write(16'(SMB_APB_NS_BASE + 16 * n + 4), c.size[63:32]);
      write(16'(SMB_APB_NS_BASE + 16 * n + 8), ns_format(c));
      if (c.zone_word() != 0 || zone_word_written[n] != 0) begin
        write(16'(SMB_APB_NS_BASE + 16 * n + 12), c.zone_word());
        zone_word_written[n] = c.zone_word();
      end
    end
    if (zasl != 0 || zasl_written) set_zasl(zasl);
    if (copy_ctrl != 0 || copy_written) begin
      for (int n = 0; n < 16; n++) set_copy_limits(n + 1);
      set_copy_ctrl(copy_ctrl);
    end
    write(16'(SMB_APB_DATA_BASE_LO), data_base[31:0]);
    write(16'(SMB_APB_DATA_BASE_HI), {24'd0, data_base[39:32]});
    write(16'(SMB_APB_META_BASE_LO), meta_base[31:0]);
    write(16'(SMB_APB_META_BASE_HI), {24'd0, meta_base[39:32]});
    be.data_base = data_base;
    be.meta_base = meta_base;
    write(16'(SMB_APB_IRQ_ENABLE), SMB_IRQ_ALL_MASK);
  endtask

  // Write COPY_CTRL
  task set_copy_ctrl(bit [2:0] value);
    write(16'(SMB_APB_COPY_CTRL), 32'(value));
    copy_ctrl = value;
    copy_written = 1;
  endtask

  // Write the Copy table entry of a namespace from its configuration
  task set_copy_limits(int nsid);
    tb_ns_cfg c = be.ns[nsid-1];
    write(16'(SMB_APB_COPY_TABLE + 8 * (nsid - 1)),
          (32'(c.copy_msrc & SMB_COPY_MSRC_MASK) << SMB_COPY_MSRC_SHIFT) | 32'(c.copy_mssrl & SMB_COPY_MSSRL_MASK));
    write(16'(SMB_APB_COPY_TABLE + 8 * (nsid - 1) + 4), 32'(c.copy_mcl));
    copy_written = 1;
  endtask

  // Write ZASL and tell the reference model
  task set_zasl(int value);
    write(16'(SMB_APB_ZASL), 32'(value));
    zasl = value;
    zasl_written = 1;
    if (ref_model != null) ref_model.zasl = value & 'hF;
  endtask

  virtual task run();
    running = 1;
    run_process = process::self();
    forever begin
      bit [31:0] status;
      @(posedge apb.clk);
      if (ctl.rst_n !== 1'b1 || ctl.fw_irq !== 1'b1) continue;
      work_mark = ctl.reset_edges;
      read(16'(SMB_APB_IRQ_STATUS), status);
      if (status & SMB_IRQ_CC_CHANGE_MASK) write(16'(SMB_APB_IRQ_STATUS), SMB_IRQ_CC_CHANGE_MASK);
      if (status & SMB_IRQ_ELOG_MASK) drain_log();
      if (status & SMB_IRQ_MBX_MASK) service_mailbox();
      if (status & (SMB_IRQ_ABORT_ANS_MASK | SMB_IRQ_MOVE_DONE_MASK | SMB_IRQ_QOP_DONE_MASK))
        write(16'(SMB_APB_IRQ_STATUS),
              status & (SMB_IRQ_ABORT_ANS_MASK | SMB_IRQ_MOVE_DONE_MASK | SMB_IRQ_QOP_DONE_MASK));
    end
  endtask

  // Compare fw_irq with the enabled causes read over APB
  task check_irq();
    bit [31:0] status;
    bit [31:0] enable;
    bit expected;
    read(16'(SMB_APB_IRQ_ENABLE), enable);
    read(16'(SMB_APB_IRQ_STATUS), status);
    expected = |(status & enable);
    repeat (2) @(posedge apb.clk);
    if (ctl.fw_irq !== expected)
      tb_log::error($sformatf("fw_irq is %b with IRQ_STATUS %h and IRQ_ENABLE %h", ctl.fw_irq,
                              status, enable));
  endtask

  task drain_log();
    bit [31:0] valid;
    bit [31:0] lo;
    bit [31:0] hi;
    forever begin
      read(16'(SMB_APB_ELOG_STATUS), valid);
      if (!valid[0] || ctl.rst_n !== 1'b1) break;
      read(16'(SMB_APB_ELOG_DATA0), lo);
      read(16'(SMB_APB_ELOG_DATA1), hi);
      write(16'(SMB_APB_ELOG_POP), 0);
      begin
        tb_fw_event e = new();
        e.data = {hi, lo};
        e.t = ctl.cycle;
        events.push_back(e);
        tb_log::debug($sformatf("error log: code %02h qid %0d tag %0d info %h", lo[7:0], lo[15:8],
                                lo[25:16], hi));
      end
    end
  endtask

  function int count_events(bit [7:0] code);
    int n = 0;
    foreach (events[i]) if (events[i].data[7:0] == code) n++;
    return n;
  endfunction

  task service_mailbox();
    bit [31:0] count;
    read(16'(SMB_APB_MBX_STATUS), count);
    count &= SMB_MBX_COUNT_MASK;
    repeat (count) begin
      bit [31:0] tag;
      bit [31:0] dw[16];
      read(16'(SMB_APB_MBX_TAG), tag);
      for (int i = 0; i < 16; i++) read(16'(SMB_APB_MBX_SQE + 4 * i), dw[i]);
      write(16'(SMB_APB_MBX_POP), 0);
      if (reset_since(work_mark)) return;
      handle(tag & SMB_MBX_TAG_MASK, dw);
      handled++;
    end
  endtask

  // Map a queue-operation result to the NVMe status
  function bit [10:0] qop_nvme_status(int st);
    case (st)
      0: return 11'h000;
      1: return 11'h101;
      2: return 11'h100;
      3: return 11'h102;
      4: return 11'h10C;
      5: return 11'h108;
      default: return 11'h006;
    endcase
  endfunction

  task queue_op(int op, int qid, bit [63:0] base, int size, bit [31:0] attr, output bit [10:0] st);
    bit [31:0] value;
    int waited = 0;
    longint mark = ctl.reset_edges;
    write(16'(SMB_APB_QOP_BASE_LO), base[31:0]);
    write(16'(SMB_APB_QOP_BASE_HI), base[63:32]);
    write(16'(SMB_APB_QOP_SIZE), 32'(size));
    write(16'(SMB_APB_QOP_ATTR), attr);
    write(16'(SMB_APB_QOP_CMD), 32'(op) | (32'(qid) << SMB_QOP_CMD_QID_SHIFT));
    last_qop_t = ctl.cycle;
    forever begin
      read(16'(SMB_APB_QOP_STATUS), value);
      if (value & SMB_QOP_STATUS_DONE_MASK) break;
      if (reset_since(mark) || waited > qop_wait_max) begin
        if (!reset_since(mark)) tb_log::error($sformatf("queue operation %0d on %0d never finished", op, qid));
        st = 11'h006;
        return;
      end
      repeat (8) @(posedge apb.clk);
      waited += 8;
    end
    write(16'(SMB_APB_QOP_STATUS), SMB_QOP_STATUS_DONE_MASK);
    write(16'(SMB_APB_IRQ_STATUS), SMB_IRQ_QOP_DONE_MASK);
    st = qop_nvme_status((value >> SMB_QOP_STATUS_ST_SHIFT) & 7);
  endtask

  task move_to_host(int tag, int offset, int len, output bit [10:0] st);
    move(0, tag, offset, len, st);
  endtask

  task move(bit from_host, int tag, int offset, int len, output bit [10:0] st);
    bit [31:0] value;
    int waited = 0;
    longint mark = ctl.reset_edges;
    write(16'(SMB_APB_MOVE_TAG), 32'(tag));
    write(16'(SMB_APB_MOVE_OFFSET), 32'(offset));
    write(16'(SMB_APB_MOVE_LEN), 32'(len));
    write(16'(SMB_APB_MOVE_CMD), 32'(from_host));
    forever begin
      read(16'(SMB_APB_MOVE_DONE), value);
      move_poll_count++;
      if (value & SMB_MOVE_DONE_VALID_MASK) break;
      if (reset_since(mark) || waited > 200000) begin
        if (!reset_since(mark)) tb_log::error($sformatf("move of tag %0d never finished", tag));
        st = 11'h006;
        return;
      end
      repeat (8) @(posedge apb.clk);
      waited += 8;
    end
    write(16'(SMB_APB_IRQ_STATUS), SMB_IRQ_MOVE_DONE_MASK);
    if ((value & 32'h3FF) != 32'(tag))
      tb_log::error($sformatf("move-done for tag %0d, expected %0d", value & 32'h3FF, tag));
    st = 11'((value >> SMB_MOVE_DONE_ST_SHIFT) & 32'h7FF);
  endtask

  task complete(int tag, bit [31:0] dw0, bit [10:0] st);
    write(16'(SMB_APB_CPL_TAG), 32'(tag));
    write(16'(SMB_APB_CPL_DW0), dw0);
    write(16'(SMB_APB_CPL_STATUS), {21'd0, st[10:8], st[7:0]});
  endtask

  virtual task handle(int tag, bit [31:0] dw[16]);
    bit [7:0] opc = dw[0][7:0];
    bit [15:0] cid = dw[0][31:16];
    bit [63:0] prp1 = {dw[7], dw[6]};
    bit [31:0] cdw10 = dw[10];
    bit [31:0] cdw11 = dw[11];
    int qid = cdw10[15:0];
    int qsize = cdw10[31:16];
    bit [10:0] st = 0;
    if (hook != null && hook.claims(opc, dw)) begin
      hook.handle(tag, dw, st);
      if (!reset_since(work_mark)) complete(tag, 0, st);
      return;
    end
    case (opc)
      8'h06: begin
        bit [39:0] slot = data_base + (40'(tag) << 17);
        bit [63:0] key = tb_admin_data_key(cid);
        for (int l = 0; l < 64; l++) dmem.write_line(64'(slot) + 64'(64 * l), tb_pattern_line(key + 64'(l)), '1);
        move_to_host(tag, 0, 4096, st);
      end
      8'h11: begin
        int bytes = (cdw10 + 1) * 4;
        bit [63:0] prp2 = {dw[9], dw[8]};
        bit [39:0] slot = data_base + (40'(tag) << 17);
        int wrong = 0;
        be.admin_slots[tag] = 1;
        move(1, tag, 0, bytes, st);
        for (int x = 0; x < bytes; x++) begin
          bit [63:0] host = (x < 4096 - prp1[11:0]) ? prp1 + 64'(x) : prp2 + 64'(x - (4096 - prp1[11:0]));
          if (dmem.read_byte(64'(slot) + 64'(x)) != hmem.read_byte(host)) wrong++;
        end
        be.admin_slots.delete(tag);
        if (wrong != 0) tb_log::error($sformatf("firmware download of tag %0d: %0d bytes differ in the slot", tag, wrong));
      end
      8'h05: begin
        if (qid < 1 || qid > 128) st = 11'h101;
        else if (!cdw11[0]) st = 11'h002;
        else queue_op(QOP_CREATE_CQ, qid, prp1, qsize,
                      32'(cdw11[31:16]) << SMB_QOP_ATTR_VECTOR_SHIFT |
                          32'(cdw11[1]) << SMB_QOP_ATTR_IEN_SHIFT, st);
      end
      8'h01: begin
        if (qid < 1 || qid > 128) st = 11'h101;
        else if (!cdw11[0]) st = 11'h002;
        else queue_op(QOP_CREATE_SQ, qid, prp1, qsize,
                      32'(cdw11[31:16]) | 32'(cdw11[2:1]) << SMB_QOP_ATTR_PRIO_SHIFT, st);
      end
      8'h00: begin
        if (qid < 1 || qid > 128) st = 11'h101;
        else queue_op(QOP_DELETE_SQ, qid, 0, 0, 0, st);
      end
      8'h04: begin
        if (qid < 1 || qid > 128) st = 11'h101;
        else queue_op(QOP_DELETE_CQ, qid, 0, 0, 0, st);
      end
      8'h09: begin
        case (cdw10[7:0])
          8'h01: write(16'(SMB_APB_ARB), cdw11);
          8'h08: write(16'(SMB_APB_COAL), cdw11 & 32'hFFFF);
          8'h09: begin
            int v = cdw11[15:0];
            if (v > 127) st = 11'h002;
            else begin
              coal_disable[v/32][v%32] = cdw11[16];
              write(16'(SMB_APB_COAL_DISABLE + 4 * (v / 32)), coal_disable[v/32]);
            end
          end
          default: st = 11'h002;
        endcase
      end
      default: st = 11'h001;
    endcase
    if (reset_since(work_mark)) return;
    complete(tag, 0, st);
  endtask
endclass
