// Functional coverage

// Forward agent events to the coverage model
class tb_cov_host_watch extends tb_axi_observer;
  tb_cov cov;
  virtual function void on_ar(string name, tb_rd_req r);
    cov.host_ar(r);
  endfunction
  virtual function void on_rbeat(string name, tb_rd_req r, bit [1:0] resp, bit poison);
    if (resp != 0 || poison) cov.host_read_error(r, resp, poison);
  endfunction
  virtual function void on_bresp(string name, tb_wr_rec w);
    if (w.resp != 0) cov.host_write_error(w);
  endfunction
endclass

class tb_cov_dram_watch extends tb_axi_observer;
  tb_cov cov;
  virtual function void on_rbeat(string name, tb_rd_req r, bit [1:0] resp, bit poison);
    if (resp != 0) cov.dram_error(r.addr + 64 * r.beat, 0);
  endfunction
  virtual function void on_bresp(string name, tb_wr_rec w);
    if (w.resp != 0) cov.dram_error(w.addr, 1);
  endfunction
endclass

class tb_cov_be_watch extends tb_be_observer;
  tb_cov cov;
  virtual function void on_desc(bit [127:0] desc, longint now);
    if (desc[`SMB_DESC_TYPE] == `SMB_DT_ABORT_TAG) cov.abort_tag(desc[`SMB_DESC_TAG]);
    cov.append_desc(desc);
  endfunction
  virtual function void on_cpl(bit [95:0] cpl, longint now);
    if (!cpl[`SMB_CPL_QUIESCE] && cpl[`SMB_CPL_STATUS] != `SMB_ST_SUCCESS) cov.backend_error(cpl[`SMB_CPL_TAG]);
    if (!cpl[`SMB_CPL_QUIESCE]) cov.append_cpl(cpl[`SMB_CPL_TAG], cpl[`SMB_CPL_STATUS]);
  endfunction
endclass

class tb_cov;
  // Command states as the testbench sees them
  localparam int NOT_FETCHED = 0;
  localparam int FETCH_IN_FLIGHT = 1;
  localparam int FETCHED = 2;
  localparam int READ_AT_BACKEND = 3;
  localparam int READ_MOVING = 4;
  localparam int WRITE_QUEUED = 5;
  localparam int WRITE_MOVING = 6;
  localparam int WRITE_DONE = 7;
  localparam int COMPLETED = 8;
  localparam int ADMIN = 9;
  localparam int OTHER = 15;

  // Host read targets
  localparam int SQE = 0;
  localparam int DATA = 1;
  localparam int LIST = 2;
  localparam int META = 3;
  localparam int CQE = 4;
  localparam int MSIX = 5;

  // Traffic phases
  localparam int IDLE = 0;
  localparam int QUEUED = 1;
  localparam int TO_DEVICE = 2;
  localparam int TO_HOST = 3;
  localparam int BOTH = 4;

  tb_env env;
  tb_scoreboard sb;

  // Sampled values
  int op;
  int dptr;
  int prot;
  int sector;
  int length;
  int offset;
  int status;
  int err_kind;
  int target;
  int position;
  int attempt;
  int state;
  int backend_state;
  int dram_read_state;
  int dram_write_state;
  int timeout_state;
  int found;
  int cause;
  int qevent;
  int qsize;
  int db_kind;
  int cc_event;
  int phase;
  int mask;
  int coalesce;
  int pi_format;
  int pi_type;
  int pract;
  int pi_check;
  int entry;
  int remap;
  int admission;
  int zone_status;
  int zone_stop;

  // Zone Management samples
  bit [7:0] zm_action;
  bit zm_all;
  bit [7:0] zm_filter;
  bit zm_partial;
  int zm_length;
  int zm_stop_kind;
  int zm_stop_cause;

  // Copy samples: entry format, range count, step of a failed check, and a stop
  int copy_format;
  int copy_ranges;
  int copy_fail;
  int copy_stop_step;
  int copy_stop_cause;
  int zm_length_of[int];

  // Bookkeeping of the sampling side
  longint sqe_ar_t[int];
  bit write_read_started[int];
  int abort_state[int];
  int abort_open = -1;
  int abort_tag_state[int];
  longint err_t[bit [63:0]];
  bit cc_en;
  bit msix_held[128];
  tb_cmd append_of_tag[int];
  longint placed_t[int];

  // Read and Write shape at the completion
  covergroup cg_command;
    cp_op: coverpoint op {bins read = {0}; bins write = {1};}
    cp_dptr: coverpoint dptr {
      bins prp1_only = {0};
      bins prp2 = {1};
      bins prp_list = {2};
      bins prp_chained = {3};
      bins sgl_single = {4};
      bins sgl_segments = {5};
      bins bit_bucket = {6};
    }
    cp_prot: coverpoint prot {
      bins none = {0};
      bins metadata = {1};
      bins type1_pract = {2};
      bins type1_checked = {3};
      bins type2_pract = {4};
      bins type2_checked = {5};
      bins type3_pract = {6};
      bins type3_checked = {7};
    }
    cp_sector: coverpoint sector {bins lba512 = {0}; bins lba4k = {1};}
    cp_length: coverpoint length {
      bins one_block = {0};
      bins to_4k = {1};
      bins to_32k = {2};
      bins below_128k = {3};
      bins full_128k = {4};
    }
    cp_offset: coverpoint offset {bins zero = {0}; bins nonzero = {1};}
    op_x_dptr: cross cp_op, cp_dptr;
    op_x_prot: cross cp_op, cp_prot;
    op_x_sector: cross cp_op, cp_sector;
    op_x_length: cross cp_op, cp_length;
    prot_x_sector: cross cp_prot, cp_sector;
    dptr_x_offset: cross cp_dptr, cp_offset;
  endgroup

  // Protected Reads and Writes that reached the back end
  covergroup cg_pi;
    cp_format: coverpoint pi_format {bins guard16 = {0}; bins guard32 = {1}; bins guard64 = {2};}
    cp_type: coverpoint pi_type {bins type1 = {1}; bins type2 = {2}; bins type3 = {3};}
    cp_pract: coverpoint pract {bins clear = {0}; bins set = {1};}
    cp_op: coverpoint op {bins read = {0}; bins write = {1};}
    cp_sector: coverpoint sector {bins lba512 = {0}; bins lba4k = {1};}
    format_x_type_x_pract_x_op_x_sector: cross cp_format, cp_type, cp_pract, cp_op, cp_sector;
  endgroup

  // Protection information failures by format
  covergroup cg_pi_fail;
    cp_format: coverpoint pi_format {bins guard16 = {0}; bins guard32 = {1}; bins guard64 = {2};}
    cp_check: coverpoint pi_check {
      bins guard = {0};
      bins application_tag = {1};
      bins reference_tag = {2};
      bins storage_tag = {3};
      bins invalid_pi = {4};
    }
    cp_op: coverpoint op {bins read = {0}; bins write = {1};}
    format_x_check: cross cp_format, cp_check;
    format_x_check_x_op: cross cp_format, cp_check, cp_op;
  endgroup

  // Metadata without protection information
  covergroup cg_plain_meta;
    cp_entry: coverpoint entry {bins bytes8 = {8}; bins bytes16 = {16};}
    cp_op: coverpoint op {bins read = {0}; bins write = {1};}
    cp_sector: coverpoint sector {bins lba512 = {0}; bins lba4k = {1};}
    entry_x_op_x_sector: cross cp_entry, cp_op, cp_sector;
  endgroup

  // Every completion by opcode and status class
  covergroup cg_status;
    cp_op: coverpoint op {bins read = {0}; bins write = {1}; bins flush = {2}; bins admin = {3}; bins zone_append = {4};}
    cp_status: coverpoint status {
      bins success = {0};
      bins admission = {1};
      bins data_pointer = {2};
      bins transfer = {3};
      bins protection = {4};
      bins backend = {5};
      bins aborted = {6};
    }
  endgroup

  // Poison, SLVERR and DECERR on host reads, toward the device
  covergroup cg_host_read_error;
    cp_kind: coverpoint err_kind {bins poison = {0}; bins slverr = {1}; bins decerr = {2};}
    cp_target: coverpoint target {bins sqe = {SQE}; bins data = {DATA}; bins list = {LIST}; bins metadata = {META};}
    cp_position: coverpoint position {bins first_beat = {0}; bins middle_beat = {1}; bins last_beat = {2};}
    cp_attempt: coverpoint attempt {bins first = {1}; bins second = {2};}
    kind_x_target: cross cp_kind, cp_target;
    target_x_attempt: cross cp_target, cp_attempt;
    kind_x_attempt: cross cp_kind, cp_attempt;
    position_x_attempt: cross cp_position, cp_attempt;
  endgroup

  // SLVERR and DECERR on host writes, toward the host
  covergroup cg_host_write_error;
    cp_kind: coverpoint err_kind {bins slverr = {1}; bins decerr = {2};}
    cp_target: coverpoint target {bins data = {DATA}; bins metadata = {META}; bins cqe = {CQE}; bins msix = {MSIX};}
    kind_x_target: cross cp_kind, cp_target;
  endgroup

  // Back-end aborts, DRAM errors and command timeouts by command state
  covergroup cg_backend_error;
    cp_backend_abort: coverpoint backend_state {
      bins read_at_backend = {READ_AT_BACKEND};
      bins write_queued = {WRITE_QUEUED};
      bins write_moving = {WRITE_MOVING};
      bins write_done = {WRITE_DONE};
    }
    cp_dram_read: coverpoint dram_read_state {bins read_moving = {READ_MOVING};}
    cp_dram_write: coverpoint dram_write_state {bins write_moving = {WRITE_MOVING}; bins write_done = {WRITE_DONE};}
    cp_timeout: coverpoint timeout_state {
      bins read_at_backend = {READ_AT_BACKEND};
      bins read_moving = {READ_MOVING};
      bins write_queued = {WRITE_QUEUED};
      bins write_moving = {WRITE_MOVING};
      bins write_done = {WRITE_DONE};
    }
  endgroup

  // Queue events by queue size
  covergroup cg_queue;
    cp_event: coverpoint qevent {bins cq_post = {0}; bins cq_full = {1}; bins cq_wrap = {2}; bins sq_wrap = {3};}
    cp_size: coverpoint qsize {bins entries_2 = {0}; bins entries_3_to_63 = {1}; bins entries_64_to_16383 = {2}; bins entries_16384 = {3};}
    event_x_size: cross cp_event, cp_size;
  endgroup

  // Doorbell writes by the check they fail
  covergroup cg_doorbell;
    cp_kind: coverpoint db_kind {
      bins sq_tail = {0};
      bins cq_head = {1};
      bins sq_missing = {2};
      bins cq_missing = {3};
      bins sq_above_size = {4};
      bins cq_above_size = {5};
      bins cq_past_posted = {6};
    }
  endgroup

  // Abort by the state of its command when the request is written
  covergroup cg_abort;
    cp_state: coverpoint state {
      bins not_fetched = {NOT_FETCHED};
      bins fetch_in_flight = {FETCH_IN_FLIGHT};
      bins fetched = {FETCHED};
      bins read_at_backend = {READ_AT_BACKEND};
      bins read_moving = {READ_MOVING};
      bins write_queued = {WRITE_QUEUED};
      bins write_moving = {WRITE_MOVING};
      bins write_done = {WRITE_DONE};
      bins completed = {COMPLETED};
      bins admin = {ADMIN};
    }
    cp_answer: coverpoint found {bins not_found = {0}; bins found = {1};}
  endgroup

  // CC.EN clear, CC.SHN and reset by traffic phase
  covergroup cg_control;
    cp_event: coverpoint cc_event {bins cc_en_clear = {0}; bins cc_shn = {1}; bins rst_n = {2};}
    cp_phase: coverpoint phase {
      bins idle = {IDLE};
      bins queued = {QUEUED};
      bins to_device = {TO_DEVICE};
      bins to_host = {TO_HOST};
      bins both = {BOTH};
    }
    event_x_phase: cross cp_event, cp_phase;
  endgroup

  // MSI-X masking and coalescing at each CQE
  covergroup cg_msix_cqe;
    cp_mask: coverpoint mask {bins unmasked = {0}; bins vector_masked = {1}; bins function_masked = {2};}
    cp_coalesce: coverpoint coalesce {bins off = {0}; bins on = {1};}
    mask_x_coalesce: cross cp_mask, cp_coalesce;
  endgroup

  // Cause of each MSI-X message
  covergroup cg_msix_message;
    cp_cause: coverpoint cause {bins at_cqe = {0}; bins by_count = {1}; bins by_time = {2}; bins after_unmask = {3};}
  endgroup

  // Every Zone Append at its CQE
  covergroup cg_zone_append;
    cp_type: coverpoint pi_type {bins none = {0}; bins type1 = {1}; bins type2 = {2}; bins type3 = {3};}
    cp_remap: coverpoint remap {bins clear = {0}; bins set = {1};}
    cp_pract: coverpoint pract {bins clear = {0}; bins set = {1};}
    cp_admission: coverpoint admission {
      bins admitted = {'h000};
      bins invalid_opcode = {'h001};
      bins invalid_field = {'h002};
      bins invalid_namespace = {'h00B};
      bins prp_offset = {'h013};
      bins lba_range = {'h080};
      bins invalid_pi = {'h181};
    }
    type_x_remap_x_pract: cross cp_type, cp_remap, cp_pract;
  endgroup

  // Zone status from the back end, carried to the CQE
  covergroup cg_zone_status;
    cp_status: coverpoint zone_status {
      bins boundary = {'h1B8};
      bins full = {'h1B9};
      bins read_only = {'h1BA};
      bins offline = {'h1BB};
      bins too_many_active = {'h1BD};
      bins too_many_open = {'h1BE};
    }
  endgroup

  // Zone Management Send at its CQE, for commands that reached the back end
  covergroup cg_zm_send;
    cp_action: coverpoint {zm_all, zm_action} {
      bins close = {{1'b0, `SMB_ZSA_CLOSE}};
      bins finish = {{1'b0, `SMB_ZSA_FINISH}};
      bins open = {{1'b0, `SMB_ZSA_OPEN}};
      bins reset = {{1'b0, `SMB_ZSA_RESET}};
      bins offline = {{1'b0, `SMB_ZSA_OFFLINE}};
      bins set_extension = {{1'b0, `SMB_ZSA_SET_ZDE}};
      bins close_all = {{1'b1, `SMB_ZSA_CLOSE}};
      bins finish_all = {{1'b1, `SMB_ZSA_FINISH}};
      bins open_all = {{1'b1, `SMB_ZSA_OPEN}};
      bins reset_all = {{1'b1, `SMB_ZSA_RESET}};
      bins offline_all = {{1'b1, `SMB_ZSA_OFFLINE}};
    }
  endgroup

  // Zone Management Receive at its CQE: action, filter, Partial Report and report length
  covergroup cg_zm_receive;
    cp_action: coverpoint zm_action {bins report = {`SMB_ZRA_REPORT}; bins extended = {`SMB_ZRA_EXT_REPORT};}
    cp_filter: coverpoint zm_filter {
      bins all = {8'h00};
      bins empty = {8'h01};
      bins implicitly_opened = {8'h02};
      bins explicitly_opened = {8'h03};
      bins closed = {8'h04};
      bins full = {8'h05};
      bins read_only = {8'h06};
      bins offline = {8'h07};
      bins reset_recommended = {8'h10};
    }
    cp_partial: coverpoint zm_partial {bins clear = {0}; bins set = {1};}
    cp_length: coverpoint zm_length {bins shorter = {0}; bins whole_buffer = {1}; bins failed = {2};}
    action_x_filter: cross cp_action, cp_filter;
    action_x_partial_x_length: cross cp_action, cp_partial, cp_length;
  endgroup

  // Abort, timeout, SQ deletion and CC.EN clear meeting a Zone Management command
  covergroup cg_zm_stop;
    cp_kind: coverpoint zm_stop_kind {bins receive = {0}; bins extension = {1}; bins send = {2};}
    cp_stop: coverpoint zm_stop_cause {
      bins abort = {0};
      bins timeout = {1};
      bins deletion = {2};
      bins controller_disable = {3};
    }
    kind_x_stop: cross cp_kind, cp_stop;
  endgroup

  // Copy shape and the step whose check ended it
  covergroup cg_copy;
    cp_format: coverpoint copy_format {bins format0 = {0}; bins format1 = {1};}
    cp_ranges: coverpoint copy_ranges {
      bins one = {1};
      bins few = {[2:16]};
      bins many = {[17:255]};
      bins full = {256};
    }
    cp_fail: coverpoint copy_fail {
      bins admission = {0};
      bins list = {2};
      bins source = {3};
      bins verify = {4};
      bins destination = {5};
      bins none = {6};
    }
    format_x_ranges: cross cp_format, cp_ranges;
  endgroup

  // Abort, timeout, SQ deletion and CC.EN clear in each step of a Copy
  covergroup cg_copy_stop;
    cp_step: coverpoint copy_stop_step {
      bins waiting = {1};
      bins list = {2};
      bins source = {3};
      bins verify = {4};
      bins destination = {5};
    }
    cp_stop: coverpoint copy_stop_cause {
      bins abort = {0};
      bins timeout = {1};
      bins deletion = {2};
      bins controller_disable = {3};
    }
    step_x_stop: cross cp_step, cp_stop;
  endgroup

  // Stops that meet a Zone Append around its placement
  covergroup cg_zone_stop;
    cp_stop: coverpoint zone_stop {
      bins placed_then_abort = {0};
      bins placed_then_timeout = {1};
      bins placed_then_deletion = {2};
      bins abort_before_placed = {3};
    }
  endgroup

  function new(tb_env env);
    tb_cov_host_watch hw = new();
    tb_cov_dram_watch dw = new();
    tb_cov_be_watch bw = new();
    this.env = env;
    sb = env.sb;
    hw.cov = this;
    dw.cov = this;
    bw.cov = this;
    env.host.observers.push_back(hw);
    env.dram.observers.push_back(dw);
    env.be.observers.push_back(bw);
    cg_command = new();
    cg_status = new();
    cg_host_read_error = new();
    cg_host_write_error = new();
    cg_backend_error = new();
    cg_queue = new();
    cg_doorbell = new();
    cg_abort = new();
    cg_control = new();
    cg_msix_cqe = new();
    cg_msix_message = new();
    cg_pi = new();
    cg_pi_fail = new();
    cg_plain_meta = new();
    cg_zone_append = new();
    cg_zone_status = new();
    cg_zone_stop = new();
    cg_zm_send = new();
    cg_zm_receive = new();
    cg_zm_stop = new();
    cg_copy = new();
    cg_copy_stop = new();
  endfunction

  function longint now();
    return env.ctl.cycle;
  endfunction

  // State of a command from what the agents have seen of it
  function int state_of(tb_cmd c, bit before_backend = 0);
    if (c.admin) return ADMIN;
    if (c.cqe_seen) return COMPLETED;
    if (!c.desc_seen) begin
      int key = c.sqid * 65536 + c.slot;
      if (sb.fetched_at(c) >= 0) return FETCHED;
      if (sqe_ar_t.exists(key) && sqe_ar_t[key] >= c.t_submit) return FETCH_IN_FLIGHT;
      return NOT_FETCHED;
    end
    if (c.opc == `SMB_OPC_READ) return (c.bec_seen && !before_backend) ? READ_MOVING : READ_AT_BACKEND;
    if (c.opc != `SMB_OPC_WRITE) return OTHER;
    if (c.dd_seen) return WRITE_DONE;
    if (write_read_started.exists(c.serial)) return WRITE_MOVING;
    return WRITE_QUEUED;
  endfunction

  function tb_cmd cmd_of_tag(int tag);
    return sb.by_tag.exists(tag) ? sb.by_tag[tag] : null;
  endfunction

  // Host metadata buffer that holds an address, if any
  function bit in_meta(bit [63:0] a);
    foreach (sb.live[k]) begin
      tb_data_cmd d;
      if (!$cast(d, sb.live[k]) || !d.host_meta) continue;
      if (a + 64 > d.meta_addr && a < d.meta_addr + 64'(d.meta_len)) return 1;
    end
    return 0;
  endfunction

  // Agent events
  function void host_ar(tb_rd_req r);
    if (r.id <= 7) begin
      foreach (sb.ref_model.sq[q]) begin
        tb_sq_model s = sb.ref_model.sq[q];
        if (!s.created || r.addr < s.base || r.addr >= s.base + 64 * s.size) continue;
        for (int k = 0; k < r.len; k++) sqe_ar_t[q*65536+int'((r.addr-s.base)/64)+k] = r.t_ar;
        return;
      end
    end else if (r.id <= 15 && sb.page_any.exists(r.addr >> 12)) begin
      write_read_started[sb.page_any[r.addr>>12].serial] = 1;
    end
  endfunction

  function void host_read_error(tb_rd_req r, bit [1:0] resp, bit poison);
    bit [63:0] line = {r.addr[63:6], 6'd0} + 64 * r.beat;
    bit [63:0] key;
    err_kind = poison ? 0 : (resp == 2'b10) ? 1 : 2;
    if (r.id <= 7) target = SQE;
    else if (r.id <= 15) target = in_meta(line) ? META : DATA;
    else target = LIST;
    position = (line[11:6] == 0) ? 0 : (line[11:6] == 63) ? 2 : 1;

    // A read issued after an earlier error on the same page or line is its second attempt
    key = (target == DATA || target == META) ? {line[63:12], 12'd0} : line;
    key[0] = target[0];
    key[1] = target[1];
    attempt = (err_t.exists(key) && r.t_ar > err_t[key]) ? 2 : 1;
    if (!err_t.exists(key) || attempt == 2) err_t[key] = now();
    cg_host_read_error.sample();
  endfunction

  function void host_write_error(tb_wr_rec w);
    err_kind = (w.resp == 2'b10) ? 1 : 2;
    if (w.id == `SMB_ID_CQ) target = sb.cq_page.exists(w.addr >> 12) ? CQE : MSIX;
    else if (w.id >= 16 && w.id <= 19) begin
      target = in_meta(w.addr) ? META : DATA;
    end else return;
    cg_host_write_error.sample();
  endfunction

  function void dram_error(bit [63:0] addr, bit write);
    bit [63:0] a = addr & 64'hFF_FFFF_FFFF;
    tb_cmd c;
    if (a >= env.be.data_base && a < env.be.data_base + (64'd1024 << 17)) c = cmd_of_tag(int'((a - env.be.data_base) >> 17));
    else if (a >= env.be.meta_base && a < env.be.meta_base + (64'd1024 << `SMB_MSLOT_SHIFT))
      c = cmd_of_tag(int'((a - env.be.meta_base) >> `SMB_MSLOT_SHIFT));
    if (c == null) return;
    clear_backend();
    if (write) dram_write_state = state_of(c);
    else dram_read_state = state_of(c);
    cg_backend_error.sample();
  endfunction

  function void backend_error(int tag);
    tb_cmd c = cmd_of_tag(tag);
    if (c == null) return;
    clear_backend();
    backend_state = state_of(c, 1);
    cg_backend_error.sample();
  endfunction

  function void clear_backend();
    backend_state = -1;
    dram_read_state = -1;
    dram_write_state = -1;
    timeout_state = -1;
  endfunction

  // An abort-tag descriptor of a command that was never the subject of an Abort is a timeout
  function void abort_tag(int tag);
    tb_cmd c = cmd_of_tag(tag);
    if (c == null || abort_state.exists(c.serial)) return;
    abort_tag_state[c.serial] = state_of(c);
  endfunction

  // Watch resets, and the firmware's Abort requests and answers
  task run();
    bit in_reset = 1;
    int last_phase = IDLE;
    forever begin
      @(posedge env.ctl.clk);
      if (env.ctl.rst_n !== 1'b1) begin
        // Take the phase of the cycle before, since the agents drop their state in reset
        if (!in_reset) control(2, last_phase);
        in_reset = 1;
        abort_open = -1;
        continue;
      end
      in_reset = 0;
      last_phase = traffic_phase();
      if (env.fw.apb.psel !== 1'b1 || env.fw.apb.penable !== 1'b1 || env.fw.apb.pready !== 1'b1) continue;
      if (env.fw.apb.pwrite === 1'b1 && env.fw.apb.paddr == `SMB_APB_ABORT_REQ) begin
        abort_request(int'(env.fw.apb.pwdata[7:0]), env.fw.apb.pwdata[31:16]);
      end else if (env.fw.apb.pwrite === 1'b0 && env.fw.apb.paddr == `SMB_APB_ABORT_ANS && env.fw.apb.prdata[31] &&
                   abort_open >= 0) begin
        state = abort_state[abort_open];
        found = env.fw.apb.prdata[0];
        abort_open = -1;
        cg_abort.sample();
      end
    end
  endtask

  // The latest command with that SQ ID and CID
  function void abort_request(int sqid, bit [15:0] cid);
    tb_cmd c;
    for (int i = sb.all_cmds.size() - 1; i >= 0; i--) begin
      if (sb.all_cmds[i].sqid == sqid && sb.all_cmds[i].cid == cid && !sb.all_cmds[i].cancelled) begin
        c = sb.all_cmds[i];
        break;
      end
    end
    abort_open = -1;
    if (c == null) return;
    abort_state[c.serial] = state_of(c);
    abort_open = c.serial;
    if (placed_t.exists(c.serial) && !c.cqe_seen) sample_zone_stop(0);
  endfunction

  // Zone Append events at the back end
  function void append_desc(bit [127:0] d);
    int tag = d[`SMB_DESC_TAG];
    tb_cmd c;
    case (d[`SMB_DESC_TYPE])
      `SMB_DT_CMD: begin
        if (append_of_tag.exists(tag)) placed_t.delete(append_of_tag[tag].serial);
        append_of_tag.delete(tag);
        if (d[`SMB_DESC_OPC] == `SMB_OPC_ZONE_APPEND && sb.by_tag.exists(tag)) append_of_tag[tag] = sb.by_tag[tag];
      end
      `SMB_DT_ABORT_TAG: begin
        if (!append_of_tag.exists(tag)) return;
        c = append_of_tag[tag];
        if (placed_t.exists(c.serial) && !abort_state.exists(c.serial)) sample_zone_stop(1);
      end
      `SMB_DT_ABORT_SQ: begin
        foreach (append_of_tag[t]) begin
          c = append_of_tag[t];
          if (c.sqid == int'(d[`SMB_DESC_SQID]) && placed_t.exists(c.serial) && !c.cqe_seen) sample_zone_stop(2);
        end
      end
      default: ;
    endcase
  endfunction

  function void append_cpl(int tag, bit [10:0] st);
    if (append_of_tag.exists(tag) && st == `SMB_ST_SUCCESS) placed_t[append_of_tag[tag].serial] = now();
  endfunction

  function void sample_zone_stop(int kind);
    zone_stop = kind;
    cg_zone_stop.sample();
  endfunction

  // PI type, PIREMAP, PRACT, admission and zone status of a Zone Append
  function void zone_append(tb_cmd c, bit [10:0] st);
    tb_ns_cfg n = (c.nsid >= 1 && c.nsid <= 16) ? sb.ref_model.ns[c.nsid-1] : null;
    pi_type = (n != null && n.usable()) ? n.pitype : 0;
    remap = c.piremap;
    pract = c.prinfo[3];
    admission = c.reaches_be ? 0 : st;
    cg_zone_append.sample();
    if (st >= 11'h1B8 && st <= 11'h1BF) begin
      zone_status = st;
      cg_zone_status.sample();
    end
    if (st == `SMB_ST_ABORT_REQUESTED && !placed_t.exists(c.serial)) sample_zone_stop(3);
  endfunction

  // Scoreboard
  function void completed(tb_cmd c, bit [10:0] st);
    if (abort_tag_state.exists(c.serial)) begin
      clear_backend();
      if (!abort_state.exists(c.serial)) timeout_state = abort_tag_state[c.serial];
      abort_tag_state.delete(c.serial);
      cg_backend_error.sample();
    end
    op = c.admin ? 3 : (c.opc == `SMB_OPC_READ) ? 0 : (c.opc == `SMB_OPC_WRITE) ? 1 :
        (c.opc == `SMB_OPC_ZONE_APPEND) ? 4 : 2;
    status = status_class(c, st);
    if (op != 3) cg_status.sample();
    else if (st == `SMB_ST_SUCCESS || st == `SMB_ST_ABORT_REQUESTED) cg_status.sample();
    if (c.is_io_data() && c.reaches_be) begin
      shape(c);
      cg_command.sample();
    end
    if (c.is_io_data()) protection(c, st);
    if (!c.admin && c.opc == `SMB_OPC_ZONE_APPEND) zone_append(c, st);
    if (c.zone_mgmt() && c.reaches_be) zone_mgmt(c, st);
  endfunction

  // Report length against the buffer at a Receive's back-end completion
  function void zm_report(tb_cmd c, longint rlen);
    zm_length_of[c.serial] = (rlen < c.bytes) ? 0 : 1;
  endfunction

  function void zone_mgmt(tb_cmd c, bit [10:0] st);
    zm_action = c.action();
    zm_all = c.select_all();
    zm_filter = c.filter();
    zm_partial = c.partial();
    if (c.zone_send()) cg_zm_send.sample();
    else begin
      zm_length = (st != `SMB_ST_SUCCESS) ? 2 : zm_length_of.exists(c.serial) ? zm_length_of[c.serial] : 2;
      zm_length_of.delete(c.serial);
      cg_zm_receive.sample();
    end
    if (st >= 11'h1B8 && st <= 11'h1BF) begin
      zone_status = st;
      cg_zone_status.sample();
    end
  endfunction

  // Stop of a Zone Management command: 0 Abort, 1 timeout, 2 SQ deletion, 3 CC.EN clear
  function void zm_stop(bit [7:0] opc, bit [7:0] action, int stop);
    zm_stop_kind = (opc == `SMB_OPC_ZONE_RECV) ? 0 : (action == `SMB_ZSA_SET_ZDE) ? 1 : 2;
    zm_stop_cause = stop;
    cg_zm_stop.sample();
  endfunction

  // Copy at its CQE: format, range count and the step that failed, -1 when not known
  function void copy_done(bit fmt1, int ranges, int step);
    if (step < 0) return;
    copy_format = fmt1;
    copy_ranges = ranges;
    copy_fail = step;
    cg_copy.sample();
  endfunction

  // Stop of a Copy: the step it met (1 waiting to 5 destination) and its cause (0 Abort,
  // 1 timeout, 2 SQ deletion, 3 CC.EN clear)
  function void copy_stop(int step, int cause);
    copy_stop_step = step;
    copy_stop_cause = cause;
    cg_copy_stop.sample();
  endfunction

  // Format, type and failed check of a Read or Write
  function void protection(tb_cmd c, bit [10:0] st);
    tb_ns_cfg n;
    if (c.nsid < 1 || c.nsid > 16) return;
    n = sb.ref_model.ns[c.nsid-1];
    if (!n.usable()) return;
    op = (c.opc == `SMB_OPC_READ) ? 0 : 1;
    sector = n.lba4k;
    if (n.pitype == 0) begin
      entry = n.meta_bytes();
      if (entry != 0 && c.reaches_be) cg_plain_meta.sample();
      return;
    end
    pi_format = n.pif;
    pi_type = n.pitype;
    pract = c.prinfo[3];
    if (c.reaches_be) cg_pi.sample();
    case (st)
      `SMB_ST_GUARD_ERROR: pi_check = 0;
      `SMB_ST_APPTAG_ERROR: pi_check = 1;
      `SMB_ST_REFTAG_ERROR: pi_check = 2;
      `SMB_ST_STORTAG_ERROR: pi_check = 3;
      `SMB_ST_INVALID_PI: pi_check = 4;
      default: return;
    endcase
    cg_pi_fail.sample();
  endfunction

  function int status_class(tb_cmd c, bit [10:0] st);
    if (st == `SMB_ST_SUCCESS) return 0;
    if (st == `SMB_ST_ABORT_REQUESTED || st == `SMB_ST_ABORT_SQ_DELETE) return 6;
    if (!c.admin && !c.reaches_be) return 1;
    if (st inside {`SMB_ST_PRP_OFFSET, `SMB_ST_SGL_COUNT, `SMB_ST_SGL_DATA_LEN, `SMB_ST_SGL_META_LEN,
                   `SMB_ST_SGL_TYPE, `SMB_ST_SGL_OFFSET})
      return 2;
    if (st == `SMB_ST_DATA_XFER_ERROR) return 3;
    if (st inside {`SMB_ST_GUARD_ERROR, `SMB_ST_APPTAG_ERROR, `SMB_ST_REFTAG_ERROR, `SMB_ST_STORTAG_ERROR}) return 4;
    return 5;
  endfunction

  function void shape(tb_cmd c);
    tb_data_cmd d;
    tb_ns_cfg n = sb.ref_model.ns[c.nsid-1];
    bit [63:0] first = c.prp1;
    op = (c.opc == `SMB_OPC_READ) ? 0 : 1;
    if ($cast(d, c) && d.sgl) begin
      bit bucket = 0;
      foreach (d.walk[i]) if (!d.walk[i].pointer && d.walk[i].bits[`SMB_SGL_TYPE] == `SMB_SGLT_BUCKET) bucket = 1;
      dptr = bucket ? 6 : (d.segs.size() > 0) ? 5 : 4;
      foreach (d.exts[k]) if (!d.exts[k].bucket && d.exts[k].length > 0) begin
        first = d.exts[k].addr;
        break;
      end
    end else begin
      dptr = (c.pages.size() <= 1) ? 0 : (c.pages.size() == 2) ? 1 : (c.list_pages.size() > 1) ? 3 : 2;
    end
    if (!n.has_meta()) prot = 0;
    else if (n.pitype == 0) prot = 1;
    else prot = 2 * n.pitype + (c.prinfo[3] ? 0 : 1);
    sector = n.lba4k;
    if (c.nlb == 0) length = 0;
    else if (c.bytes <= 4096) length = 1;
    else if (c.bytes <= 32768) length = 2;
    else if (c.bytes < 131072) length = 3;
    else length = 4;
    offset = first[11:0] != 0;
  endfunction

  function int size_class(int size);
    if (size == 2) return 0;
    if (size < 64) return 1;
    if (size < 16384) return 2;
    return 3;
  endfunction

  // Each CQE against its queues, after the scoreboard has moved the tail
  function void cq_posted(tb_cq_model q, tb_cmd c);
    tb_sq_model s = sb.ref_model.sq[c.sqid];
    qsize = size_class(q.size);
    qevent = 0;
    cg_queue.sample();
    if ((q.tail - q.host_head + q.size) % q.size == q.size - 1) begin
      qevent = 1;
      cg_queue.sample();
    end
    if (q.tail == 0) begin
      qevent = 2;
      cg_queue.sample();
    end
    if (s.created && c.slot == s.size - 1) begin
      qsize = size_class(s.size);
      qevent = 3;
      cg_queue.sample();
    end
    if (q.ien) begin
      int v = q.vector;
      mask = sb.msix_masked[v] ? 1 : (env.ctl.cfg_msix_func_mask || !env.ctl.cfg_msix_enable) ? 2 : 0;
      coalesce = sb.coal_vec[v];
      if (mask != 0) msix_held[v] = 1;
      cg_msix_cqe.sample();
    end
  endfunction

  // Each MSI-X message, before the scoreboard clears its count
  function void message(int v);
    if (msix_held[v]) cause = 3;
    else if (!sb.coal_vec[v]) cause = 0;
    else cause = (sb.pending[v] > sb.coal_thr) ? 1 : 2;
    msix_held[v] = 0;
    cg_msix_message.sample();
  endfunction

  // Host driver
  function int traffic_phase();
    bit to_device = 0;
    bit to_host = 0;
    foreach (env.host.rd_q[i]) if (env.host.rd_q[i].id >= 8 && env.host.rd_q[i].id <= 15) to_device = 1;
    foreach (env.host.aw_q[i]) if (env.host.aw_q[i].id >= 16 && env.host.aw_q[i].id <= 19) to_host = 1;
    foreach (env.host.b_q[i]) if (env.host.b_q[i].id >= 16 && env.host.b_q[i].id <= 19) to_host = 1;
    if (to_device && to_host) return BOTH;
    if (to_device) return TO_DEVICE;
    if (to_host) return TO_HOST;
    return sb.live.num() > 0 ? QUEUED : IDLE;
  endfunction

  function void bar_write(bit [15:0] addr, bit [31:0] data);
    if (addr == 16'(SMB_BAR_CC)) begin
      bit en = data[0];
      if (cc_en && !en) control(0, traffic_phase());
      if (data[SMB_CC_SHN_SHIFT+:2] != 0) control(1, traffic_phase());
      cc_en = en;
    end else if (addr >= 16'(SMB_BAR_DB_BASE) && addr < 16'(SMB_BAR_DB_BASE) + 16'h408) begin
      doorbell(int'(addr - 16'(SMB_BAR_DB_BASE)) / 8, addr[2], int'(data[15:0]));
    end
  endfunction

  function void control(int kind, int now_phase);
    cc_event = kind;
    phase = now_phase;
    cg_control.sample();
    if (kind == 2) cc_en = 0;
  endfunction

  function void doorbell(int qid, bit head, int value);
    if (head) begin
      tb_cq_model q = sb.ref_model.cq[qid];
      if (!q.created) db_kind = 3;
      else if (value >= q.size) db_kind = 5;
      else if ((value - q.host_head + q.size) % q.size > (q.tail - q.host_head + q.size) % q.size) db_kind = 6;
      else db_kind = 1;
    end else begin
      tb_sq_model s = sb.ref_model.sq[qid];
      if (!s.created) db_kind = 2;
      else if (value >= s.size) db_kind = 4;
      else db_kind = 0;
    end
    cg_doorbell.sample();
  endfunction
endclass
