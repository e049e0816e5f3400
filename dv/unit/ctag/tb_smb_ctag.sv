// Tag pool and completion join testbench

`timescale 1ns / 1ps
`include "smb_defs.vh"

module tb_smb_ctag;

  localparam int NTAG = `SMB_NTAG;
  localparam int NQ = `SMB_NQ;
  localparam longint WATCHDOG = 600000;

  localparam int KIND_FLUSH = 0;
  localparam int KIND_WRITE = 1;
  localparam int KIND_READ = 2;
  localparam int KIND_ADMIN = 3;

  // Kinds of generated entries
  localparam int GEN_VALID = 0;
  localparam int GEN_BAD_OPC = 1;
  localparam int GEN_FUSE = 2;
  localparam int GEN_NSID_ZERO = 3;
  localparam int GEN_NSID_BIG = 4;
  localparam int GEN_NS_INVALID = 5;
  localparam int GEN_BROADCAST = 6;
  localparam int GEN_LBA_RANGE = 7;
  localparam int GEN_MDTS = 8;
  localparam int GEN_PSDT = 9;
  localparam int GEN_PRP1 = 10;
  localparam int GEN_PRP2_PAGE = 11;
  localparam int GEN_PRP2_LIST = 12;
  localparam int GEN_PI = 13;
  localparam int GEN_MPTR = 14;
  localparam int GEN_PI_REF = 15;
  localparam int GEN_PI_STC = 16;
  localparam int GEN_KINDS = 17;

  // Event kinds of the back-end and firmware agents
  localparam int EV_BEC = 0;
  localparam int EV_H2D = 1;
  localparam int EV_D2H = 2;
  localparam int EV_FWC = 3;
  localparam int EV_FWM = 4;
  localparam int EV_CPE = 5;
  localparam int EV_TYPES = 6;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.25 clk = ~clk;

  // Device under test
  logic                              qsc_stop = 1'b0;
  logic                              qsc_clear = 1'b0;
  logic [`SMB_NNS*`SMB_NS_W-1:0]     ns_table;
  logic                              zoned_set = 1'b0;
  logic [        `SMB_ZASL_W-1:0]    zasl = '0;
  logic [            `SMB_NQ-1:0]    sq_deleting = '0;
  logic [      `SMB_TAGCNT_W-1:0]    tag_avail;
  logic                              tag_rsv_valid = 1'b0;
  logic [         `SMB_QID_W-1:0]    tag_rsv_qid = '0;
  logic [        `SMB_FCNT_W-1:0]    tag_rsv_count = '0;
  logic                              fetch_drop_valid = 1'b0;
  logic [         `SMB_QID_W-1:0]    fetch_drop_qid = '0;
  logic [            `SMB_NQ-1:0]    sq_inflight_nz;
  logic [      `SMB_TAGCNT_W-1:0]    admin_inflight;
  logic                              sqe_valid = 1'b0;
  logic                              sqe_ready;
  logic [         `SMB_SQE_W-1:0]    sqe_data = '0;
  logic [         `SMB_QID_W-1:0]    sqe_qid = '0;
  logic [        `SMB_QPTR_W-1:0]    sqe_index = '0;
  logic [         `SMB_QID_W-1:0]    sqe_cqid = '0;
  logic                              sqe_urgent = 1'b0;
  logic                              mbx_valid;
  logic [         `SMB_TAG_W-1:0]    mbx_tag;
  logic [         `SMB_SQE_W-1:0]    mbx_sqe;
  logic                              mbx_pop_valid = 1'b0;
  logic [         `SMB_TAG_W-1:0]    mbx_pop_tag = '0;
  logic                              aer_return_valid;
  logic                              aer_rsv_valid;
  logic                              aer_rsv_grant = 1'b0;
  logic [       `SMB_BYTES_W-1:0]    fwm_buflen = '0;
  logic                              tmo_valid = 1'b0;
  logic [         `SMB_TAG_W-1:0]    tmo_tag = '0;
  logic                              cmd_valid;
  logic                              cmd_ready = 1'b0;
  logic [        `SMB_DESC_W-1:0]    cmd_desc;
  logic                              cmd_write;
  logic                              sent_valid = 1'b0;
  logic [         `SMB_TAG_W-1:0]    sent_tag = '0;
  logic                              sent_write = 1'b0;
  logic                              sent_urgent = 1'b0;
  logic                              dd_shown_valid = 1'b0;
  logic [         `SMB_TAG_W-1:0]    dd_shown_tag = '0;
  logic [      `SMB_STATUS_W-1:0]    dd_shown_status = '0;
  logic                              h2dq_valid;
  logic                              h2dq_ready = 1'b0;
  logic [          `SMB_XF_W-1:0]    h2dq_xfer;
  logic                              d2hq_valid;
  logic                              d2hq_ready = 1'b0;
  logic [          `SMB_XF_W-1:0]    d2hq_xfer;
  logic                              fwm_valid = 1'b0;
  logic [                       1:0] fwm_ready;
  logic [         `SMB_TAG_W-1:0]    fwm_tag = '0;
  logic                              fwm_dir = 1'b0;
  logic [       `SMB_BYTES_W-1:0]    fwm_offset = '0;
  logic [       `SMB_BYTES_W-1:0]    fwm_len = '0;
  logic                              mvd_valid;
  logic [         `SMB_TAG_W-1:0]    mvd_tag;
  logic [      `SMB_STATUS_W-1:0]    mvd_status;
  logic                              fwc_valid = 1'b0;
  logic                              fwc_ready;
  logic [         `SMB_TAG_W-1:0]    fwc_tag = '0;
  logic [      `SMB_STATUS_W-1:0]    fwc_status = '0;
  logic [                   31:0]    fwc_dw0 = '0;
  logic                              abr_valid = 1'b0;
  logic                              abr_ready;
  logic [         `SMB_QID_W-1:0]    abr_sqid = '0;
  logic [         `SMB_CID_W-1:0]    abr_cid = '0;
  logic                              abs_valid;
  logic                              abs_found;
  logic                              stop_valid;
  logic [         `SMB_TAG_W-1:0]    stop_tag;
  logic [      `SMB_STATUS_W-1:0]    stop_status;
  logic                              bec_valid = 1'b0;
  logic [         `SMB_TAG_W-1:0]    bec_tag = '0;
  logic [      `SMB_STATUS_W-1:0]    bec_status = '0;
  logic [                   63:0]    bec_lba = '0;
  logic                              h2d_done_valid = 1'b0;
  logic [         `SMB_TAG_W-1:0]    h2d_done_tag = '0;
  logic [      `SMB_STATUS_W-1:0]    h2d_done_status = '0;
  logic                              h2d_done_move = 1'b0;
  logic                              d2h_done_valid = 1'b0;
  logic [         `SMB_TAG_W-1:0]    d2h_done_tag = '0;
  logic [      `SMB_STATUS_W-1:0]    d2h_done_status = '0;
  logic                              d2h_done_move = 1'b0;
  logic                              cpl_valid;
  logic                              cpl_ready = 1'b0;
  logic [         `SMB_TAG_W-1:0]    cpl_tag;
  logic [         `SMB_QID_W-1:0]    cpl_sqid;
  logic [         `SMB_QID_W-1:0]    cpl_cqid;
  logic [         `SMB_CID_W-1:0]    cpl_cid;
  logic [      `SMB_STATUS_W-1:0]    cpl_status;
  logic [                   31:0]    cpl_dw0;
  logic                              cpl_lba;
  logic                              tag_free_valid = 1'b0;
  logic [         `SMB_TAG_W-1:0]    tag_free_tag = '0;
  logic                              ev_valid;
  logic [          `SMB_EV_W-1:0]    ev_data;
  logic                              idle;
  logic [                       2:0] copy_ctrl = '0;
  logic [`SMB_NNS*`SMB_CPT_W-1:0]    copy_table = '0;
  logic                              cpq_valid;
  logic                              cpq_ready = 1'b0;
  logic [          `SMB_XF_W-1:0]    cpq_xfer;
  logic [          `SMB_CP_W-1:0]    cpq_copy;
  logic                              cpe_valid = 1'b0;
  logic [         `SMB_TAG_W-1:0]    cpe_tag = '0;
  logic [      `SMB_STATUS_W-1:0]    cpe_status = '0;

  smb_ctag dut (.*);

  // Register unit settings block, checked against the format rules on its own
  logic                          cfg_write = 1'b0;
  logic [    `SMB_PADDR_W-1:0]   cfg_addr = '0;
  logic [                31:0]   cfg_wdata = '0;
  logic [                31:0]   cfg_rdata;
  logic [`SMB_NNS*`SMB_NS_W-1:0] cfg_ns_table;
  logic [    `SMB_DADDR_W-1:0]   cfg_meta_base;

  smb_regs_cfg u_cfg (
      .clk           (clk),
      .rst_n         (rst_n),
      .write_done    (cfg_write),
      .apb_word      (cfg_addr),
      .wdata         (cfg_wdata),
      .read_value    (cfg_rdata),
      .ns_table      (cfg_ns_table),
      .data_base     (),
      .meta_base     (cfg_meta_base),
      .pace_depth    (),
      .cmd_timeout   (),
      .sweep_interval(),
      .zasl          (),
      .coal_threshold(),
      .coal_time     (),
      .coal_disable  (),
      .arb_burst     (),
      .arb_lpw       (),
      .arb_mpw       (),
      .arb_hpw       ()
  );

  // Namespace table, as firmware writes the format word
  typedef struct {
    bit          valid;
    bit          lba4k;
    bit [1:0]    ms;
    bit [1:0]    pitype;
    bit [1:0]    pif;
    bit [6:0]    sts;
    longint unsigned size;
    bit          zoned;
    bit [5:0]    zsze;
    bit [7:0]    zdes;
  } ns_t;

  ns_t ns[`SMB_NNS];

  // Width of the storage and reference field of a format
  function automatic int field_width(input bit [1:0] pif);
    case (pif)
      2'd0: return 32;
      2'd1: return 80;
      default: return 48;
    endcase
  endfunction

  // A namespace is usable when its valid bit is set and its format has a meaning
  function automatic bit ns_usable(input ns_t n);
    if (!n.valid) return 1'b0;
    if (n.pitype == 0) return n.ms != 2'd3;
    case (n.pif)
      2'd0: return n.sts <= 32;
      2'd1: return n.sts >= 16 && n.sts <= 64;
      2'd2: return n.sts <= 48;
      default: return 1'b0;
    endcase
  endfunction

  function automatic bit ns_meta(input ns_t n);
    return (n.pitype != 0) || (n.ms != 2'd0);
  endfunction

  function automatic bit ns_tuple16(input ns_t n);
    return (n.pitype != 0) ? (n.pif != 2'd0) : (n.ms == 2'd2);
  endfunction

  function automatic bit [31:0] ns_format(input ns_t n);
    return {17'd0, n.sts, n.pif, n.pitype, n.ms, n.lba4k, n.valid};
  endfunction

  // Flattened entry with the field positions of the interface specification
  function automatic bit [`SMB_NS_W-1:0] ns_flat(input ns_t n);
    bit [`SMB_NS_W-1:0] e;
    e = '0;
    e[63:0] = n.size;
    e[64]   = ns_usable(n);
    e[65]   = n.lba4k;
    e[66]   = ns_meta(n);
    e[68:67] = n.pitype;
    if (n.pitype != 0) begin
      e[70:69] = n.pif;
      e[77:71] = n.sts;
    end
    e[78] = ns_tuple16(n);
    e[79] = n.zoned;
    e[85:80] = n.zsze;
    e[93:86] = n.zdes;
    return e;
  endfunction

  function automatic ns_t make_ns(input bit valid, input bit lba4k, input bit [1:0] ms,
                                  input bit [1:0] pitype, input bit [1:0] pif, input int sts,
                                  input longint unsigned size);
    ns_t n;
    n.valid  = valid;
    n.lba4k  = lba4k;
    n.ms     = ms;
    n.pitype = pitype;
    n.pif    = pif;
    n.sts    = sts[6:0];
    n.size   = size;
    n.zoned  = 1'b0;
    n.zsze   = 6'd0;
    n.zdes   = 8'd0;
    return n;
  endfunction

  // Drive the table from the model
  task automatic load_ns_table();
    for (int n = 0; n < `SMB_NNS; n++) ns_table[n*`SMB_NS_W+:`SMB_NS_W] <= ns_flat(ns[n]);
  endtask

  // One namespace of every format and type, two not valid
  initial begin
    ns[0]  = make_ns(1, 0, 0, 0, 0, 0, 64'd1 << 20);
    ns[1]  = make_ns(1, 1, 1, 1, 0, 0, 64'd1 << 18);
    ns[2]  = make_ns(0, 0, 0, 0, 0, 0, 64'd1 << 20);
    ns[3]  = make_ns(1, 0, 1, 2, 0, 0, 64'd1000);
    ns[4]  = make_ns(1, 1, 0, 3, 0, 0, 64'd1 << 40);
    ns[5]  = make_ns(1, 0, 1, 3, 0, 0, 64'hFFFF_FFFF_FFFF_FFFF);
    ns[6]  = make_ns(1, 0, 0, 1, 1, 16, 64'd1 << 30);
    ns[7]  = make_ns(1, 1, 2, 1, 2, 0, 64'd1 << 30);
    ns[8]  = make_ns(1, 0, 1, 1, 0, 8, 64'd1 << 30);
    ns[9]  = make_ns(1, 1, 0, 2, 1, 40, 64'd1 << 30);
    ns[10] = make_ns(1, 0, 0, 3, 2, 20, 64'd1 << 30);
    ns[11] = make_ns(1, 1, 2, 0, 3, 99, 64'd1 << 30);
    ns[12] = make_ns(1, 0, 1, 0, 0, 0, 64'd1 << 30);
    ns[13] = make_ns(1, 1, 0, 1, 2, 48, 64'd1 << 30);
    ns[14] = make_ns(1, 0, 0, 1, 0, 32, 64'd1 << 30);
    ns[15] = make_ns(0, 1, 0, 0, 0, 0, 64'd1 << 20);
    // Zoned namespaces, which take a Zone Append only while zoned_set is 1: no PI with
    // 256-LBA zones, PI type 1 with 16-LBA zones, PI type 2 with one-LBA zones, and PI
    // type 3 with 2^63-LBA zones
    set_zoned(0, 8);
    set_zoned(1, 4);
    set_zoned(3, 0);
    set_zoned(5, 63);
    // Zone descriptor extensions of 128 bytes, none, 16,320 bytes and 64 bytes
    ns[0].zdes = 8'd2;
    ns[3].zdes = 8'd255;
    ns[5].zdes = 8'd1;
  end

  function automatic void set_zoned(input int idx, input int zsze);
    ns[idx].zoned = 1'b1;
    ns[idx].zsze  = zsze[5:0];
  endfunction

  // Reference model of one command
  typedef struct {
    bit [511:0] sqe;
    int         qid;
    int         cqid;
    bit         urgent;
    int         kind;
    bit [10:0]  admit_status;
    int         tag;
    bit         bec_done;
    bit         data_done;
    bit         err_set;
    bit [10:0]  first_err;
    bit         cpl_due;
    bit [10:0]  exp_status;
    bit [31:0]  exp_dw0;
    bit         await_h2dq;
    bit         await_d2hq;
    int         moves;
    bit         cpl_seen;
    bit         exp_abort;
    bit         exp_delete;
    int         stop_tag;
    bit         aer;
    bit         popped;
    bit         timed_out;
    bit         halted;
    bit         write_halted;
    bit         no_record;
    bit         aer_granted;
    bit         append;
    bit         place;
    bit         placed;
    bit [63:0]  lba;
    bit [31:0]  exp_dw1;
    bit         copy;
    bit         copy_taken;
    bit         copy_skip;
  } cmd_t;

  typedef struct {
    longint    due;
    int        tag;
    bit [10:0] status;
    bit [31:0] dw0;
    bit        move;
    bit        dir;
    int        offset;
    int        len;
    int        buflen;
    bit [63:0] lba;
  } ev_t;

  typedef struct {
    bit [511:0] sqe;
    int         qid;
    int         cqid;
    bit         urgent;
  } item_t;

  // Command descriptors on their way through smb_be to the m_desc handshake
  typedef struct {
    longint due;
    int     tag;
    bit     write;
    bit     urgent;
  } sent_t;

  cmd_t   cmds[int];
  sent_t  sent_q[$];
  int     tag_cid[int];
  bit     in_use[NTAG];
  int     exp_desc_q[$];
  int     exp_mbx_q[$];
  item_t  send_q[$];
  int     drop_q[$];
  ev_t    evq[EV_TYPES][$];
  ev_t    free_q[$];
  ev_t    move_q[$];
  int     free_sqid_q[$];
  int     model_avail;
  int     model_inflight[NQ];
  int     errors = 0;
  longint cycle = 0;
  int     next_cid = 0;
  int     cpl_count = 0;
  int     admit_count = 0;
  int     gen_count[GEN_KINDS];
  int     peak_in_use = 0;
  int     in_use_count = 0;
  int     first_tag_seen = -1;
  int     admit_errors = 0;
  int     admit_events = 0;
  int     parity_events = 0;
  int     parity_tag_seen = -1;

  // Knobs set by each test
  bit     gen_on = 1'b0;
  int     gen_invalid_pct = 20;
  int     gen_admin_pct = 5;
  int     gen_urgent_pct = 10;
  int     gen_drop_pct = 5;
  int     gen_flush_only = 0;
  int     gen_force_kind = -1;
  int     gen_ns = -1;
  bit     move_fill = 1'b0;
  int     ref_ns[$] = '{1, 6, 7, 8};
  int     stc_ns[$] = '{1, 3, 4, 5, 7};
  int     aer_pct = 0;
  int     aer_live = 0;
  int     sgl_pct = 20;
  int     gen_limit = 0;
  int     gen_made = 0;
  int     ready_pct = 70;
  int     za_pct = 0;
  int     zm_pct = 0;
  int     zm_placed = 0;
  int     copy_pct = 0;
  int     xfer_ready_pct = -1;
  int     err_pct = 10;
  int     max_delay = 30;
  bit     be_hold = 1'b0;
  bit     h2dq_hold = 1'b0;
  bit     abort_check = 1'b0;
  int     abort_sent = 0;
  int     abort_answered = 0;
  int     abort_found = 0;
  bit     abort_open = 1'b0;
  bit     abort_live = 1'b0;
  bit     abort_req = 1'b0;
  int     abort_sqid = 0;
  int     abort_cid = 0;
  int     abort_live_pct = 50;
  bit     abort_last_found = 1'b0;
  bit     early_abort[int];
  int     stops_required = 0;
  int     stops_seen = 0;
  int     abort_stops = 0;
  bit     unindexed[int];
  int     unindexed_events = 0;
  bit     hold_send = 1'b0;
  int     gen_qid = -1;
  int     cid_list[$];
  int     h2dq_order[$];
  int     force_writes = 0;
  ev_t    sent_moves[$];
  bit     sqe_taken = 1'b0;
  bit     fwm_taken = 1'b0;
  bit     abr_taken = 1'b0;
  bit     reset_prev = 1'b1;
  bit     first_access = 1'b0;
  bit     reset_events = 1'b0;
  int     reset_bec_tag = 0;
  int     reset_d2h_tag = 0;
  ev_t    pop_q[$];
  int     aer_due = 0;
  int     aer_grants = 0;
  int     aer_cpls = 0;
  int     aer_returns = 0;
  bit     aer_hold = 1'b0;
  bit     aer_granted = 1'b0;
  int     tmo_pct = 0;
  int     tmo_sent = 0;
  int     tmo_stops = 0;
  int     tmo_skips = 0;
  int     tmo_expect_q[$];
  longint tmo_deadline_q[$];
  longint tmo_last = 0;
  int     tmo_force_q[$];
  int     restop_q[$];
  bit [10:0] restop_status_q[$];
  longint restop_deadline_q[$];
  int     restops = 0;
  int     other_cpls = 0;
  int     cov_ref_bad[3] = '{0, 0, 0};
  int     cov_ref_off[3] = '{0, 0, 0};
  int     cov_ref_other = 0;
  int     cov_stc_bad = 0;
  int     cov_order = 0;
  int     cov_srt[3] = '{0, 0, 0};
  int     ns3_invalid = 0;
  int     ns3_other = 0;

  // Zone Append
  localparam bit [10:0] ZONE_IS_FULL = 11'h1B9;
  bit [63:0] bec_lba_seen = '0;
  // LBA given to each tag, which the CQ unit puts in dwords 0 and 1 when asked
  bit [63:0] lba_of_tag[int];
  int        za_placed = 0;
  int        za_tmo_ignored = 0;
  bit [10:0] za_bec_status[int];
  bit [10:0] za_h2d_status[int];
  bit [10:0] seen_status[int];
  bit [63:0] seen_dw[int];
  bit        seen_remap[int];
  bit        cpl_hold = 1'b0;
  item_t     direct_q[$];

  // Copy: the queue order, and the part of smb_copy that the bench plays
  int        exp_copy_q[$];
  bit        copy_hold = 1'b0;
  bit [10:0] copy_cpe_status[int];
  bit        copy_cpe_held[int];
  bit        copy_seen[int];
  int        copy_bec_left[int];
  int        copies_taken = 0;
  int        copies_skipped = 0;
  int        copy_bec_ignored = 0;

  task automatic fail(input string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
  endtask

  function automatic int rand_range(input int lo, input int hi);
    return lo + int'($urandom_range(hi - lo));
  endfunction

  function automatic bit chance(input int pct);
    return ($urandom_range(99) < pct);
  endfunction

  // Admission status written from the command-set rules
  function automatic bit [10:0] expect_admit(input bit [511:0] sqe, input int qid);
    bit [7:0] opc;
    bit [31:0] nsid;
    ns_t n;
    longint unsigned nlb;
    longint unsigned bytes;
    bit [64:0] last;
    longint unsigned prp1;
    longint unsigned prp2;
    longint unsigned span;
    bit za;
    bit zm;
    if (qid == 0) return `SMB_ST_SUCCESS;
    opc = sqe[7:0];
    za  = (opc == 8'h7D);
    zm  = (opc == 8'h79) || (opc == 8'h7A);
    if (opc == 8'h19 && copy_ctrl[0]) return expect_copy_admit(sqe);
    if (opc != 8'h00 && opc != 8'h01 && opc != 8'h02 && !za && !zm) return `SMB_ST_INVALID_OPCODE;
    if (sqe[9:8] != 2'd0) return `SMB_ST_INVALID_FIELD;
    nsid = sqe[63:32];
    if (nsid == 0 || nsid > 16) return `SMB_ST_INVALID_NS;
    n = ns[nsid-1];
    if (!ns_usable(n)) return `SMB_ST_INVALID_NS;
    // Zone Append: a zoned namespace while CC.CSS is 110b
    if ((za || zm) && !(zoned_set && n.zoned)) return `SMB_ST_INVALID_OPCODE;
    if (opc == 8'h00) return `SMB_ST_SUCCESS;
    if (zm) return expect_zone_admit(sqe, n);
    nlb   = sqe[399:384];
    last  = {1'b0, sqe[383:320]} + 65'(nlb) + 65'd1;
    // A Zone Append checks only that ZSLBA is below the namespace size
    if (za ? (sqe[383:320] >= n.size) : (last > {1'b0, n.size})) return `SMB_ST_LBA_RANGE;
    bytes = (nlb + 1) * (n.lba4k ? 4096 : 512);
    if (bytes > 131072) return `SMB_ST_INVALID_FIELD;
    if (sqe[15:14] == 2'b11) return `SMB_ST_INVALID_FIELD;
    if (za && (sqe[383:320] & ((64'd1 << n.zsze) - 64'd1)) != 0) return `SMB_ST_INVALID_FIELD;
    if (za && zasl >= 1 && zasl <= 4 && bytes > (64'd4096 << zasl)) return `SMB_ST_INVALID_FIELD;
    prp1 = sqe[255:192];
    prp2 = sqe[319:256];
    if (sqe[15:14] == 2'b00) begin
      if (prp1 % 4 != 0) return `SMB_ST_PRP_OFFSET;
      span = (prp1 % 4096) + bytes;
      if (span > 4096) begin
        if (span <= 8192) begin
          if (prp2 % 4096 != 0) return `SMB_ST_PRP_OFFSET;
        end else begin
          if (prp2 % 4 != 0) return `SMB_ST_PRP_OFFSET;
        end
      end
    end
    if (ns_meta(n) && sqe[15:14] == 2'b00 && sqe[191:128] % 4 != 0) return `SMB_ST_INVALID_FIELD;
    if (ns_meta(n) && sqe[15:14] == 2'b10 && sqe[191:128] % 8 != 0) return `SMB_ST_INVALID_FIELD;
    if (n.pitype == 0) return `SMB_ST_SUCCESS;
    if (n.pitype == 1 && sqe[410] && !ilbrt_matches(sqe, n)) return `SMB_ST_INVALID_PI;
    if (sqe[408] && n.sts == 0) return `SMB_ST_INVALID_PI;
    if (za && n.pitype == 1 && !sqe[409]) return `SMB_ST_INVALID_PI;
    if (za && n.pitype == 3 && sqe[409]) return `SMB_ST_INVALID_PI;
    return `SMB_ST_SUCCESS;
  endfunction

  // Copy fields of the SQE and of the Copy table
  function automatic int copy_nr(input bit [511:0] sqe);
    return int'(sqe[391:384]);
  endfunction

  function automatic bit copy_fmt1(input bit [511:0] sqe);
    return sqe[395:392] == 4'd1;
  endfunction

  function automatic int copy_bytes(input bit [511:0] sqe);
    return (copy_nr(sqe) + 1) * (copy_fmt1(sqe) ? 40 : 32);
  endfunction

  function automatic int copy_msrc(input int nsidx);
    return int'(copy_table[nsidx*`SMB_CPT_W+16+:8]);
  endfunction

  // Admission of a Copy while COPY_CTRL enables it, in the order of the admission table
  function automatic bit [10:0] expect_copy_admit(input bit [511:0] sqe);
    bit [31:0] nsid;
    ns_t n;
    bit wide;
    bit [3:0] format;
    longint unsigned prp1;
    longint unsigned prp2;
    longint unsigned span;
    if (sqe[9:8] != 2'd0) return `SMB_ST_INVALID_FIELD;
    nsid = sqe[63:32];
    if (nsid == 0 || nsid > 16) return `SMB_ST_INVALID_NS;
    n = ns[nsid-1];
    if (!ns_usable(n)) return `SMB_ST_INVALID_NS;
    // Format 1 goes with 32b or 64b Guard, format 0 with the rest
    wide   = (n.pitype != 0) && (n.pif == 2'd1 || n.pif == 2'd2);
    format = sqe[395:392];
    if (sqe[15:14] == 2'b11) return `SMB_ST_INVALID_FIELD;
    if (format > 1) return `SMB_ST_INVALID_FIELD;
    if (format == 0 && (wide || !copy_ctrl[1])) return `SMB_ST_INVALID_FIELD;
    if (format == 1 && (!wide || !copy_ctrl[2])) return `SMB_ST_INVALID_FIELD;
    if (copy_nr(sqe) > copy_msrc(int'(nsid) - 1)) return `SMB_ST_CMD_SIZE_LIMIT;
    prp1 = sqe[255:192];
    prp2 = sqe[319:256];
    if (sqe[15:14] == 2'b00) begin
      if (prp1 % 4 != 0) return `SMB_ST_PRP_OFFSET;
      span = (prp1 % 4096) + longint'(copy_bytes(sqe));
      if (span > 4096) begin
        if (span <= 8192) begin
          if (prp2 % 4096 != 0) return `SMB_ST_PRP_OFFSET;
        end else begin
          if (prp2 % 4 != 0) return `SMB_ST_PRP_OFFSET;
        end
      end
    end
    if (n.pitype == 0) return `SMB_ST_SUCCESS;
    if (sqe[399] != sqe[413]) return `SMB_ST_INVALID_FIELD;
    if (sqe[408] && n.sts == 0) return `SMB_ST_INVALID_PI;
    if (sqe[409] && n.sts == 0) return `SMB_ST_INVALID_PI;
    if (n.pitype == 1 && sqe[410] && !ilbrt_matches(sqe, n)) return `SMB_ST_INVALID_PI;
    return `SMB_ST_SUCCESS;
  endfunction

  // Zone Management: transfer length in bytes and the descriptor's dword count
  function automatic longint unsigned zone_bytes(input bit [511:0] sqe, input ns_t n);
    if (sqe[7:0] == 8'h7A) return (longint'(sqe[415:384]) + 1) * 4;
    if (sqe[423:416] == 8'h10) return longint'(n.zdes) * 64;
    return 0;
  endfunction

  function automatic bit [14:0] zone_dwords(input bit [511:0] sqe, input ns_t n);
    if (sqe[7:0] == 8'h7A) return sqe[398:384];
    if (sqe[423:416] == 8'h10) return 15'(int'(n.zdes) * 16 - 1);
    return 15'd0;
  endfunction

  // Zone Management rows of the admission table, after the zoned check
  function automatic bit [10:0] expect_zone_admit(input bit [511:0] sqe, input ns_t n);
    bit send;
    bit all;
    bit [7:0] act;
    longint unsigned slba;
    longint unsigned bytes;
    longint unsigned prp1;
    longint unsigned prp2;
    longint unsigned span;
    send = (sqe[7:0] == 8'h79);
    all  = sqe[424];
    act  = sqe[423:416];
    slba = sqe[383:320];
    if ((!send || !all) && slba >= n.size) return `SMB_ST_LBA_RANGE;
    if (!send && longint'(sqe[415:384]) + 1 > 32768) return `SMB_ST_INVALID_FIELD;
    if (sqe[15:14] == 2'b11) return `SMB_ST_INVALID_FIELD;
    if (send) begin
      if (!all && (slba & ((64'd1 << n.zsze) - 64'd1)) != 0) return `SMB_ST_INVALID_FIELD;
      if (!(act inside {8'h01, 8'h02, 8'h03, 8'h04, 8'h05, 8'h10})) return `SMB_ST_INVALID_FIELD;
      if (act == 8'h10 && (all || n.zdes == 0)) return `SMB_ST_INVALID_FIELD;
    end else begin
      if (act > 8'h01) return `SMB_ST_INVALID_FIELD;
      if (act == 8'h01 && n.zdes == 0) return `SMB_ST_INVALID_FIELD;
    end
    // Only a Receive and an extension carry pointers
    if (send && act != 8'h10) return `SMB_ST_SUCCESS;
    bytes = zone_bytes(sqe, n);
    prp1  = sqe[255:192];
    prp2  = sqe[319:256];
    if (sqe[15:14] == 2'b00) begin
      if (prp1 % 4 != 0) return `SMB_ST_PRP_OFFSET;
      span = (prp1 % 4096) + bytes;
      if (span > 4096) begin
        if (span <= 8192) begin
          if (prp2 % 4096 != 0) return `SMB_ST_PRP_OFFSET;
        end else begin
          if (prp2 % 4 != 0) return `SMB_ST_PRP_OFFSET;
        end
      end
    end
    return `SMB_ST_SUCCESS;
  endfunction

  // Word in bits 95:32 of a back-end completion: a report length for a Receive, shorter
  // than, equal to or past the buffer, and any value for the others
  function automatic bit [63:0] be_word(input int cid);
    longint unsigned bytes;
    if (cmds[cid].sqe[7:0] != 8'h7A) return {$urandom, $urandom};
    bytes = zone_bytes(cmds[cid].sqe, ns[int'(cmds[cid].sqe[63:32])-1]);
    case ($urandom_range(6))
      0: return 64'd0;
      1: return bytes;
      2: return bytes + $urandom_range(1, 4096);
      3: return {$urandom | 32'h1, $urandom};
      4: return 64'h4_0000 + $urandom_range(0, 3);
      default: return 64'($urandom_range(0, int'(bytes)));
    endcase
  endfunction

  // Initial storage and reference field, laid out per format
  function automatic bit [79:0] srt_of(input bit [511:0] sqe, input ns_t n);
    bit [31:0] cdw2;
    bit [31:0] cdw3;
    bit [31:0] cdw14;
    cdw2  = sqe[95:64];
    cdw3  = sqe[127:96];
    cdw14 = sqe[479:448];
    case (n.pif)
      2'd0: return {48'd0, cdw14};
      2'd1: return {cdw2[15:0], cdw3, cdw14};
      default: return {32'd0, cdw3[15:0], cdw14};
    endcase
  endfunction

  // Reference tag width of a namespace
  function automatic int ref_width(input ns_t n);
    return field_width(n.pif) - int'(n.sts);
  endfunction

  function automatic bit ilbrt_matches(input bit [511:0] sqe, input ns_t n);
    bit [79:0] srt;
    bit [79:0] slba;
    int w;
    srt  = srt_of(sqe, n);
    slba = {16'd0, sqe[383:320]};
    w    = ref_width(n);
    for (int i = 0; i < w; i++) if (srt[i] != slba[i]) return 1'b0;
    return 1'b1;
  endfunction

  // Write a field back into the dwords that hold it
  function automatic bit [511:0] put_srt(input bit [511:0] sqe, input ns_t n, input bit [79:0] srt);
    bit [511:0] s;
    s = sqe;
    s[479:448] = srt[31:0];
    case (n.pif)
      2'd1: begin
        s[127:96] = srt[63:32];
        s[79:64]  = srt[79:64];
      end
      2'd2: s[111:96] = srt[47:32];
      default: ;
    endcase
    return s;
  endfunction

  function automatic int kind_of(input bit [511:0] sqe, input int qid);
    if (qid == 0) return KIND_ADMIN;
    case (sqe[7:0])
      8'h01:   return KIND_WRITE;
      8'h7D:   return KIND_WRITE;
      8'h79:   return (sqe[423:416] == 8'h10) ? KIND_WRITE : KIND_FLUSH;
      8'h02:   return KIND_READ;
      8'h7A:   return KIND_READ;
      default: return KIND_FLUSH;
    endcase
  endfunction

  // Expected descriptor
  function automatic bit [127:0] expect_desc(input cmd_t c, input int tag);
    bit [127:0] d;
    ns_t n;
    d = '0;
    n = ns[int'(c.sqe[63:32])-1];
    d[3:0]   = `SMB_DT_CMD;
    d[13:4]  = tag[9:0];
    d[21:14] = c.sqe[7:0];
    d[25:22] = 4'(int'(c.sqe[63:32]) - 1);
    d[27]    = n.lba4k;
    d[29:28] = n.pitype;
    d[30]    = c.urgent;
    d[112]   = ns_meta(n);
    d[113]   = ns_tuple16(n);
    if (n.pitype != 0) begin
      d[115:114] = n.pif;
      d[122:116] = n.sts;
    end
    // PI remap: a Zone Append with PIREMAP on PI type 1 or 2
    d[123] = (c.sqe[7:0] == 8'h7D) && c.sqe[409] && (n.pitype == 1 || n.pitype == 2);
    if (c.kind != KIND_FLUSH) begin
      d[26]     = c.sqe[414];
      d[95:32]  = c.sqe[383:320];
      d[111:96] = c.sqe[399:384];
    end
    // Zone Management: no FUA, the dword count and CDW13 in place of NLB and the format
    if (c.sqe[7:0] == 8'h79 || c.sqe[7:0] == 8'h7A) begin
      d[26]      = 1'b0;
      d[95:32]   = c.sqe[383:320];
      d[127:96]  = '0;
      d[110:96]  = zone_dwords(c.sqe, n);
      d[127:111] = c.sqe[432:416];
    end
    return d;
  endfunction

  // Expected transfer record
  function automatic bit [`SMB_XF_W-1:0] expect_xfer(input cmd_t c, input int tag, input bit move,
                                                      input int offset, input int len,
                                                      input int buflen);
    bit [`SMB_XF_W-1:0] x;
    ns_t n;
    int bytes;
    x = '0;
    x[9:0]     = tag[9:0];
    x[17:10]   = c.qid[7:0];
    x[21:20]   = c.sqe[15:14];
    x[128:65]  = c.sqe[255:192];
    x[192:129] = c.sqe[319:256];
    if (move) begin
      x[18]    = 1'b1;
      x[46:29] = len[17:0];
      x[64:47] = offset[17:0];
      // The whole buffer, which ends at the move's end when firmware gives 0
      x[`SMB_XF_TOTAL] = (buflen != 0) ? buflen[17:0] : 18'(offset + len);
      return x;
    end
    n = ns[int'(c.sqe[63:32])-1];
    // Zone Management moves plain dwords, and a Receive fills zeros past its report
    if (c.sqe[7:0] == 8'h79 || c.sqe[7:0] == 8'h7A) begin
      bytes = int'(zone_bytes(c.sqe, n));
      x[19] = c.urgent;
      x[22] = n.lba4k;
      x[46:29] = bytes[17:0];
      x[`SMB_XF_TOTAL] = bytes[17:0];
      if (c.sqe[7:0] == 8'h7A) begin
        x[`SMB_XF_ZFILL] = 1'b1;
        x[`SMB_XF_RLEN] = (lba_of_tag[tag] < 64'(bytes)) ? lba_of_tag[tag][17:0] : bytes[17:0];
      end
      return x;
    end
    bytes = (int'(c.sqe[399:384]) + 1) * (n.lba4k ? 4096 : 512);
    x[19]      = c.urgent;
    x[22]      = n.lba4k;
    x[24:23]   = n.pitype;
    x[25]      = (n.pitype != 0) && c.sqe[413];
    x[28:26]   = (n.pitype != 0) ? c.sqe[412:410] : 3'd0;
    x[46:29]   = bytes[17:0];
    x[`SMB_XF_TOTAL] = bytes[17:0];
    x[`SMB_XF_META] = ns_meta(n);
    x[`SMB_XF_TUPLE16] = ns_tuple16(n);
    x[256:193] = c.sqe[191:128];
    x[`SMB_XF_APPTAG] = c.sqe[495:480];
    x[`SMB_XF_APPMASK] = c.sqe[511:496];
    if (n.pitype != 0) begin
      x[`SMB_XF_SRT] = srt_of(c.sqe, n);
      x[`SMB_XF_PIF] = n.pif;
      x[`SMB_XF_STS] = n.sts;
      x[`SMB_XF_STC] = c.sqe[408];
    end
    return x;
  endfunction

  // Records of a Copy for smb_copy: the transfer of its range entries and its own fields
  function automatic bit [`SMB_XF_W-1:0] expect_copy_xfer(input cmd_t c, input int tag);
    bit [`SMB_XF_W-1:0] x;
    ns_t n;
    bit pi;
    int bytes;
    n     = ns[int'(c.sqe[63:32])-1];
    pi    = (n.pitype != 0);
    bytes = copy_bytes(c.sqe);
    x = '0;
    x[`SMB_XF_TAG]     = tag[9:0];
    x[`SMB_XF_QID]     = c.qid[7:0];
    x[`SMB_XF_URGENT]  = c.urgent;
    x[`SMB_XF_PSDT]    = c.sqe[15:14];
    x[`SMB_XF_PRP1]    = c.sqe[255:192];
    x[`SMB_XF_PRP2]    = c.sqe[319:256];
    x[`SMB_XF_BYTES]   = bytes[17:0];
    x[`SMB_XF_TOTAL]   = bytes[17:0];
    x[`SMB_XF_RLEN]    = bytes[17:0];
    x[`SMB_XF_LBA4K]   = n.lba4k;
    x[`SMB_XF_META]    = ns_meta(n);
    x[`SMB_XF_TUPLE16] = ns_tuple16(n);
    x[`SMB_XF_PITYPE]  = n.pitype;
    x[`SMB_XF_APPTAG]  = c.sqe[495:480];
    x[`SMB_XF_APPMASK] = c.sqe[511:496];
    if (pi) begin
      x[`SMB_XF_PIF]   = n.pif;
      x[`SMB_XF_STS]   = n.sts;
      x[`SMB_XF_PRACT] = c.sqe[413];
      x[`SMB_XF_PRCHK] = c.sqe[412:410];
      x[`SMB_XF_STC]   = c.sqe[409];
      x[`SMB_XF_SRT]   = srt_of(c.sqe, n);
    end
    return x;
  endfunction

  function automatic bit [`SMB_CP_W-1:0] expect_copy_record(input cmd_t c);
    bit [`SMB_CP_W-1:0] r;
    bit pi;
    pi = (ns[int'(c.sqe[63:32])-1].pitype != 0);
    r = '0;
    r[`SMB_CP_SDLBA] = c.sqe[383:320];
    r[`SMB_CP_NR]    = c.sqe[391:384];
    r[`SMB_CP_NSIDX] = 4'(int'(c.sqe[63:32]) - 1);
    r[`SMB_CP_FMT1]  = copy_fmt1(c.sqe);
    r[`SMB_CP_FUA]   = c.sqe[414];
    if (pi) begin
      r[`SMB_CP_PRINFOR] = c.sqe[399:396];
      r[`SMB_CP_STCR]    = c.sqe[408];
    end
    return r;
  endfunction

  // Build an entry of the given kind
  function automatic bit [511:0] make_sqe(input int qid, input int gen, input int cid);
    bit [511:0] s;
    ns_t n;
    int nsidx;
    int opc;
    int nlb;
    longint unsigned slba;
    longint unsigned bytes;
    longint unsigned prp1;
    longint unsigned span;
    s = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
         $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    s[31:16] = cid[15:0];
    if (qid == 0) begin
      s[7:0] = 8'h06;
      if (aer_live < 8 && chance(aer_pct)) begin
        s[7:0] = `SMB_OPC_ADMIN_AER;
        aer_live++;
      end
      return s;
    end
    s[9:8]   = 2'd0;
    s[15:14] = 2'd0;
    s[13:10] = 4'd0;

    // Pick a valid namespace and shape
    do nsidx = rand_range(0, 14); while (!ns_usable(ns[nsidx]));
    if (gen == GEN_LBA_RANGE) nsidx = 3;
    if (gen == GEN_PI || gen == GEN_MPTR) nsidx = chance(50) ? 1 : 3;
    if (gen == GEN_PI_REF) nsidx = ref_ns[$urandom_range(ref_ns.size() - 1)];
    if (gen == GEN_PI_STC) nsidx = stc_ns[$urandom_range(stc_ns.size() - 1)];
    if (gen_ns >= 0) nsidx = gen_ns;
    n = ns[nsidx];
    s[63:32] = nsidx + 1;
    if (gen_flush_only) opc = 0;
    else opc = chance(20) ? 0 : (chance(50) ? 1 : 2);
    if (gen >= GEN_LBA_RANGE && gen != GEN_BROADCAST) opc = chance(50) ? 1 : 2;
    if (force_writes) opc = 1;
    s[7:0] = opc[7:0];
    if (ns[nsidx].lba4k) nlb = chance(70) ? rand_range(0, 3) : rand_range(0, 31);
    else nlb = chance(70) ? rand_range(0, 15) : rand_range(0, 255);
    if (gen == GEN_MDTS) nlb = ns[nsidx].lba4k ? rand_range(32, 65535) : rand_range(256, 65535);
    s[399:384] = nlb[15:0];
    if (ns[nsidx].size > 64'd1 << 32) slba = {$urandom, $urandom} % (64'd1 << 32);
    else slba = {$urandom, $urandom} % (ns[nsidx].size - nlb);
    if (gen == GEN_MDTS) slba = 0;
    if (gen == GEN_LBA_RANGE) slba = ns[nsidx].size - nlb + {$urandom} % 4;
    s[383:320] = slba;
    bytes = (nlb + 1) * (ns[nsidx].lba4k ? 4096 : 512);

    // Pointers
    prp1 = {$urandom, $urandom} & ~64'h3;
    if (chance(50)) prp1 = prp1 & ~64'hFFF;
    s[255:192] = prp1;
    span = (prp1 % 4096) + bytes;
    if (span <= 8192) s[319:256] = {$urandom, $urandom} & ~64'hFFF;
    else s[319:256] = {$urandom, $urandom} & ~64'h7;
    s[413] = $urandom_range(1);

    // Data pointer type, with MPTR aligned as the type needs
    if (chance(sgl_pct)) s[15:14] = chance(50) ? 2'b01 : 2'b10;
    if (s[15:14] == 2'b01) s[191:128] = {$urandom, $urandom};
    else s[191:128] = {$urandom, $urandom} & ~64'h7;
    if (s[15:14] != 2'b00 && chance(50)) s[255:192] = {$urandom, $urandom};

    // Keep the protection fields within the rules, PRCHK and the other dwords stay random
    if (n.pitype == 1 && s[410]) s = put_srt(s, n, srt_matching(s, n));
    if (n.pitype != 0 && n.sts == 0) s[408] = 1'b0;

    // Break one rule
    case (gen)
      GEN_BAD_OPC: s[7:0] = 8'h03 + 8'($urandom_range(200));
      GEN_FUSE: s[9:8] = 2'($urandom_range(1, 3));
      GEN_NSID_ZERO: s[63:32] = 0;
      GEN_NSID_BIG: s[63:32] = chance(50) ? 17 : {$urandom} | 32'h100;
      GEN_NS_INVALID: s[63:32] = chance(50) ? 3 : 16;
      GEN_BROADCAST: begin
        s[7:0]   = 8'h00;
        s[63:32] = 32'hFFFF_FFFF;
      end
      GEN_PSDT: s[15:14] = 2'b11;
      GEN_PRP1: begin
        s[15:14]   = 2'b00;
        s[193:192] = 2'($urandom_range(1, 3));
      end
      GEN_PRP2_PAGE: begin
        s[15:14]   = 2'b00;
        s[399:384] = ns[nsidx].lba4k ? 16'd0 : 16'd7;
        s[255:192] = (prp1 & ~64'hFFF) | 64'h100;
        s[319:256] = ({$urandom, $urandom} & ~64'hFFF) | 64'h8;
        s[383:320] = 0;
      end
      GEN_PRP2_LIST: begin
        s[15:14]   = 2'b00;
        s[399:384] = ns[nsidx].lba4k ? 16'd3 : 16'd31;
        s[255:192] = prp1 & ~64'hFFF;
        s[319:256] = ({$urandom, $urandom} & ~64'h7) | 64'h2;
        s[383:320] = 0;
      end
      // PRACT clear is accepted, and so is a byte-aligned MPTR with PSDT 01b
      GEN_PI: begin
        s[413] = 1'b0;
        if (chance(50)) begin
          s[15:14]   = 2'b01;
          s[191:128] = {$urandom, $urandom} | 64'h1;
        end
      end
      GEN_MPTR: begin
        // A bad ILBRT as well, which the MPTR check comes before
        if (n.pitype == 1 && ref_width(n) > 0 && chance(50)) begin
          s[410] = 1'b1;
          s = put_srt(s, n, srt_broken(s, n));
        end
        s[191:128] = {$urandom, $urandom};
        if (chance(50)) begin
          s[15:14]    = 2'b00;
          s[129:128]  = 2'($urandom_range(1, 3));
          s[193:192]  = 2'b00;
        end else begin
          s[15:14]    = 2'b10;
          s[130:128]  = 3'($urandom_range(1, 7));
        end
      end
      GEN_PI_REF: begin
        s[410] = 1'b1;
        s = put_srt(s, n, srt_broken(s, n));
      end
      GEN_PI_STC: s[408] = 1'b1;
      default: ;
    endcase

    // Turn a valid Write on a zoned namespace into a Zone Append at a zone start, mostly
    // with the PIREMAP that its PI type needs
    if (gen == GEN_VALID && opc == 1 && n.zoned && chance(za_pct)) begin
      s[7:0] = 8'h7D;
      s[383:320] = slba & ~((64'd1 << n.zsze) - 64'd1);
      s[409] = chance(90) ? (n.pitype != 3) : $urandom_range(1);
      if (n.pitype == 1 && s[410]) s = put_srt(s, n, srt_matching(s, n));
    end
    if (gen == GEN_VALID && n.zoned && chance(zm_pct)) s = zone_sqe(s, n);
    if (gen == GEN_VALID && chance(copy_pct)) s = copy_from(s, n, nsidx);
    return s;
  endfunction

  // Turn an entry into a Zone Management command, mostly valid, with the pointers that its
  // length needs
  function automatic bit [511:0] zone_sqe(input bit [511:0] sqe, input ns_t n);
    bit [511:0] s;
    bit [7:0] sends[6] = '{8'h01, 8'h02, 8'h03, 8'h04, 8'h05, 8'h10};
    longint unsigned slba;
    longint unsigned span;
    s = sqe;
    s[7:0] = chance(50) ? 8'h79 : 8'h7A;
    slba = s[383:320];
    if (chance(90)) slba = slba & ~((64'd1 << n.zsze) - 64'd1);
    s[383:320] = slba;
    if (s[7:0] == 8'h79) begin
      s[423:416] = chance(90) ? sends[$urandom_range(5)] : 8'($urandom);
      s[424] = chance(20);
    end else begin
      s[423:416] = chance(90) ? 8'($urandom_range(1)) : 8'($urandom);
      s[415:384] = chance(80) ? $urandom_range(0, 1023) :
          (chance(80) ? $urandom_range(0, 32767) : $urandom);
    end
    span = (s[255:192] % 4096) + zone_bytes(s, n);
    if (span <= 8192) s[319:256] = {$urandom, $urandom} & ~64'hFFF;
    else s[319:256] = {$urandom, $urandom} & ~64'h7;
    return s;
  endfunction

  // Turn an entry into a Copy, mostly valid, with pointers for its range entries
  function automatic bit [511:0] copy_from(input bit [511:0] sqe, input ns_t n, input int nsidx);
    bit [511:0] s;
    bit wide;
    int msrc;
    longint unsigned span;
    s = sqe;
    wide = (n.pitype != 0) && (n.pif != 2'd0);
    msrc = copy_msrc(nsidx);
    s[7:0] = 8'h19;
    s[391:384] = chance(90) ? 8'($urandom_range(msrc)) : 8'($urandom);
    s[395:392] = chance(95) ? (wide ? 4'd1 : 4'd0) : 4'($urandom);
    s[399:396] = $urandom;
    if (chance(90)) s[399] = s[413];
    if (n.sts == 0 && chance(90)) s[409:408] = 2'b00;
    if (n.pitype == 1 && s[410] && chance(90)) s = put_srt(s, n, srt_matching(s, n));
    span = (s[255:192] % 4096) + longint'(copy_bytes(s));
    if (span <= 8192) s[319:256] = {$urandom, $urandom} & ~64'hFFF;
    else s[319:256] = {$urandom, $urandom} & ~64'h3;
    return s;
  endfunction

  // The field with ILBRT set to the low bits of SLBA, and with one of those bits flipped
  function automatic bit [79:0] srt_matching(input bit [511:0] sqe, input ns_t n);
    bit [79:0] srt;
    bit [79:0] slba;
    srt  = srt_of(sqe, n);
    slba = {16'd0, sqe[383:320]};
    for (int i = 0; i < ref_width(n); i++) srt[i] = slba[i];
    return srt;
  endfunction

  function automatic bit [79:0] srt_broken(input bit [511:0] sqe, input ns_t n);
    bit [79:0] srt;
    srt = srt_matching(sqe, n);
    srt[$urandom_range(ref_width(n) - 1)] ^= 1'b1;
    return srt;
  endfunction

  // Queue n entries of one queue behind a reservation
  task automatic fetch_read(input int qid, input int n);
    item_t it;
    int gen;
    int cid;
    for (int k = 0; k < n; k++) begin
      if (cid_list.size() > 0) begin
        cid = cid_list.pop_front();
      end else begin
        do begin
          next_cid = (next_cid + 1) % 65536;
        end while (cmds.exists(next_cid));
        cid = next_cid;
      end
      gen = GEN_VALID;
      if (gen_force_kind >= 0) gen = gen_force_kind;
      else if (qid != 0 && chance(gen_invalid_pct)) gen = rand_range(1, GEN_KINDS - 1);
      if (qid != 0 && chance(gen_drop_pct)) begin
        drop_q.push_back(qid);
        continue;
      end
      gen_count[gen]++;
      it.sqe    = make_sqe(qid, gen, cid);
      it.qid    = qid;
      it.cqid   = (qid == 0) ? 0 : 1 + (qid % 7);
      it.urgent = (qid != 0) && chance(gen_urgent_pct);
      // Keep the key unused while the entry travels
      cmds[cid].kind = -1;
      send_q.push_back(it);
    end
  endtask

  // Reset the model with the design
  task automatic model_reset();
    cmds.delete();
    tag_cid.delete();
    exp_desc_q.delete();
    sent_q.delete();
    exp_mbx_q.delete();
    exp_copy_q.delete();
    send_q.delete();
    drop_q.delete();
    free_q.delete();
    move_q.delete();
    free_sqid_q.delete();
    for (int t = 0; t < EV_TYPES; t++) evq[t].delete();
    for (int t = 0; t < NTAG; t++) in_use[t] = 1'b0;
    for (int q = 0; q < NQ; q++) model_inflight[q] = 0;
    model_avail  = NTAG;
    in_use_count = 0;
    abort_open   = 1'b0;
    early_abort.delete();
    unindexed.delete();
    pop_q.delete();
    tmo_expect_q.delete();
    tmo_deadline_q.delete();
    restop_q.delete();
    restop_status_q.delete();
    restop_deadline_q.delete();
    aer_due     = 0;
    aer_grants  = 0;
    aer_cpls    = 0;
    aer_live    = 0;
    aer_granted = 1'b0;
  endtask

  function automatic void schedule(input int typ, input ev_t e);
    evq[typ].push_back(e);
  endfunction

  function automatic bit [10:0] random_status(input int typ);
    if (!chance(err_pct)) return `SMB_ST_SUCCESS;
    case (typ)
      EV_BEC:  return chance(50) ? `SMB_ST_WRITE_FAULT : `SMB_ST_READ_ERROR;
      EV_H2D:  return chance(50) ? `SMB_ST_DATA_XFER_ERROR : `SMB_ST_GUARD_ERROR;
      EV_D2H:  return chance(50) ? `SMB_ST_DATA_XFER_ERROR : `SMB_ST_REFTAG_ERROR;
      default: return `SMB_ST_INTERNAL_ERROR;
    endcase
  endfunction

  // Take first use of a tag
  task automatic claim_tag(input int tag, input int cid);
    if (in_use[tag]) fail($sformatf("tag %0d handed out twice (cid %0d)", tag, cid));
    in_use[tag]  = 1'b1;
    tag_cid[tag] = cid;
    cmds[cid].tag = tag;
    in_use_count++;
    if (in_use_count > peak_in_use) peak_in_use = in_use_count;
    if (first_tag_seen < 0) first_tag_seen = tag;
  endtask

  task automatic mark_due(input int cid, input bit [10:0] status, input bit [31:0] dw0);
    cmds[cid].cpl_due    = 1'b1;
    cmds[cid].exp_status = status;
    cmds[cid].exp_dw0    = dw0;
    cmds[cid].exp_dw1    = 32'd0;
  endtask

  // Join one event into the model
  task automatic join_event(input int typ, input int tag, input bit [10:0] status,
                            input bit [31:0] dw0);
    int cid;
    if (!tag_cid.exists(tag)) begin
      fail($sformatf("event %0d for unknown tag %0d", typ, tag));
      return;
    end
    cid = tag_cid[tag];
    if (typ == EV_BEC) cmds[cid].bec_done = 1'b1;
    // A Copy completes on the event of smb_copy, and its back-end completions go there
    if (cmds[cid].copy) begin
      if (typ == EV_CPE) begin
        mark_due(cid, read_status(cid, status), 32'd0);
      end else if (typ == EV_BEC) begin
        copy_bec_ignored++;
        copy_bec_left[cid]--;
        copy_cpe_go(cid);
      end else begin
        fail($sformatf("event %0d for Copy cid %0d", typ, cid));
      end
      return;
    end
    case (cmds[cid].kind)
      KIND_WRITE: begin
        if (typ == EV_H2D) cmds[cid].data_done = 1'b1;
        // A Zone Append or an extension is placed by its back-end completion with success
        if (typ == EV_BEC && cmds[cid].place && status == 0) begin
          cmds[cid].placed = 1'b1;
          cmds[cid].lba    = bec_lba_seen;
          za_placed++;
        end
        if (!cmds[cid].err_set && status != 0) begin
          cmds[cid].err_set   = 1'b1;
          cmds[cid].first_err = status;
        end
        // The back end answers a Zone Append or an extension after its data-done
        if (typ == EV_H2D && cmds[cid].place) schedule_append_bec(cid, tag, status);
        if (cmds[cid].bec_done && cmds[cid].data_done) begin
          if (cmds[cid].placed) begin
            // A timeout before the placement does not count, success carries the LBA
            mark_due(cid, cmds[cid].err_set ? cmds[cid].first_err : 11'd0, 32'd0);
            if (!cmds[cid].err_set && cmds[cid].append) begin
              cmds[cid].exp_dw0 = cmds[cid].lba[31:0];
              cmds[cid].exp_dw1 = cmds[cid].lba[63:32];
            end
          end else begin
            mark_due(cid, read_status(cid, cmds[cid].err_set ? cmds[cid].first_err : 11'd0),
                     32'd0);
          end
        end
      end
      KIND_READ: begin
        if (typ == EV_BEC && (status != 0 || cmds[cid].halted))
          mark_due(cid, read_status(cid, status), 32'd0);
        else if (typ == EV_BEC) cmds[cid].await_d2hq = 1'b1;
        else mark_due(cid, read_status(cid, status), 32'd0);
      end
      KIND_FLUSH: begin
        // A Send is placed by its back-end completion with success
        if (typ == EV_BEC && cmds[cid].place && status == 0) begin
          cmds[cid].placed = 1'b1;
          zm_placed++;
        end
        mark_due(cid, cmds[cid].placed ? 11'd0 : read_status(cid, status), 32'd0);
      end
      default: begin
        mark_due(cid, status, dw0);
        if (cmds[cid].aer) aer_due++;
      end
    endcase
  endtask

  // The back end of a Zone Append: its completion follows the data-done, it places the data
  // only after a successful data-done and never after a found Abort, unless a test forces
  // the status
  task automatic schedule_append_bec(input int cid, input int tag, input bit [10:0] data_status);
    ev_t e;
    e.tag  = tag;
    e.move = 1'b0;
    e.due  = be_hold ? -1 : cycle + rand_range(1, max_delay);
    e.lba  = {$urandom, $urandom};
    if (za_bec_status.exists(cid)) e.status = za_bec_status[cid];
    else if (data_status != 0) e.status = `SMB_ST_WRITE_FAULT;
    else if (cmds[cid].exp_abort) e.status = `SMB_ST_INTERNAL_ERROR;
    else if (chance(err_pct)) e.status = ZONE_IS_FULL;
    else e.status = `SMB_ST_SUCCESS;
    schedule(EV_BEC, e);
  endtask

  // Monitor and model at the clock edge, then the drivers with nonblocking assignments,
  // and then the test tasks through the tick event
  event tick;
  // The Abort lookup's compare state as the edge samples it, taken before the tick wakes
  // the tests, because the simulators resume them at different points of the edge
  bit   abort_compare_next = 1'b0;
  bit   reset_hold = 1'b1;

  // Values at the last edge for the test tasks, which may resume after the edge's updates
  bit   edge_sqe_taken = 1'b0;
  bit   edge_mbx = 1'b0;
  bit   edge_outputs = 1'b0;
  bit   edge_idle = 1'b0;
  bit   edge_move_wait = 1'b0;
  bit   edge_move_pass = 1'b0;
  bit   admit_prev = 1'b0;
  bit   cpe_prev = 1'b0;

  always @(posedge clk) begin
    cycle++;
    edge_sqe_taken = sqe_valid && sqe_ready;
    edge_mbx       = mbx_valid;
    edge_outputs   = cmd_valid || cpl_valid || h2dq_valid || d2hq_valid;
    edge_idle      = idle;
    edge_move_wait = fwm_valid && !fwm_dir && dut.u_move.h2d_move_count == 3'd4;
    edge_move_pass = edge_move_wait && fwm_ready[0];
    if (format_on) format_step();
    if (meta_on) meta_step();
    if (cycle > WATCHDOG) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
    // Readies are low from the second cycle of a reset through the first cycle after it
    if (!reset_prev && (sqe_ready || (fwm_ready != 2'b00) || fwc_ready || abr_ready))
      fail("a ready is high in a cycle after a reset edge");
    if (!rst_n) begin
      if (!reset_prev && (cmd_valid || cpl_valid || h2dq_valid || d2hq_valid || mbx_valid))
        fail("a valid is high after the first reset cycle");
      reset_prev = 1'b0;
      admit_prev = 1'b0;
      cpe_prev   = 1'b0;
    end else begin
      reset_prev = 1'b1;
      monitor_cycle();
    end
    rst_n <= !reset_hold;
    if (reset_hold) clear_inputs();
    else drive_cycle();
    abort_compare_next = (dut.u_cid.ab_state_reg == 3'd2) && (dut.u_cid.ab_wait_reg == 0);
    ->tick;
  end

  task automatic monitor_cycle();
    int cid;
    int tag;
    int k;
    ev_t e;
    sent_t sent;
    bit [`SMB_XF_W-1:0] x;

    // Hold idle low while a command taken at the last edge is in admission
    if (admit_prev && idle) fail("idle while a command taken at the last edge is in admission");
    admit_prev = sqe_valid && sqe_ready && !qsc_stop;

    // Hold idle low while a move-done or a Copy completion taken at the last edge waits
    if (mvd_valid && idle) fail("idle while a move-done is offered");
    if (cpe_prev && idle) fail("idle while a Copy completion taken at the last edge waits");
    cpe_prev = cpe_valid && !qsc_clear;

    // Counts as the design saw them up to the last edge
    if (tag_avail != model_avail)
      fail($sformatf("tag_avail %0d, model %0d", tag_avail, model_avail));
    if (admin_inflight != model_inflight[0])
      fail($sformatf("admin_inflight %0d, model %0d", admin_inflight, model_inflight[0]));
    for (int q = 0; q < NQ; q++) begin
      if (sq_inflight_nz[q] != (model_inflight[q] != 0))
        fail($sformatf("sq_inflight_nz[%0d] %0d, model count %0d", q, sq_inflight_nz[q],
                       model_inflight[q]));
    end
    // The design looks up the owner of a freed tag a cycle later
    while (free_sqid_q.size() > 0) model_inflight[free_sqid_q.pop_front()]--;

    // Reservations and drops
    if (tag_rsv_valid) begin
      model_avail -= tag_rsv_count;
      model_inflight[tag_rsv_qid] += tag_rsv_count;
    end
    if (fetch_drop_valid) begin
      model_avail++;
      model_inflight[fetch_drop_qid]--;
    end

    // Firmware pops, an Asynchronous Event Request leaves the admin count
    if (mbx_pop_valid) begin
      if (!tag_cid.exists(mbx_pop_tag)) begin
        fail($sformatf("pop of unknown tag %0d", mbx_pop_tag));
      end else if (!qsc_stop) begin
        cid = tag_cid[mbx_pop_tag];
        cmds[cid].popped = 1'b1;
        if (cmds[cid].aer) model_inflight[0]--;
        firmware_act(cid, mbx_pop_tag);
      end
    end
    if (tag_free_valid) begin
      tag = tag_free_tag;
      model_avail++;
      if (!in_use[tag] || !tag_cid.exists(tag)) begin
        fail($sformatf("tag %0d freed while not in use", tag));
      end else begin
        in_use[tag] = 1'b0;
        in_use_count--;
        unindexed.delete(tag);
        if (!(cmds[tag_cid[tag]].aer && cmds[tag_cid[tag]].popped))
          free_sqid_q.push_back(cmds[tag_cid[tag]].qid);
        if (cmds[tag_cid[tag]].aer) aer_live--;
        cmds.delete(tag_cid[tag]);
        tag_cid.delete(tag);
      end
    end

    // Entries taken by admission
    if (sqe_valid && sqe_ready) sqe_taken = 1'b1;
    if (fwm_valid && fwm_ready[fwm_dir]) fwm_taken = 1'b1;
    if (abr_valid && abr_ready) abr_taken = 1'b1;
    if (sqe_valid && sqe_ready && !qsc_stop) begin
      cid = sqe_data[31:16];
      cmds[cid].sqe          = sqe_data;
      cmds[cid].qid          = sqe_qid;
      cmds[cid].cqid         = sqe_cqid;
      cmds[cid].urgent       = sqe_urgent;
      cmds[cid].kind         = kind_of(sqe_data, sqe_qid);
      cmds[cid].admit_status = expect_admit(sqe_data, sqe_qid);
      cmds[cid].tag          = -1;
      cmds[cid].moves        = 0;
      cmds[cid].cpl_seen     = 1'b0;
      cmds[cid].exp_abort    = 1'b0;
      cmds[cid].exp_delete   = 1'b0;
      cmds[cid].stop_tag     = -1;
      cmds[cid].aer          = (sqe_qid == 0) && (sqe_data[7:0] == `SMB_OPC_ADMIN_AER);
      cmds[cid].popped       = 1'b0;
      cmds[cid].timed_out    = 1'b0;
      cmds[cid].halted       = 1'b0;
      cmds[cid].write_halted = 1'b0;
      cmds[cid].no_record    = 1'b0;
      cmds[cid].aer_granted  = 1'b0;
      cmds[cid].append       = (sqe_qid != 0) && (sqe_data[7:0] == 8'h7D);
      cmds[cid].place        = (sqe_qid != 0) && (sqe_data[7:0] == 8'h7D || sqe_data[7:0] == 8'h79);
      cmds[cid].placed       = 1'b0;
      cmds[cid].lba          = '0;
      cmds[cid].exp_dw1      = '0;
      cmds[cid].copy         = (sqe_qid != 0) && (sqe_data[7:0] == 8'h19);
      cmds[cid].copy_taken   = 1'b0;
      cmds[cid].copy_skip    = 1'b0;
      admit_count++;
      count_pi_case(sqe_data, sqe_qid, cmds[cid].admit_status);
      if (sqe_qid == 0) exp_mbx_q.push_back(cid);
      else if (cmds[cid].admit_status == 0 && cmds[cid].copy) exp_copy_q.push_back(cid);
      else if (cmds[cid].admit_status == 0) exp_desc_q.push_back(cid);
      else begin
        mark_due(cid, cmds[cid].admit_status, 32'd0);
        admit_errors++;
      end
    end

    // Error-log events
    if (ev_valid) begin
      if (ev_data[`SMB_EV_CODE] == `SMB_EVC_ADMIT_ERROR) begin
        admit_events++;
        if (ev_data[`SMB_EV_INFO] == 0) fail("admission event without a status");
      end else if (ev_data[`SMB_EV_CODE] == `SMB_EVC_CID_UNINDEXED) begin
        unindexed_events++;
        unindexed[ev_data[`SMB_EV_TAG]] = 1'b1;
      end else if (ev_data[`SMB_EV_CODE] == `SMB_EVC_PARITY) begin
        parity_events++;
        parity_tag_seen = ev_data[`SMB_EV_TAG];
      end else begin
        fail($sformatf("unexpected event code %h", ev_data[`SMB_EV_CODE]));
      end
    end

    // Descriptors, in admission order
    if (cmd_valid && cmd_ready) begin
      if (exp_desc_q.size() == 0) begin
        fail("descriptor with no valid command waiting");
      end else begin
        cid = exp_desc_q.pop_front();
        tag = cmd_desc[13:4];
        claim_tag(tag, cid);
        if (cmd_desc != expect_desc(cmds[cid], tag))
          fail($sformatf("descriptor cid %0d: got %h expected %h", cid, cmd_desc,
                         expect_desc(cmds[cid], tag)));
        if (cmd_write != (cmds[cid].kind == KIND_WRITE))
          fail($sformatf("descriptor cid %0d: write flag %0d", cid, cmd_write));
        seen_remap[cid] = cmd_desc[123];

        // Hand the descriptor over on m_desc a few cycles later, as smb_be reports it
        sent.due    = cycle + rand_range(1, 6);
        sent.tag    = tag;
        sent.write  = cmd_write;
        sent.urgent = cmd_desc[`SMB_DESC_URGENT];
        sent_q.push_back(sent);

        // The completion of a Zone Append is scheduled at its data-done
        if (!(cmds[cid].place && cmds[cid].kind == KIND_WRITE) && !be_hold) begin
          e.due = sent.due + rand_range(1, max_delay);
          e.tag = tag;
          e.status = random_status(EV_BEC);
          e.move = 1'b0;
          e.lba = be_word(cid);
          if (za_bec_status.exists(cid)) e.status = za_bec_status[cid];
          schedule(EV_BEC, e);
        end else if (!(cmds[cid].place && cmds[cid].kind == KIND_WRITE)) begin
          e.due = -1;
          e.tag = tag;
          e.status = random_status(EV_BEC);
          e.move = 1'b0;
          e.lba = be_word(cid);
          if (za_bec_status.exists(cid)) e.status = za_bec_status[cid];
          schedule(EV_BEC, e);
        end
      end
    end

    if (aer_return_valid && !mbx_valid) fail("admin CQ entry released with no mailbox entry");

    // Mailbox, in admission order
    if (mbx_valid) begin
      if (exp_mbx_q.size() == 0) begin
        fail("mailbox entry with no admin command waiting");
      end else begin
        cid = exp_mbx_q.pop_front();
        claim_tag(mbx_tag, cid);
        if (mbx_sqe != cmds[cid].sqe) fail($sformatf("mailbox entry of cid %0d differs", cid));
        if (aer_return_valid != cmds[cid].aer)
          fail($sformatf("admin cid %0d: CQ entry release %0d, AER %0d", cid, aer_return_valid,
                         cmds[cid].aer));
        if (aer_return_valid) aer_returns++;
        e.due = cycle + rand_range(1, max_delay);
        e.tag = mbx_tag;
        pop_q.push_back(e);
      end
    end
    monitor_tail();
  endtask

  // Count the protection cases that admission met
  function automatic void count_pi_case(input bit [511:0] sqe, input int qid,
                                        input bit [10:0] status);
    ns_t n;
    int nsid;
    nsid = int'(sqe[63:32]);
    if (qid == 0 || nsid < 1 || nsid > `SMB_NNS || kind_of(sqe, qid) == KIND_FLUSH) return;
    if (sqe[7:0] == 8'h79 || sqe[7:0] == 8'h7A) return;
    n = ns[nsid-1];
    if (!ns_usable(n) || n.pitype == 0) return;
    if (!ilbrt_matches(sqe, n) && sqe[410]) begin
      if (n.pitype == 1 && status == `SMB_ST_INVALID_PI) cov_ref_bad[n.pif]++;
      if (n.pitype == 1 && status == `SMB_ST_INVALID_FIELD) cov_order++;
      if (n.pitype != 1 && status == `SMB_ST_SUCCESS) cov_ref_other++;
    end
    if (n.pitype == 1 && !ilbrt_matches(sqe, n) && !sqe[410] && status == `SMB_ST_SUCCESS)
      cov_ref_off[n.pif]++;
    if (sqe[408] && n.sts == 0 && status == `SMB_ST_INVALID_PI) cov_stc_bad++;
  endfunction

  // Firmware acts on an admin command once it has popped it
  task automatic firmware_act(input int cid, input int tag);
    ev_t e;
    e.due  = cycle + rand_range(1, max_delay);
    e.tag  = tag;
    e.move = 1'b0;
    if (!cmds[cid].aer && chance(50)) begin
      e.dir    = $urandom_range(1);
      e.offset = rand_range(0, 4096) & ~3;
      e.len    = rand_range(1, 2048) * 4;
      e.buflen = chance(50) ? 0 : e.offset + e.len + rand_range(0, 1024) * 4;
      e.status = 0;
      schedule(EV_FWM, e);
      cmds[cid].moves = 1;
    end else begin
      e.status = chance(err_pct) ? `SMB_ST_INVALID_FIELD : `SMB_ST_SUCCESS;
      e.dw0    = $urandom;
      schedule(EV_FWC, e);
    end
  endtask

  task automatic monitor_tail();
    int cid;
    int k;
    ev_t e;
    bit [`SMB_XF_W-1:0] x;

    // Transfer records
    if (h2dq_valid && h2dq_ready) begin
      x = h2dq_xfer;
      check_xfer(x, 1'b1);
    end
    if (d2hq_valid && d2hq_ready) begin
      x = d2hq_xfer;
      check_xfer(x, 1'b0);
    end
    if (cpq_valid && cpq_ready) check_copy();

    // Join events as the design saw them, the back end first
    if (bec_valid) begin
      bec_lba_seen = bec_lba;
      lba_of_tag[bec_tag] = bec_lba;
      join_event(EV_BEC, bec_tag, bec_status, 0);
    end
    if (h2d_done_valid && !h2d_done_move) fail("Write data-done from the stream side");
    if (dd_shown_valid) join_event(EV_H2D, dd_shown_tag, dd_shown_status, 0);
    if (sent_valid && sent_write) begin
      if (!tag_cid.exists(int'(sent_tag))) fail($sformatf("handshake of free tag %0d", sent_tag));
      else cmds[tag_cid[int'(sent_tag)]].await_h2dq = 1'b1;
    end
    if (d2h_done_valid && !d2h_done_move) join_event(EV_D2H, d2h_done_tag, d2h_done_status, 0);
    if (fwc_valid && fwc_ready) join_event(EV_FWC, fwc_tag, fwc_status, fwc_dw0);
    if (cpe_valid) join_event(EV_CPE, cpe_tag, cpe_status, 0);
    if (h2d_done_valid && h2d_done_move) begin
      e.tag    = h2d_done_tag;
      e.status = h2d_done_status;
      move_q.push_back(e);
    end
    if (d2h_done_valid && d2h_done_move) begin
      e.tag    = d2h_done_tag;
      e.status = d2h_done_status;
      move_q.push_back(e);
    end

    // Move done, then the firmware completes the admin command
    if (mvd_valid) begin
      k = -1;
      foreach (move_q[j]) if (k < 0 && move_q[j].tag == mvd_tag) k = j;
      if (k < 0) begin
        fail($sformatf("move done for tag %0d with no move finished", mvd_tag));
      end else begin
        e = move_q[k];
        move_q.delete(k);
        if (mvd_status != e.status)
          fail($sformatf("move done tag %0d status %h, expected %h", mvd_tag, mvd_status,
                         e.status));
        e.due    = cycle + rand_range(1, max_delay);
        e.status = chance(err_pct) ? `SMB_ST_INTERNAL_ERROR : `SMB_ST_SUCCESS;
        e.dw0    = $urandom;
        e.move   = 1'b0;
        schedule(EV_FWC, e);
      end
    end

    // Completions
    if (cpl_valid && cpl_ready) check_cpl();

    // Abort answers and stops
    if (stop_valid && stop_status == `SMB_ST_ABORT_REQUESTED) abort_stops++;
    if (stop_valid && stop_status == `SMB_ST_ABORT_REQUESTED && !(abs_valid && abs_found))
      check_restop();
    if (stop_valid && stop_status == `SMB_ST_INTERNAL_ERROR) begin
      if (tmo_expect_q.size() > 0 && tmo_expect_q[0] == stop_tag) check_tmo_stop();
      else check_restop();
    end
    if (restop_deadline_q.size() > 0 && cycle > restop_deadline_q[0])
      fail($sformatf("no repeated stop for tag %0d", restop_q[0]));
    if (stop_valid && stop_status != `SMB_ST_ABORT_REQUESTED &&
        stop_status != `SMB_ST_INTERNAL_ERROR)
      fail($sformatf("stop with status %h", stop_status));
    if (stop_valid && stop_status == `SMB_ST_INTERNAL_ERROR && abs_valid && abs_found)
      fail("timeout stop in the cycle of an Abort stop");
    if (tmo_deadline_q.size() > 0 && cycle > tmo_deadline_q[0])
      fail($sformatf("no timeout stop for tag %0d", tmo_expect_q[0]));
    if (abs_valid) check_abort_answer();

    // Timeouts from the sweep
    if (tmo_valid) take_timeout(tmo_tag);

    // Admin CQ entries for Asynchronous Event Requests
    if (aer_rsv_valid && aer_due - aer_grants <= 0)
      fail("admin CQ entry asked for with no Asynchronous Event Request waiting");
    if (aer_rsv_grant) begin
      if (!aer_rsv_valid) fail("grant without a request");
      aer_grants++;
    end
  endtask

  // A timeout stops the command a cycle later, or two behind an Abort stop
  task automatic take_timeout(input int tag);
    int cid;
    if (!tag_cid.exists(tag)) begin
      fail($sformatf("timeout of unknown tag %0d", tag));
      return;
    end
    cid = tag_cid[tag];
    // A quiesce drops a timeout in its first cycle, and the clear empties the rest
    if (qsc_stop) return;
    // A placed Zone Append is not marked, so no stop follows
    if (cmds[cid].placed) begin
      za_tmo_ignored++;
      return;
    end
    tmo_expect_q.push_back(tag);
    tmo_deadline_q.push_back(cycle + 2);
    cmds[cid].timed_out = 1'b1;
    stop_queued_copy(cid);
    if (cmds[cid].kind == KIND_WRITE) cmds[cid].write_halted = 1'b1;
    halt_read(cid);
  endtask

  // A stopped Read taken by a context after its stop gets the stop again
  task automatic check_restop();
    restops++;
    // A Write marked by an Abort lookup, found or still open, may be stopped again when its
    // stream takes it, even if its record was taken in the cycle of the mark. A Send is
    // stopped at the mark while its answer waits for the back end.
    if ((restop_q.size() == 0 || restop_q[0] != stop_tag) &&
        stop_status == `SMB_ST_ABORT_REQUESTED && tag_cid.exists(stop_tag) &&
        (cmds[tag_cid[stop_tag]].kind == KIND_WRITE || cmds[tag_cid[stop_tag]].place) &&
        (cmds[tag_cid[stop_tag]].exp_abort ||
         (abort_open && tag_cid[stop_tag] == abort_cid && cmds[abort_cid].qid == abort_sqid)))
      return;
    if (restop_q.size() == 0) begin
      fail($sformatf("stop of tag %0d status %h with no cause", stop_tag, stop_status));
      return;
    end
    if (stop_tag != restop_q[0] || stop_status != restop_status_q[0])
      fail($sformatf("repeated stop tag %0d status %h, expected tag %0d status %h", stop_tag,
                     stop_status, restop_q[0], restop_status_q[0]));
    void'(restop_q.pop_front());
    void'(restop_status_q.pop_front());
    void'(restop_deadline_q.pop_front());
  endtask

  task automatic check_tmo_stop();
    tmo_stops++;
    if (tmo_expect_q.size() == 0) begin
      fail($sformatf("timeout stop of tag %0d with no timeout", stop_tag));
      return;
    end
    if (stop_tag != tmo_expect_q[0])
      fail($sformatf("timeout stop of tag %0d, expected %0d", stop_tag, tmo_expect_q[0]));
    void'(tmo_expect_q.pop_front());
    void'(tmo_deadline_q.pop_front());
  endtask

  // A stopped Read never gets a record once stopped, and completes at its back-end completion
  task automatic halt_read(input int cid);
    if (cmds[cid].kind != KIND_READ || cmds[cid].halted) return;
    cmds[cid].halted = 1'b1;
    // A record on offer stays on offer and is stopped again once taken
    if (cmds[cid].await_d2hq && !(d2hq_valid && !d2hq_ready && d2hq_xfer[9:0] == cmds[cid].tag))
    begin
      cmds[cid].await_d2hq = 1'b0;
      cmds[cid].no_record  = 1'b1;
      tmo_skips++;
      mark_due(cid, read_status(cid, 11'd0), 32'd0);
    end
  endtask

  // Final status of a stopped or timed-out command without an earlier error
  function automatic bit [10:0] read_status(input int cid, input bit [10:0] status);
    if (status != 0) return status;
    if (cmds[cid].timed_out) return `SMB_ST_INTERNAL_ERROR;
    return 11'd0;
  endfunction

  task automatic check_xfer(input bit [`SMB_XF_W-1:0] x, input bit h2d);
    int tag;
    int cid;
    ev_t e;
    bit [`SMB_XF_W-1:0] want;
    tag = x[9:0];
    if (!tag_cid.exists(tag)) begin
      fail($sformatf("record for unknown tag %0d", tag));
      return;
    end
    cid = tag_cid[tag];
    if (x[18]) begin
      // Firmware move
      if (cmds[cid].kind != KIND_ADMIN || cmds[cid].moves == 0) begin
        fail($sformatf("move record for tag %0d with no move", tag));
        return;
      end
      e = pop_move_req(tag);
      if (e.dir != h2d) fail($sformatf("move of tag %0d on the wrong queue", tag));
      want = expect_xfer(cmds[cid], tag, 1'b1, e.offset, e.len, e.buflen);
      cmds[cid].moves = 0;
    end else begin
      if (h2d && !cmds[cid].await_h2dq) fail($sformatf("h2d record for tag %0d not due", tag));
      if (!h2d && cmds[cid].no_record)
        fail($sformatf("d2h record for tag %0d after the Read was stopped", tag));
      else if (!h2d && !cmds[cid].await_d2hq)
        fail($sformatf("d2h record for tag %0d not due", tag));
      want = expect_xfer(cmds[cid], tag, 1'b0, 0, 0, 0);
      if (ns[int'(cmds[cid].sqe[63:32])-1].pitype != 0)
        cov_srt[ns[int'(cmds[cid].sqe[63:32])-1].pif]++;
      if (h2d) begin
        cmds[cid].await_h2dq = 1'b0;
        h2dq_order.push_back(cmds[cid].urgent);
        // A halted Write taken by a stream gets its stop again
        if (cmds[cid].write_halted) begin
          restop_q.push_back(tag);
          restop_status_q.push_back(cmds[cid].exp_abort ? `SMB_ST_ABORT_REQUESTED :
                                    `SMB_ST_INTERNAL_ERROR);
          restop_deadline_q.push_back(cycle + 5);
        end
      end else begin
        cmds[cid].await_d2hq = 1'b0;
        if (cmds[cid].halted || (abs_valid && abs_found && stop_valid && stop_tag == tag &&
                                 stop_status == `SMB_ST_ABORT_REQUESTED)) begin
          restop_q.push_back(tag);
          restop_status_q.push_back((cmds[cid].exp_abort || !cmds[cid].timed_out) ?
                                    `SMB_ST_ABORT_REQUESTED : `SMB_ST_INTERNAL_ERROR);
          restop_deadline_q.push_back(cycle + 4);
        end
      end
    end
    if (x != want) fail($sformatf("record tag %0d: got %h expected %h", tag, x, want));
    e.due    = cycle + rand_range(1, max_delay);
    e.tag    = tag;
    e.status = x[18] ? (chance(err_pct) ? `SMB_ST_DATA_XFER_ERROR : 11'd0) :
                       random_status(h2d ? EV_H2D : EV_D2H);
    if (h2d && !x[18] && za_h2d_status.exists(cid)) e.status = za_h2d_status[cid];
    e.move   = x[18];
    schedule(h2d ? EV_H2D : EV_D2H, e);
  endtask

  // A Copy stopped before smb_copy took it completes in the tag unit with its stop status
  task automatic stop_queued_copy(input int cid);
    if (!cmds[cid].copy || cmds[cid].copy_taken || cmds[cid].cpl_due) return;
    cmds[cid].copy_skip = 1'b1;
    copies_skipped++;
    mark_due(cid, cmds[cid].exp_abort ? `SMB_ST_ABORT_REQUESTED : read_status(cid, 11'd0), 32'd0);
  endtask

  // smb_copy takes Copies in admission order, less those stopped while queued. The bench
  // answers each with two back-end completions, which the tag unit must ignore, and with
  // its own completion event.
  task automatic check_copy();
    int tag;
    int cid;
    ev_t e;
    tag = cpq_xfer[9:0];
    while (exp_copy_q.size() > 0 &&
           (!cmds.exists(exp_copy_q[0]) || cmds[exp_copy_q[0]].copy_skip))
      void'(exp_copy_q.pop_front());
    if (exp_copy_q.size() == 0) begin
      fail($sformatf("Copy record for tag %0d with no Copy waiting", tag));
      return;
    end
    cid = exp_copy_q.pop_front();
    claim_tag(tag, cid);
    cmds[cid].copy_taken = 1'b1;
    copy_seen[cid] = 1'b1;
    copies_taken++;
    if (cpq_xfer != expect_copy_xfer(cmds[cid], tag))
      fail($sformatf("Copy record cid %0d: got %h expected %h", cid, cpq_xfer,
                     expect_copy_xfer(cmds[cid], tag)));
    if (cpq_copy != expect_copy_record(cmds[cid]))
      fail($sformatf("Copy fields cid %0d: got %h expected %h", cid, cpq_copy,
                     expect_copy_record(cmds[cid])));
    e.tag  = tag;
    e.move = 1'b0;
    e.lba  = {$urandom, $urandom};
    for (int k = 0; k < 2; k++) begin
      e.due    = cycle + rand_range(1, max_delay);
      e.status = chance(50) ? `SMB_ST_READ_ERROR : `SMB_ST_SUCCESS;
      schedule(EV_BEC, e);
    end
    e.due    = -1;
    e.status = copy_cpe_status.exists(cid) ? copy_cpe_status[cid] : random_status(EV_BEC);
    schedule(EV_CPE, e);
    copy_bec_left[cid] = 2;
  endtask

  // smb_copy completes a Copy only after both of its back-end completions
  task automatic copy_cpe_go(input int cid);
    if (copy_bec_left[cid] != 0 || copy_cpe_held.exists(cid)) return;
    foreach (evq[EV_CPE][k]) begin
      if (evq[EV_CPE][k].tag == cmds[cid].tag) evq[EV_CPE][k].due = cycle + rand_range(1, max_delay);
    end
  endtask

  // Moves sent but not yet seen as records
  function automatic ev_t pop_move_req(input int tag);
    ev_t e;
    foreach (sent_moves[k]) begin
      if (sent_moves[k].tag == tag) begin
        e = sent_moves[k];
        sent_moves.delete(k);
        return e;
      end
    end
    return e;
  endfunction

  // An answer must agree with what the command's completion reports
  task automatic check_abort_answer();
    abort_answered++;
    abort_last_found = abs_found;
    if (!abort_open) begin
      fail("abort answer with no request open");
      return;
    end
    abort_open = 1'b0;
    if (abs_found) begin
      abort_found++;
      if (early_abort.exists(abort_cid)) begin
        early_abort.delete(abort_cid);
        if (stop_valid) fail($sformatf("stop for cid %0d after its completion", abort_cid));
      end else if (!cmds.exists(abort_cid) || cmds[abort_cid].kind < 0 ||
                   cmds[abort_cid].qid != abort_sqid) begin
        fail($sformatf("abort of sq %0d cid %0d found a command that is not there", abort_sqid,
                       abort_cid));
      end else if (cmds[abort_cid].cpl_seen) begin
        fail($sformatf("abort of cid %0d found after a normal completion", abort_cid));
      end else begin
        cmds[abort_cid].exp_abort = 1'b1;
        check_stop(abort_cid);
        stop_queued_copy(abort_cid);
        if (stop_valid) halt_read(abort_cid);
        if (stop_valid && cmds[abort_cid].kind == KIND_WRITE) cmds[abort_cid].write_halted = 1'b1;
      end
    end else if (stop_valid) begin
      fail($sformatf("stop for sq %0d cid %0d, which was not found", abort_sqid, abort_cid));
    end else if (early_abort.exists(abort_cid)) begin
      fail($sformatf("cid %0d completed as aborted but the answer was not found", abort_cid));
      early_abort.delete(abort_cid);
    end else if (abort_live && cmds.exists(abort_cid) && cmds[abort_cid].qid != 0 &&
                 cmds[abort_cid].tag >= 0 && !cmds[abort_cid].cpl_due &&
                 !cmds[abort_cid].cpl_seen && !unindexed.exists(cmds[abort_cid].tag)) begin
      // An indexed I/O command admitted before the request, whose events are still open,
      // cannot have been picked, so it must be found
      fail($sformatf("abort of sq %0d cid %0d not found while its events are open", abort_sqid,
                     abort_cid));
    end
  endtask

  // A command whose events are not all in cannot have been picked, so it must be stopped
  task automatic check_stop(input int cid);
    if (stop_valid) begin
      stops_seen++;
      cmds[cid].stop_tag = stop_tag;
      if (stop_status != `SMB_ST_ABORT_REQUESTED)
        fail($sformatf("stop status %h for cid %0d", stop_status, cid));
      if (cmds[cid].tag >= 0 && stop_tag != cmds[cid].tag)
        fail($sformatf("stop names tag %0d, cid %0d holds tag %0d", stop_tag, cid, cmds[cid].tag));
    end
    if (!cmds[cid].cpl_due) begin
      stops_required++;
      if (!stop_valid) fail($sformatf("cid %0d found with its events open but not stopped", cid));
    end
  endtask

  task automatic check_cpl();
    int cid;
    int tag;
    ev_t e;
    bit [31:0] dw1;
    bit [31:0] dw0;
    tag = cpl_tag;
    cid = cpl_cid;
    dw0 = cpl_dw0;
    dw1 = '0;
    if (cpl_lba) begin
      if (cpl_dw0 != 0) fail($sformatf("cid %0d asks for its LBA with dword 0 %h", cid, cpl_dw0));
      {dw1, dw0} = lba_of_tag.exists(tag) ? lba_of_tag[tag] : '0;
    end
    cpl_count++;
    if (!cmds.exists(cid) || cmds[cid].kind < 0) begin
      fail($sformatf("completion for unknown cid %0d", cid));
      return;
    end
    if (cmds[cid].tag < 0) claim_tag(tag, cid);
    if (cmds[cid].tag != tag) fail($sformatf("cid %0d completed on tag %0d, not %0d", cid, tag,
                                             cmds[cid].tag));
    if (!cmds[cid].cpl_due) fail($sformatf("cid %0d completed before its events", cid));
    if (cmds[cid].stop_tag >= 0 && cmds[cid].stop_tag != tag)
      fail($sformatf("cid %0d was stopped as tag %0d but completed on tag %0d", cid,
                     cmds[cid].stop_tag, tag));
    if (cmds[cid].exp_abort) begin
      if (cpl_status != `SMB_ST_ABORT_REQUESTED)
        fail($sformatf("cid %0d aborted but status %h", cid, cpl_status));
    end else if (cmds[cid].exp_delete) begin
      if (cpl_status != `SMB_ST_ABORT_SQ_DELETE)
        fail($sformatf("cid %0d of a deleted SQ completed with status %h", cid, cpl_status));
    end else if (sq_deleting[cmds[cid].qid] && cpl_status == `SMB_ST_ABORT_SQ_DELETE &&
                 !cmds[cid].placed) begin
      // Joined before the deletion but picked after it
    end else if (abort_open && abort_cid == cid && abort_sqid == cmds[cid].qid &&
                 cpl_status == `SMB_ST_ABORT_REQUESTED) begin
      // The answer to this abort is still on its way
      early_abort[cid] = 1'b1;
    end else if (cpl_status != cmds[cid].exp_status) begin
      fail($sformatf("cid %0d status %h expected %h", cid, cpl_status, cmds[cid].exp_status));
    end
    cmds[cid].cpl_seen = 1'b1;
    if (cmds[cid].qid != 0 && cmds[cid].sqe[63:32] == 32'd3) begin
      if (cpl_status == `SMB_ST_INVALID_NS) ns3_invalid++;
      else ns3_other++;
    end
    if (cmds[cid].aer) begin
      aer_cpls++;
      if (aer_cpls > aer_grants)
        fail($sformatf("AER cid %0d completed without an admin CQ entry granted", cid));
    end else begin
      other_cpls++;
    end
    if (cpl_sqid != cmds[cid].qid || cpl_cqid != cmds[cid].cqid)
      fail($sformatf("cid %0d queues %0d/%0d expected %0d/%0d", cid, cpl_sqid, cpl_cqid,
                     cmds[cid].qid, cmds[cid].cqid));
    // Dwords 0 and 1 are the LBA only for a Zone Append that completes with success
    if (cmds[cid].kind != KIND_ADMIN &&
        (cmds[cid].exp_abort || (cmds[cid].exp_delete && !cmds[cid].placed))) begin
      if (dw0 != 0 || dw1 != 0)
        fail($sformatf("cid %0d stopped with dwords %h %h", cid, dw1, dw0));
    end else if (dw0 != cmds[cid].exp_dw0 || dw1 != cmds[cid].exp_dw1) begin
      fail($sformatf("cid %0d dwords %h %h, expected %h %h", cid, dw1, dw0,
                     cmds[cid].exp_dw1, cmds[cid].exp_dw0));
    end
    seen_status[cid] = cpl_status;
    seen_dw[cid] = {dw1, dw0};
    cmds[cid].cpl_due = 1'b0;
    e.due = cycle + rand_range(0, 8);
    e.tag = tag;
    free_q.push_back(e);
  endtask

  function automatic int take_due(input int typ);
    foreach (evq[typ][k]) begin
      if (evq[typ][k].due >= 0 && evq[typ][k].due <= cycle) return k;
    end
    return -1;
  endfunction

  // Drop the one-cycle requests
  task automatic drop_pulses();
    tag_rsv_valid    <= 1'b0;
    fetch_drop_valid <= 1'b0;
    bec_valid        <= 1'b0;
    h2d_done_valid   <= 1'b0;
    dd_shown_valid   <= 1'b0;
    sent_valid       <= 1'b0;
    d2h_done_valid   <= 1'b0;
    fwc_valid        <= 1'b0;
    tag_free_valid   <= 1'b0;
    mbx_pop_valid    <= 1'b0;
    aer_rsv_grant    <= 1'b0;
    tmo_valid        <= 1'b0;
    cpe_valid        <= 1'b0;
  endtask

  // Drop every valid while reset is held
  task automatic clear_inputs();
    sqe_valid        <= 1'b0;
    fwm_valid        <= 1'b0;
    abr_valid        <= 1'b0;
    drop_pulses();
    abort_req = 1'b0;

    // Send the events asked for in the first reset cycle
    if (reset_events) begin
      bec_valid       <= 1'b1;
      bec_tag         <= 10'(reset_bec_tag);
      bec_status      <= 11'd0;
      bec_lba         <= 64'd0;
      d2h_done_valid  <= 1'b1;
      d2h_done_tag    <= 10'(reset_d2h_tag);
      d2h_done_status <= 11'd0;
      d2h_done_move   <= 1'b0;
      reset_events = 1'b0;
    end
  endtask

  // Drive the inputs of the next cycle, after the monitor has sampled this edge
  task automatic drive_cycle();
    int k;
    int qid;
    int n;
    ev_t e;
    sent_t sent;
    bit sqe_held;
    bit fwm_held;
    bit grant;
    int h2d_moves;

    // Drop handshakes that completed at this edge
    sqe_held = sqe_valid && !sqe_taken;
    fwm_held = fwm_valid && !fwm_taken;
    h2d_moves = dut.u_move.h2d_move_count + (fwm_taken && fwm_dir);
    if (sqe_taken) begin
      sqe_valid <= 1'b0;
      if (send_q.size() > 0) void'(send_q.pop_front());
    end
    if (fwm_taken) fwm_valid <= 1'b0;
    if (abr_taken) abr_valid <= 1'b0;
    sqe_taken = 1'b0;
    fwm_taken = 1'b0;
    abr_taken = 1'b0;
    drop_pulses();

    // Withdraw requests from the second cycle of a quiesce, as the other units do
    if (qsc_stop) begin
      sqe_valid <= 1'b0;
      fwm_valid <= 1'b0;
      abr_valid <= 1'b0;
      abort_req = 1'b0;
      return;
    end

    // Firmware pops the mailbox in order
    if (pop_q.size() > 0 && pop_q[0].due <= cycle) begin
      e = pop_q.pop_front();
      mbx_pop_valid <= 1'b1;
      mbx_pop_tag   <= e.tag[9:0];
    end

    // The queue context grants an admin CQ entry
    grant = aer_rsv_valid && !aer_hold && !aer_granted && chance(30);
    aer_rsv_grant <= grant;
    aer_granted = grant;

    // Time out a command whose back-end completion has not come
    if (tmo_force_q.size() > 0 && cycle - tmo_last > 3) begin
      tmo_valid <= 1'b1;
      tmo_tag   <= 10'(tmo_force_q.pop_front());
      tmo_last  = cycle;
      tmo_sent++;
    end else if (tmo_pct > 0 && cycle - tmo_last > 3 && chance(tmo_pct)) begin
      start_timeout();
    end

    // Reserve and fetch, at once in the first cycle after a reset when asked
    if (first_access) begin
      first_access  = 1'b0;
      tag_rsv_valid <= 1'b1;
      tag_rsv_qid   <= 8'd5;
      tag_rsv_count <= 4'd1;
      k = gen_drop_pct;
      gen_drop_pct = 0;
      send_q.delete();
      fetch_read(5, 1);
      gen_drop_pct = k;
      sqe_valid  <= 1'b1;
      sqe_data   <= send_q[0].sqe;
      sqe_qid    <= 8'(send_q[0].qid);
      sqe_cqid   <= 8'(send_q[0].cqid);
      sqe_urgent <= send_q[0].urgent;
      sqe_held = 1'b1;
    end else if (gen_on && (gen_limit == 0 || gen_made < gen_limit) && send_q.size() < 24 && chance(60)) begin
      qid = chance(gen_admin_pct) ? 0 : rand_range(1, NQ - 1);
      if (gen_qid >= 0) qid = gen_qid;
      n   = (qid == 0) ? 1 : rand_range(1, 8);
      if (gen_limit != 0 && n > gen_limit - gen_made) n = gen_limit - gen_made;
      if (n > model_avail) n = model_avail;
      if (qid == 0 && model_inflight[0] >= `SMB_MBX_DEPTH) n = 0;
      if (n > 0) begin
        tag_rsv_valid <= 1'b1;
        tag_rsv_qid   <= qid[7:0];
        tag_rsv_count <= n[3:0];
        gen_made += n;
        fetch_read(qid, n);
      end
    end

    // Entries of the directed tests, one reservation each
    if (!gen_on && !first_access && direct_q.size() > 0 && model_avail > 0) begin
      tag_rsv_valid <= 1'b1;
      tag_rsv_qid   <= 8'(direct_q[0].qid);
      tag_rsv_count <= 4'd1;
      cmds[int'(direct_q[0].sqe[31:16])].kind = -1;
      send_q.push_back(direct_q.pop_front());
    end

    // Drops of reserved entries
    if (drop_q.size() > 0 && chance(50)) begin
      fetch_drop_valid <= 1'b1;
      fetch_drop_qid   <= 8'(drop_q.pop_front());
    end

    // Entries to admission
    if (!sqe_held && !hold_send && send_q.size() > 0 && chance(80)) begin
      sqe_valid  <= 1'b1;
      sqe_data   <= send_q[0].sqe;
      sqe_qid    <= 8'(send_q[0].qid);
      sqe_cqid   <= 8'(send_q[0].cqid);
      sqe_urgent <= send_q[0].urgent;
      sqe_index  <= 14'($urandom);
    end

    // Back-end, data and firmware events, several in one cycle
    k = take_due(EV_BEC);
    if (k >= 0) begin
      bec_valid  <= 1'b1;
      bec_tag    <= 10'(evq[EV_BEC][k].tag);
      bec_status <= evq[EV_BEC][k].status;
      bec_lba    <= evq[EV_BEC][k].lba;
      evq[EV_BEC].delete(k);
    end
    k = take_due(EV_H2D);
    if (k >= 0 && evq[EV_H2D][k].move) begin
      h2d_done_valid  <= 1'b1;
      h2d_done_tag    <= 10'(evq[EV_H2D][k].tag);
      h2d_done_status <= evq[EV_H2D][k].status;
      h2d_done_move   <= 1'b1;
      evq[EV_H2D].delete(k);
    end else if (k >= 0) begin
      dd_shown_valid  <= 1'b1;
      dd_shown_tag    <= 10'(evq[EV_H2D][k].tag);
      dd_shown_status <= evq[EV_H2D][k].status;
      evq[EV_H2D].delete(k);
    end

    // Handshakes of command descriptors, in order
    if (sent_q.size() > 0 && sent_q[0].due <= cycle) begin
      sent = sent_q.pop_front();
      sent_valid  <= 1'b1;
      sent_tag    <= 10'(sent.tag);
      sent_write  <= sent.write;
      sent_urgent <= sent.urgent;
    end
    k = take_due(EV_D2H);
    if (k >= 0) begin
      d2h_done_valid  <= 1'b1;
      d2h_done_tag    <= 10'(evq[EV_D2H][k].tag);
      d2h_done_status <= evq[EV_D2H][k].status;
      d2h_done_move   <= evq[EV_D2H][k].move;
      evq[EV_D2H].delete(k);
    end
    k = take_due(EV_CPE);
    if (k >= 0) begin
      cpe_valid  <= 1'b1;
      cpe_tag    <= 10'(evq[EV_CPE][k].tag);
      cpe_status <= evq[EV_CPE][k].status;
      evq[EV_CPE].delete(k);
    end
    k = take_due(EV_FWC);
    if (k >= 0) begin
      fwc_valid  <= 1'b1;
      fwc_tag    <= 10'(evq[EV_FWC][k].tag);
      fwc_status <= evq[EV_FWC][k].status;
      fwc_dw0    <= evq[EV_FWC][k].dw0;
      evq[EV_FWC].delete(k);
    end
    if (!fwm_held) begin
      k = take_due(EV_FWM);
      if (k >= 0) begin
        e          = evq[EV_FWM][k];
        // Fill the host-to-slot FIFO, then offer only slot-to-host moves, because one more
        // host-to-slot move would hold the single request port for good
        if (move_fill) e.dir = (h2d_moves < 4);
        fwm_valid  <= 1'b1;
        fwm_tag    <= 10'(e.tag);
        fwm_dir    <= e.dir;
        fwm_offset <= e.offset[17:0];
        fwm_len    <= e.len[17:0];
        fwm_buflen <= e.buflen[17:0];
        sent_moves.push_back(e);
        evq[EV_FWM].delete(k);
      end
    end

    // Tag frees from the completion queue
    if (free_q.size() > 0 && free_q[0].due <= cycle) begin
      e = free_q.pop_front();
      tag_free_valid <= 1'b1;
      tag_free_tag   <= e.tag[9:0];
    end

    // Abort requests, one open at a time
    if (abort_check && !abort_open && chance(5)) begin
      start_abort(chance(abort_live_pct));
    end
    if (abort_req) begin
      abr_valid <= 1'b1;
      abr_sqid  <= abort_sqid[7:0];
      abr_cid   <= abort_cid[15:0];
      abort_req = 1'b0;
    end

    // Backpressure
    cmd_ready  <= chance(ready_pct);
    h2dq_ready <= !h2dq_hold && chance(xfer_ready_pct < 0 ? ready_pct : xfer_ready_pct);
    d2hq_ready <= chance(xfer_ready_pct < 0 ? ready_pct : xfer_ready_pct);
    cpq_ready  <= !copy_hold && chance(ready_pct);
    cpl_ready  <= !cpl_hold && chance(ready_pct);
  endtask

  task automatic start_timeout();
    int tags[$];
    bit due_soon;
    foreach (tag_cid[t]) begin
      int c = tag_cid[t];
      if (cmds[c].kind < 0 || cmds[c].kind == KIND_ADMIN || cmds[c].admit_status != 0) continue;
      if (cmds[c].bec_done || cmds[c].cpl_due || cmds[c].timed_out || cmds[c].await_d2hq) continue;
      // A Copy completed in the queue has no back-end completion but is done all the same
      if (cmds[c].cpl_seen) continue;
      due_soon = 1'b0;
      foreach (evq[EV_BEC][k]) begin
        if (evq[EV_BEC][k].tag == t && evq[EV_BEC][k].due >= 0 && evq[EV_BEC][k].due <= cycle + 1)
          due_soon = 1'b1;
      end
      if (!due_soon) tags.push_back(t);
    end
    if (tags.size() == 0) return;
    tmo_valid <= 1'b1;
    tmo_tag   <= 10'(tags[$urandom_range(tags.size() - 1)]);
    tmo_last  = cycle;
    tmo_sent++;
  endtask

  // Aim an abort at a live command, or at a key that is not in use
  task automatic start_abort(input bit live);
    int keys[$];
    int cid;
    bit live_target;
    foreach (cmds[c]) if (cmds[c].kind >= 0 && !cmds[c].cpl_seen) keys.push_back(c);
    live_target = live && keys.size() > 0;
    if (live_target) begin
      cid = keys[$urandom_range(keys.size() - 1)];
      abort_sqid = cmds[cid].qid;
      abort_cid  = cid;
    end else begin
      do cid = $urandom_range(65535); while (cmds.exists(cid));
      abort_sqid = $urandom_range(1, 128);
      abort_cid  = cid;
    end
    send_abort(abort_sqid, abort_cid);
    abort_live = live_target;
  endtask

  // Raise an Abort request for one key
  task automatic send_abort(input int sqid, input int cid);
    abort_sqid = sqid;
    abort_cid  = cid;
    abort_req  = 1'b1;
    abort_open = 1'b1;
    abort_live = 1'b0;
    abort_sent++;
  endtask

  // Wait until every command has completed and its tag is back
  task automatic drain(input int limit);
    int waited = 0;
    while (waited < limit && (send_q.size() > 0 || drop_q.size() > 0 || in_use_count > 0 ||
                              cmds.size() > 0 || free_q.size() > 0 || model_avail != NTAG)) begin
      @(tick);
      waited++;
    end
    repeat (4) @(tick);
    if (cmds.size() != 0 || in_use_count != 0)
      fail($sformatf("drain left %0d commands and %0d tags in use", cmds.size(), in_use_count));
    if (tag_avail != NTAG) fail($sformatf("tag_avail %0d after drain", tag_avail));
    if (sq_inflight_nz != '0) fail("in-flight counts not zero after drain");
  endtask

  // Test cases
  int passed = 0;
  int failed = 0;

  task automatic finish_case(input string name, input int errors_before);
    if (errors == errors_before) begin
      passed++;
      $display("[%0d] PASS %s", cycle, name);
    end else begin
      failed++;
      $display("[%0d] FAIL %s (%0d errors)", cycle, name, errors - errors_before);
    end
  endtask

  // Hold reset for four edges, the clock block then releases it and drives at one edge
  task automatic do_reset(input bit access_at_once);
    reset_hold = 1'b1;
    repeat (5) @(tick);
    model_reset();
    sent_moves.delete();
    sqe_taken = 1'b0;
    fwm_taken = 1'b0;
    abr_taken = 1'b0;
    first_access = access_at_once;
    reset_hold = 1'b0;
  endtask

  task automatic run_traffic(input int count, input int limit);
    gen_limit = count;
    gen_made  = 0;
    gen_on    = 1'b1;
    while (gen_made < count) @(tick);
    gen_on = 1'b0;
    drain(limit);
  endtask

  task automatic test_each_kind();
    int e0 = errors;
    $display("[%0d] test: each valid kind and each admission error", cycle);
    for (int g = 0; g < GEN_KINDS; g++) begin
      gen_force_kind = g;
      gen_admin_pct  = 0;
      run_traffic(24, 20000);
    end
    gen_force_kind = -1;
    gen_admin_pct  = 100;
    run_traffic(16, 20000);
    gen_admin_pct = 5;
    for (int g = 1; g < GEN_KINDS; g++) begin
      if (gen_count[g] == 0) fail($sformatf("admission error kind %0d never generated", g));
    end
    if (admit_events != admit_errors)
      fail($sformatf("%0d admission errors, %0d events", admit_errors, admit_events));
    finish_case("each_kind", e0);
  endtask

  task automatic test_random(input int count);
    int e0 = errors;
    $display("[%0d] test: random traffic with backpressure and errors", cycle);
    // Count from here, an entry caught in a quiesce or reset before is not admitted
    admit_errors = 0;
    admit_events = 0;
    ready_pct = 60;
    err_pct   = 15;
    run_traffic(count, 60000);
    if (admit_events != admit_errors)
      fail($sformatf("%0d admission errors, %0d events", admit_errors, admit_events));
    $display("[%0d]   %0d admitted, %0d completed so far", cycle, admit_count, cpl_count);
    finish_case("random", e0);
  endtask

  // Keep the low tags of one group completing and reused while an upper tag of that group
  // waits. Every other tag is held by the back end, so only the low tags come back from
  // the free list. The output takes one completion in four cycles, so the low tags are
  // always pending when the join picks.
  task automatic test_group_fairness();
    int e0 = errors;
    int group_base;
    int target;
    int target_cid;
    int warm_count;
    int count_at_event;
    int passed_over;
    bit event_seen = 1'b0;
    $display("[%0d] test: upper tag of a busy group against its reused low tags", cycle);
    quiet_traffic();
    be_hold        = 1'b1;
    gen_flush_only = 1;
    ready_pct      = 100;
    gen_limit      = 0;
    gen_made       = 0;
    gen_on         = 1'b1;
    while (in_use_count < NTAG && cycle < WATCHDOG - 1000) @(tick);
    if (in_use_count != NTAG) fail($sformatf("only %0d tags in use", in_use_count));

    // Release the low tags of group 3 and keep every other tag held
    group_base = 3 * 32;
    target = group_base + 31;
    target_cid = tag_cid[target];
    warm_count = cpl_count;
    repeat (600) begin
      @(tick);
      cpl_hold = (cycle % 4) != 0;
      foreach (evq[EV_BEC][k]) begin
        if (evq[EV_BEC][k].due < 0 && evq[EV_BEC][k].tag >= group_base &&
            evq[EV_BEC][k].tag < target)
          evq[EV_BEC][k].due = cycle + 1;
      end
    end
    if (cpl_count - warm_count < 100)
      fail($sformatf("only %0d low-tag completions while warming up", cpl_count - warm_count));

    // Let the upper tag complete and count the completions that pass it
    foreach (evq[EV_BEC][k]) begin
      if (evq[EV_BEC][k].tag == target) evq[EV_BEC][k].due = cycle + 1;
    end
    passed_over = 0;
    while (!seen_status.exists(target_cid) && passed_over <= NTAG &&
           cycle < WATCHDOG - 1000) begin
      @(tick);
      cpl_hold = (cycle % 4) != 0;
      foreach (evq[EV_BEC][k]) begin
        if (evq[EV_BEC][k].due < 0 && evq[EV_BEC][k].tag >= group_base &&
            evq[EV_BEC][k].tag < target)
          evq[EV_BEC][k].due = cycle + 1;
      end
      if (!event_seen && cmds[target_cid].bec_done) begin
        event_seen = 1'b1;
        count_at_event = cpl_count;
      end
      if (event_seen) passed_over = cpl_count - count_at_event;
    end

    // Leave out the target's own completion
    if (!event_seen) fail($sformatf("tag %0d never received its back-end completion", target));
    if (seen_status.exists(target_cid)) begin
      passed_over = passed_over - 1;
      $display("[%0d]   tag %0d completed after %0d other completions", cycle, target,
               passed_over);
    end
    if (!seen_status.exists(target_cid) || passed_over > NTAG)
      fail($sformatf("tag %0d passed over by more than %0d completions", target, NTAG));

    // Let everything else complete
    gen_on   = 1'b0;
    cpl_hold = 1'b0;
    release_back_end(200, 60000);
    gen_flush_only = 0;
    ready_pct      = 70;
    normal_traffic();
    finish_case("group_fairness", e0);
  endtask

  // Slow data queues so the lanes and the free list spill into RAM
  task automatic test_deep_queues();
    int e0 = errors;
    $display("[%0d] test: deep data queues and free list", cycle);
    ready_pct = 90;
    max_delay = 6;
    gen_limit = 0;
    gen_on = 1'b1;
    for (int phase = 0; phase < 12; phase++) begin
      xfer_ready_pct = (phase % 2 == 0) ? 3 : 100;
      repeat (rand_range(100, 400)) @(tick);
    end
    gen_on = 1'b0;
    xfer_ready_pct = -1;
    drain(40000);
    max_delay = 30;
    ready_pct = 70;
    $display("[%0d]   %0d admitted, %0d completed so far", cycle, admit_count, cpl_count);
    finish_case("deep_queues", e0);
  endtask

  task automatic test_full_pool();
    int e0 = errors;
    $display("[%0d] test: 1,024 commands in flight", cycle);
    be_hold        = 1'b1;
    gen_flush_only = 1;
    gen_invalid_pct = 0;
    gen_drop_pct   = 0;
    gen_admin_pct  = 0;
    ready_pct      = 100;
    gen_limit      = NTAG;
    gen_made       = 0;
    peak_in_use    = in_use_count;
    gen_on         = 1'b1;
    while (in_use_count < NTAG && cycle < WATCHDOG - 1000) @(tick);
    gen_on = 1'b0;
    repeat (10) @(tick);
    if (in_use_count != NTAG) fail($sformatf("only %0d tags in use", in_use_count));
    if (tag_avail != 0) fail($sformatf("tag_avail %0d with the pool full", tag_avail));
    release_back_end(200, 40000);
    gen_flush_only  = 0;
    gen_invalid_pct = 20;
    gen_drop_pct    = 5;
    gen_admin_pct   = 5;
    finish_case("full_pool", e0);
  endtask

  task automatic test_urgent_order();
    int e0 = errors;
    int pos;
    $display("[%0d] test: urgent writes pass queued writes", cycle);
    h2dq_order.delete();
    h2dq_hold = 1'b1;
    gen_force_kind = GEN_VALID;
    gen_urgent_pct = 0;
    gen_admin_pct = 0;
    gen_drop_pct = 0;
    gen_flush_only = 0;
    // Writes only, so every record comes from this test
    force_writes = 1;
    run_traffic_no_drain(12);
    repeat (40) @(tick);
    gen_urgent_pct = 100;
    run_traffic_no_drain(1);
    repeat (40) @(tick);
    h2dq_hold = 1'b0;
    drain(20000);
    force_writes = 0;
    pos = -1;
    foreach (h2dq_order[k]) if (h2dq_order[k] && pos < 0) pos = k;
    if (pos < 0) fail("urgent write never left the queue");
    else if (pos > 4) fail($sformatf("urgent write left in place %0d, behind the output stage", pos));
    gen_force_kind = -1;
    gen_urgent_pct = 10;
    gen_admin_pct = 5;
    gen_drop_pct = 5;
    finish_case("urgent_order", e0);
  endtask

  // Slot-to-host moves pass host-to-slot moves held behind a full FIFO
  task automatic test_move_directions();
    int e0 = errors;
    int passed_full = 0;
    int waited = 0;
    $display("[%0d] test: slot-to-host moves while the host-to-slot move FIFO is full", cycle);
    h2dq_hold = 1'b1;
    gen_admin_pct = 100;
    gen_limit = 96;
    gen_made = 0;
    gen_on = 1'b1;
    move_fill = 1'b1;
    repeat (6000) begin
      @(tick);
      if (edge_move_wait) begin
        waited++;
        if (edge_move_pass) passed_full++;
      end
    end
    gen_on = 1'b0;
    move_fill = 1'b0;
    repeat (200) @(tick);
    if (waited == 0) fail("no slot-to-host move was offered while the host-to-slot FIFO was full");
    else if (passed_full == 0)
      fail($sformatf("a slot-to-host move waited %0d cycles for the host-to-slot FIFO", waited));
    $display("[%0d]   %0d slot-to-host moves taken past a full host-to-slot FIFO", cycle,
             passed_full);
    h2dq_hold = 1'b0;
    drain(40000);
    gen_admin_pct = 5;
    finish_case("move_directions", e0);
  endtask

  task automatic test_reset_mid_traffic();
    int e0 = errors;
    $display("[%0d] test: reset in mid-traffic", cycle);
    gen_limit = 0;
    gen_on = 1'b1;
    repeat (600) @(tick);
    gen_on = 1'b0;
    do_reset(1'b1);
    // An entry in the first cycle after reset
    gen_limit = 0;
    gen_on = 1'b1;
    repeat (300) @(tick);
    gen_on = 1'b0;
    drain(30000);
    finish_case("reset_mid_traffic", e0);
  endtask

  // A back-end completion and a data-done in the first cycle of a reset
  // The units that send them are reset by the same edge, so both can still be valid in
  // that cycle. The reset drops them, so the unit reads idle from the second cycle of the
  // reset and offers nothing afterwards.
  task automatic test_reset_events();
    int e0 = errors;
    int reads[$];
    int rounds = 0;
    int waited = 0;
    int first_tag;
    int second_tag;
    bit held = 1'b0;
    $display("[%0d] test: events in the first cycle of a reset", cycle);

    // Hold the back end until two Reads wait for it
    quiet_traffic();
    be_hold = 1'b1;
    gen_force_kind = GEN_VALID;
    while (reads.size() < 2 && rounds < 8) begin
      run_traffic_no_drain(8);
      while (exp_desc_q.size() > 0 || send_q.size() > 0) @(tick);
      reads.delete();
      foreach (tag_cid[t]) if (cmds[tag_cid[t]].kind == KIND_READ) reads.push_back(t);
      rounds++;
    end
    gen_force_kind = -1;
    if (reads.size() < 2) fail("fewer than two Reads were admitted");
    first_tag  = (reads.size() > 0) ? reads[0] : 0;
    second_tag = (reads.size() > 1) ? reads[1] : 0;

    // Complete the first Read and hold its data-done
    foreach (evq[EV_BEC][k]) begin
      if (evq[EV_BEC][k].tag == first_tag) begin
        evq[EV_BEC][k].due    = cycle;
        evq[EV_BEC][k].status = 11'd0;
      end
    end
    while (!held && waited < 2000) begin
      @(tick);
      waited++;
      foreach (evq[EV_D2H][k]) begin
        if (evq[EV_D2H][k].tag == first_tag && !evq[EV_D2H][k].move) begin
          evq[EV_D2H][k].due = -1;
          held = 1'b1;
        end
      end
    end
    if (!held) fail($sformatf("no device-to-host record for tag %0d", first_tag));
    repeat (40) @(tick);

    // Send both events in the first reset cycle
    reset_bec_tag = second_tag;
    reset_d2h_tag = first_tag;
    reset_events  = 1'b1;
    reset_hold    = 1'b1;
    @(tick);
    model_reset();
    sent_moves.delete();
    sqe_taken    = 1'b0;
    fwm_taken    = 1'b0;
    abr_taken    = 1'b0;
    first_access = 1'b0;
    be_hold      = 1'b0;
    @(tick);
    reset_hold = 1'b0;

    // Check idle from the second reset cycle and silence after the reset
    @(tick);
    if (!edge_idle) fail("idle low in the second cycle of a reset");
    repeat (40) begin
      @(tick);
      if (!edge_idle) fail("idle low after a reset with nothing admitted");
      if (edge_outputs) fail("an output is valid after a reset with nothing admitted");
    end

    // Check that traffic runs again
    normal_traffic();
    run_traffic(100, 30000);
    finish_case("reset_events", e0);
  endtask

  task automatic test_quiesce();
    int e0 = errors;
    int waited;
    $display("[%0d] test: quiesce and clear in mid-traffic", cycle);
    gen_limit = 0;
    gen_on = 1'b1;
    aer_pct = 30;
    tmo_pct = 2;
    repeat (500) @(tick);

    // Hold the back end so that an Abort of a live command is still being looked up
    be_hold = 1'b1;
    hold_send = 1'b1;
    repeat (40) @(tick);
    if (!abort_open) start_abort(1'b1);
    repeat (2) @(tick);
    gen_on = 1'b0;
    tmo_pct = 0;
    aer_pct = 0;
    qsc_stop <= 1'b1;
    // The open request ends without an answer
    if (!abort_open) fail("no Abort request open at the quiesce");
    abort_open = 1'b0;
    wait_quiesce_idle(waited);
    // Outputs follow a registered copy of the stop, so they are held from its second cycle
    if (waited == 0) @(tick);
    repeat (5) begin
      @(tick);
      if (edge_outputs) fail("an output is valid during a quiesce");
    end
    clear_quiesce();
    sent_moves.delete();
    be_hold = 1'b0;
    hold_send = 1'b0;
    repeat (2) @(tick);
    if (tag_avail != NTAG) fail($sformatf("tag_avail %0d after clear", tag_avail));
    if (sq_inflight_nz != '0) fail("in-flight counts not zero after clear");
    qsc_stop <= 1'b0;
    first_tag_seen = -1;
    quiet_traffic();
    run_traffic(200, 30000);
    if (first_tag_seen != 0) fail($sformatf("first tag after clear %0d, not 0", first_tag_seen));
    normal_traffic();
    finish_case("quiesce_clear", e0);
  endtask

  // A Write whose context word was stored with bad parity
  task automatic test_parity();
    int e0 = errors;
    int tag;
    $display("[%0d] test: context parity error reported", cycle);
    parity_events = 0;
    h2dq_hold = 1'b1;
    gen_force_kind = GEN_VALID;
    gen_admin_pct = 0;
    gen_drop_pct = 0;
    force_writes = 1;
    // Store the context word with the wrong parity
    force dut.u_xfer.wr_word = {~^dut.u_xfer.wr_body, dut.u_xfer.wr_body};
    run_traffic_no_drain(1);
    while (exp_desc_q.size() > 0 || in_use_count == 0) @(tick);
    release dut.u_xfer.wr_word;
    tag = -1;
    foreach (tag_cid[t]) tag = t;
    h2dq_hold = 1'b0;
    drain(20000);
    force_writes = 0;
    gen_force_kind = -1;
    gen_admin_pct = 5;
    gen_drop_pct = 5;
    if (parity_events != 1) fail($sformatf("%0d parity events, expected 1", parity_events));
    else if (parity_tag_seen != tag) fail($sformatf("parity event for tag %0d, not %0d", parity_tag_seen, tag));
    finish_case("parity_event", e0);
  endtask

  task automatic run_traffic_no_drain(input int count);
    gen_limit = count;
    gen_made  = 0;
    gen_on    = 1'b1;
    while (gen_made < count) @(tick);
    gen_on = 1'b0;
  endtask

  // Set of the CID table, computed as the specification gives it
  function automatic int cid_set(input int sqid, input int cid);
    bit [8:0] h;
    bit [7:0] q;
    bit [15:0] c;
    q = sqid[7:0];
    c = cid[15:0];
    h = c[8:0] ^ {c[15:9], 2'b00} ^ {q, 1'b0} ^ {2'b00, q[0], q[7:2]};
    return int'(h);
  endfunction

  // Fill the join's output FIFO with Flush completions, so that nothing more is picked
  task automatic fill_output_fifo(output int fill[4]);
    int waited = 0;
    for (int k = 0; k < 4; k++) begin
      fill[k] = new_cid();
      io_send(31, io_sqe(8'h00, 1, 0, 0, 0, fill[k]));
    end
    while (dut.u_join.out_count != 3'd4 && waited < 3000) begin
      @(tick);
      waited++;
    end
    if (dut.u_join.out_count != 3'd4) fail("the output FIFO did not fill");
  endtask

  task automatic wait_answer();
    int waited = 0;
    while (abort_open && waited < 2000) begin
      @(tick);
      waited++;
    end
    if (abort_open)
      fail($sformatf("abort of sq %0d cid %0d not answered in 2,000 cycles (state %0d, waiting %0d)",
                     abort_sqid, abort_cid, dut.u_cid.ab_state_reg, dut.u_cid.ab_wait_reg));
  endtask

  // Let the held back end answer within the given spread of cycles, then drain
  task automatic release_back_end(input int spread, input int limit);
    be_hold = 1'b0;
    foreach (evq[EV_BEC][k]) evq[EV_BEC][k].due = cycle + rand_range(1, spread);
    drain(limit);
  endtask

  // Wait for the unit to go idle in a quiesce
  task automatic wait_quiesce_idle(output int waited);
    waited = 0;
    while (!edge_idle && waited < 100) begin
      @(tick);
      waited++;
    end
    if (!edge_idle) fail("not idle 100 cycles into a quiesce");
  endtask

  // End a quiesce with a clear pulse, as the register unit does
  task automatic clear_quiesce();
    @(tick);
    qsc_clear <= 1'b1;
    @(tick);
    qsc_clear <= 1'b0;
    model_reset();
  endtask

  task automatic quiet_traffic();
    gen_invalid_pct = 0;
    gen_admin_pct   = 0;
    gen_drop_pct    = 0;
  endtask

  task automatic normal_traffic();
    gen_invalid_pct = 20;
    gen_admin_pct   = 5;
    gen_drop_pct    = 5;
    gen_qid         = -1;
  endtask

  // Live commands held by the back end must be found, absent keys must not
  task automatic test_abort_directed();
    int e0 = errors;
    int target;
    int stops0 = stops_seen;
    int required0 = stops_required;
    $display("[%0d] test: abort of held commands and of absent keys", cycle);
    quiet_traffic();
    be_hold = 1'b1;
    run_traffic_no_drain(24);
    while (exp_desc_q.size() > 0 || send_q.size() > 0) @(tick);
    repeat (4) @(tick);
    for (int k = 0; k < 6; k++) begin
      @(tick);
      start_abort(1'b1);
      target = abort_cid;
      wait_answer();
      if (!abort_last_found && !unindexed.exists(cmds[target].tag))
        fail($sformatf("held command sq %0d cid %0d not found", abort_sqid, target));
    end
    for (int k = 0; k < 4; k++) begin
      @(tick);
      start_abort(1'b0);
      wait_answer();
      if (abort_last_found) fail("an absent key was found");
    end
    $display("[%0d]   %0d stops for %0d held commands found", cycle, stops_seen - stops0,
             stops_required - required0);
    if (stops_required == required0) fail("no held command was found, so no stop was checked");
    release_back_end(50, 20000);
    normal_traffic();
    finish_case("abort_directed", e0);
  endtask

  // An abort waits for the reads of its SQ already on their way
  task automatic test_abort_window();
    int e0 = errors;
    int target;
    $display("[%0d] test: abort racing the fetch of its own command", cycle);
    quiet_traffic();
    gen_qid   = 9;
    hold_send = 1'b1;
    run_traffic_no_drain(4);
    repeat (4) @(tick);
    if (send_q.size() != 4) fail($sformatf("%0d entries waiting, expected 4", send_q.size()));
    target = send_q[2].sqe[31:16];
    @(tick);
    send_abort(9, target);
    repeat (60) @(tick);
    if (!abort_open) fail("abort answered while its SQ still had entries on the way");
    hold_send = 1'b0;
    wait_answer();
    if (!abort_last_found) fail("abort of an entry still being fetched was not found");
    drain(20000);
    normal_traffic();
    finish_case("abort_window", e0);
  endtask

  // Strided CIDs fill one set and the overflow, admission never waits
  task automatic test_cid_overflow();
    int e0 = errors;
    int ev0;
    int start;
    int same_set[$];
    $display("[%0d] test: strided CIDs fill one set", cycle);
    quiet_traffic();
    for (int c = 0; c < 65536 && same_set.size() < 20; c++) begin
      if (cid_set(17, c) == 100 && !cmds.exists(c)) same_set.push_back(c);
    end
    cid_list = same_set;
    gen_qid = 17;
    be_hold = 1'b1;
    ev0 = unindexed_events;
    start = cycle;
    run_traffic_no_drain(20);
    while (exp_desc_q.size() > 0 || send_q.size() > 0) @(tick);
    repeat (4) @(tick);
    if (cycle - start > 200) fail($sformatf("20 entries took %0d cycles", cycle - start));
    if (unindexed_events - ev0 != 8)
      fail($sformatf("%0d unindexed events, expected 8", unindexed_events - ev0));
    // The first twelve are indexed, the last eight are not
    @(tick);
    send_abort(17, same_set[19]);
    wait_answer();
    if (abort_last_found) fail("an unindexed command was found");
    @(tick);
    send_abort(17, same_set[10]);
    wait_answer();
    if (!abort_last_found) fail("a command in the overflow was not found");
    release_back_end(50, 20000);
    cid_list.delete();
    normal_traffic();
    finish_case("cid_overflow", e0);
  endtask

  // Commands of a deleting SQ complete with the deletion status, an aborted one with the abort
  task automatic test_sq_delete();
    int e0 = errors;
    int victims = 0;
    int aborted = -1;
    $display("[%0d] test: SQ deletion with commands held by the back end", cycle);
    quiet_traffic();
    be_hold = 1'b1;
    gen_qid = 21;
    run_traffic_no_drain(16);
    gen_qid = 22;
    run_traffic_no_drain(12);
    while (exp_desc_q.size() > 0 || send_q.size() > 0) @(tick);
    repeat (4) @(tick);

    // Abort one command of the SQ first, its answer decides its status
    foreach (cmds[c]) if (aborted < 0 && cmds[c].qid == 21) aborted = c;
    @(tick);
    send_abort(21, aborted);
    wait_answer();
    if (!abort_last_found) fail($sformatf("held cid %0d of SQ 21 not found", aborted));

    // Raise the deletion while nothing of the SQ can complete
    @(tick);
    foreach (cmds[c]) begin
      if (cmds[c].qid == 21 && !cmds[c].cpl_due && !cmds[c].exp_abort) begin
        cmds[c].exp_delete = 1'b1;
        victims++;
      end
    end
    sq_deleting[21] <= 1'b1;
    $display("[%0d]   SQ 21 deleting with %0d commands open", cycle, victims);
    if (victims == 0) fail("no command of SQ 21 was open at the deletion");
    release_back_end(50, 20000);
    @(tick);
    sq_deleting[21] <= 1'b0;
    gen_qid = -1;
    normal_traffic();
    finish_case("sq_delete", e0);
  endtask

  // Random aborts in traffic, every answer agrees with the completion
  task automatic test_abort_random();
    int e0 = errors;
    $display("[%0d] test: random aborts in traffic", cycle);
    abort_sent = 0;
    abort_answered = 0;
    abort_found = 0;
    abort_check = 1'b1;
    abort_live_pct = 70;
    run_traffic(1500, 40000);
    abort_check = 1'b0;
    wait_answer();
    $display("[%0d]   %0d aborts, %0d found, %0d stops", cycle, abort_sent, abort_found,
             stops_seen);
    if (abort_sent == 0 || abort_found == 0) fail("no abort was sent or found");
    if (abort_answered != abort_sent)
      fail($sformatf("%0d abort requests, %0d answers", abort_sent, abort_answered));
    finish_case("abort_random", e0);
  endtask

  // Asynchronous Event Requests give back their CQ entry and wait apart for a new one
  task automatic test_aer();
    int e0 = errors;
    int rel0 = aer_returns;
    int others0;
    int aer0;
    $display("[%0d] test: Asynchronous Event Requests wait apart for an admin CQ entry", cycle);
    quiet_traffic();
    aer_hold = 1'b1;
    aer_pct = 100;
    gen_admin_pct = 100;
    run_traffic_no_drain(8);
    while (send_q.size() > 0 || exp_mbx_q.size() > 0) @(tick);
    aer_pct = 0;
    gen_admin_pct = 0;
    if (aer_returns - rel0 != 8)
      fail($sformatf("%0d CQ entries released for 8 requests", aer_returns - rel0));

    // Other completions pass while the requests wait for an entry
    others0 = other_cpls;
    aer0 = aer_cpls;
    run_traffic_no_drain(300);
    repeat (2000) @(tick);
    $display("[%0d]   %0d other completions while %0d requests were held", cycle,
             other_cpls - others0, aer_due - aer_grants);
    if (other_cpls - others0 < 250) fail("completions held behind waiting event requests");
    if (aer_cpls != aer0) fail("an event request completed without a CQ entry");
    if (aer_due - aer_grants != 8)
      fail($sformatf("%0d event requests waiting, expected 8", aer_due - aer_grants));
    if (admin_inflight != 0)
      fail($sformatf("admin_inflight %0d with only popped event requests left", admin_inflight));
    aer_hold = 1'b0;
    drain(20000);
    if (aer_cpls - aer0 != 8) fail($sformatf("%0d event requests completed", aer_cpls - aer0));
    normal_traffic();
    finish_case("aer_hold", e0);
  endtask

  // Timeouts stop the command and fix its status when nothing else failed
  task automatic test_timeout();
    int e0 = errors;
    int sent0 = tmo_sent;
    int stops0 = tmo_stops;
    int skips0 = tmo_skips;
    $display("[%0d] test: command timeouts stop the command", cycle);
    quiet_traffic();
    be_hold = 1'b1;
    run_traffic_no_drain(60);
    while (exp_desc_q.size() > 0 || send_q.size() > 0) @(tick);
    tmo_pct = 20;
    repeat (200) @(tick);
    tmo_pct = 0;
    repeat (4) @(tick);
    release_back_end(100, 20000);
    $display("[%0d]   %0d timeouts, %0d stops", cycle, tmo_sent - sent0, tmo_stops - stops0);
    if (tmo_sent == sent0) fail("no timeout was sent");
    if (tmo_stops - stops0 != tmo_sent - sent0)
      fail($sformatf("%0d timeouts, %0d stops", tmo_sent - sent0, tmo_stops - stops0));

    // Reads whose back end has answered, so their records wait, then time out
    be_hold = 1'b0;
    xfer_ready_pct = 0;
    force_writes = 0;
    gen_force_kind = GEN_VALID;
    run_traffic_no_drain(40);
    repeat (300) @(tick);
    foreach (tag_cid[t]) begin
      int c = tag_cid[t];
      if (cmds[c].kind == KIND_READ && cmds[c].await_d2hq && !cmds[c].halted) begin
        halt_read_directed(t);
      end
    end
    xfer_ready_pct = -1;
    gen_force_kind = -1;
    drain(20000);
    $display("[%0d]   %0d stopped Reads taken off the queue", cycle, tmo_skips - skips0);
    if (tmo_skips == skips0) fail("no stopped Read was waiting for a context");
    normal_traffic();
    finish_case("timeout_stop", e0);
  endtask

  // An admin SQE taken k cycles before a quiesce, and the quiesce cycle of its mailbox push
  task automatic test_mailbox_stop_cycles();
    int e0 = errors;
    bit hit[int];
    $display("[%0d] test: admin SQE taken 0 to 7 cycles before a quiesce", cycle);
    gen_admin_pct = 100;
    gen_invalid_pct = 0;
    gen_drop_pct = 0;
    gen_qid = 0;
    for (int k = 0; k < 8; k++) begin
      int waited = 0;
      int push_at = -99;
      hold_send = 1'b1;
      run_traffic_no_drain(1);
      hold_send = 1'b0;

      // Raise the stop k cycles after the handshake and watch the mailbox push
      do begin
        @(tick);
        waited++;
      end while (!edge_sqe_taken && waited < 1000);
      if (!edge_sqe_taken) fail("admin SQE not taken");
      for (int j = 1; j <= k + 12; j++) begin
        if (j == k + 1) begin
          qsc_stop <= 1'b1;
        end
        @(tick);
        if (edge_mbx) push_at = j - (k + 1);
      end
      if (push_at == -99) $display("[%0d]   SQE taken %0d cycles before the stop, no mailbox push", cycle, k);
      else
        $display("[%0d]   SQE taken %0d cycles before the stop, mailbox push in quiesce cycle %0d", cycle,
                 k, push_at);
      if (push_at != -99) hit[push_at] = 1'b1;
      if (push_at > 0) fail($sformatf("mailbox push in quiesce cycle %0d", push_at));

      // End the quiesce as the register unit does
      wait_quiesce_idle(waited);
      clear_quiesce();
      @(tick);
      qsc_stop <= 1'b0;
    end
    if (!hit.exists(0)) fail("no mailbox push met the first quiesce cycle");
    if (!hit.exists(-1)) fail("no mailbox push came just before the quiesce");
    normal_traffic();
    finish_case("mailbox_stop_cycles", e0);
  endtask

  // Admission of each format and type: ILBRT against SLBA, STC against STS, and the field
  // carried in the records
  task automatic test_pi_admission();
    int e0 = errors;
    int pi_ns[$] = '{1, 3, 4, 5, 6, 7, 8, 9, 10, 13, 14};
    string formats[3] = '{"16b", "32b", "64b"};
    $display("[%0d] test: protection information admission per format and type", cycle);
    quiet_traffic();
    gen_force_kind = GEN_VALID;
    foreach (pi_ns[k]) begin
      gen_ns = pi_ns[k];
      run_traffic(24, 20000);
    end
    gen_ns = -1;
    for (int g = GEN_PI_REF; g <= GEN_PI_STC; g++) begin
      gen_force_kind = g;
      run_traffic(64, 20000);
    end
    gen_force_kind = GEN_MPTR;
    run_traffic(48, 20000);
    gen_force_kind = -1;
    for (int f = 0; f < 3; f++) begin
      $display("[%0d]   %s Guard: %0d bad ILBRT rejected, %0d passed with PRCHK[0] clear, %0d records",
               cycle, formats[f], cov_ref_bad[f], cov_ref_off[f], cov_srt[f]);
      if (cov_ref_bad[f] == 0) fail($sformatf("no %s Guard command with a bad ILBRT rejected", formats[f]));
      if (cov_ref_off[f] == 0)
        fail($sformatf("no %s Guard command with a bad ILBRT and PRCHK[0] clear admitted", formats[f]));
      if (cov_srt[f] == 0) fail($sformatf("no %s Guard record checked", formats[f]));
    end
    $display("[%0d]   %0d STC rejections, %0d type 2 or 3 passes, %0d MPTR errors ahead of ILBRT", cycle,
             cov_stc_bad, cov_ref_other, cov_order);
    if (cov_stc_bad == 0) fail("no STC with STS 0 rejected");
    if (cov_ref_other == 0) fail("no type 2 or 3 command with ILBRT apart from SLBA admitted");
    if (cov_order == 0) fail("no MPTR error met a bad ILBRT");
    normal_traffic();
    finish_case("pi_admission", e0);
  endtask

  // Commands on namespace 3 with each combination of its format
  task automatic test_ns_validity();
    int e0 = errors;
    ns_t saved;
    ns_t combos[$];
    $display("[%0d] test: namespace formats that are not valid", cycle);
    combos.push_back(make_ns(1, 0, 0, 1, 0, 0, 64'd1 << 20));
    combos.push_back(make_ns(1, 0, 1, 1, 0, 32, 64'd1 << 20));
    combos.push_back(make_ns(1, 1, 1, 1, 0, 33, 64'd1 << 20));
    combos.push_back(make_ns(1, 0, 2, 2, 1, 15, 64'd1 << 20));
    combos.push_back(make_ns(1, 0, 2, 2, 1, 16, 64'd1 << 20));
    combos.push_back(make_ns(1, 1, 0, 3, 1, 64, 64'd1 << 20));
    combos.push_back(make_ns(1, 0, 2, 1, 1, 65, 64'd1 << 20));
    combos.push_back(make_ns(1, 0, 2, 2, 2, 48, 64'd1 << 20));
    combos.push_back(make_ns(1, 1, 2, 1, 2, 49, 64'd1 << 20));
    combos.push_back(make_ns(1, 0, 1, 3, 3, 0, 64'd1 << 20));
    combos.push_back(make_ns(1, 0, 3, 0, 0, 0, 64'd1 << 20));
    combos.push_back(make_ns(1, 1, 2, 0, 3, 127, 64'd1 << 20));
    combos.push_back(make_ns(1, 0, 0, 0, 2, 5, 64'd1 << 20));
    combos.push_back(make_ns(0, 0, 1, 1, 0, 0, 64'd1 << 20));
    saved = ns[2];
    quiet_traffic();
    gen_force_kind = GEN_VALID;
    gen_ns = 2;
    foreach (combos[k]) begin
      ns[2] = combos[k];
      load_ns_table();
      @(tick);
      ns3_invalid = 0;
      ns3_other   = 0;
      run_traffic(12, 20000);
      $display("[%0d]   format %h: %0d not valid, %0d other", cycle, ns_format(ns[2]), ns3_invalid,
               ns3_other);
      if (ns_usable(ns[2]) && (ns3_invalid != 0 || ns3_other == 0))
        fail($sformatf("format %h is valid but got %0d Invalid Namespace", ns_format(ns[2]),
                       ns3_invalid));
      if (!ns_usable(ns[2]) && (ns3_other != 0 || ns3_invalid == 0))
        fail($sformatf("format %h is not valid but got %0d other statuses", ns_format(ns[2]),
                       ns3_other));
    end
    ns[2] = saved;
    load_ns_table();
    @(tick);
    gen_ns = -1;
    gen_force_kind = -1;
    normal_traffic();
    finish_case("ns_validity", e0);
  endtask

  // Every format word through the register unit: the flattened entry and the read-back.
  // The clock block runs one step per edge, reading the values of that edge.
  localparam int FORMATS = 32768;

  bit        format_on = 1'b0;
  int        format_step_count = 0;
  int        format_bad = 0;
  bit [31:0] format_written[$];

  task automatic format_step();
    int t;
    int prior;
    ns_t n;
    bit [`SMB_NS_W-1:0] want;
    bit [`SMB_NS_W-1:0] got;
    t = format_step_count;

    // The word addressed now still reads the previous write to its entry
    if (t >= 1 && t - 1 < FORMATS) begin
      prior = t - 1 - 16;
      if (cfg_rdata != ((prior >= 0) ? format_written[prior] : 32'd0) && format_bad++ < 5)
        fail($sformatf("format word %0d read back %h", (t - 1) % 16, cfg_rdata));
    end

    // The word sampled one edge earlier is in the table
    if (t >= 2) begin
      n.valid  = format_written[t-2][0];
      n.lba4k  = format_written[t-2][1];
      n.ms     = format_written[t-2][3:2];
      n.pitype = format_written[t-2][5:4];
      n.pif    = format_written[t-2][7:6];
      n.sts    = format_written[t-2][14:8];
      n.size   = 0;
      want = ns_flat(n);
      got  = cfg_ns_table[((t-2)%16)*`SMB_NS_W+:`SMB_NS_W];
      if (got[78:64] != want[78:64] && format_bad++ < 5)
        fail($sformatf("format %h: entry %h, expected %h", format_written[t-2], got[78:64],
                       want[78:64]));
    end

    // Write the next word
    if (t < FORMATS) begin
      cfg_write <= 1'b1;
      cfg_addr  <= 16'(`SMB_APB_NS_BASE + 16 * (t % 16) + 8);
      cfg_wdata <= 32'(t);
      format_written.push_back(32'(t));
    end else begin
      cfg_write <= 1'b0;
    end
    format_step_count++;
    if (t == FORMATS + 1) format_on = 1'b0;
  endtask

  // Check the metadata base alignment in the clock block as well
  bit meta_on = 1'b0;
  int meta_step_count = 0;

  task automatic meta_step();
    case (meta_step_count)
      0: begin
        cfg_write <= 1'b1;
        cfg_addr  <= `SMB_APB_META_BASE_LO;
        cfg_wdata <= 32'hFFFF_FFFF;
      end
      1: cfg_write <= 1'b0;
      default: begin
        if (cfg_rdata != 32'hFFFF_F000) fail($sformatf("META_BASE low word reads %h", cfg_rdata));
        if (cfg_meta_base[31:0] != 32'hFFFF_F000)
          fail($sformatf("metadata base %h", cfg_meta_base));
        meta_on = 1'b0;
      end
    endcase
    meta_step_count++;
  endtask

  task automatic test_ns_format();
    int e0 = errors;
    $display("[%0d] test: every namespace format word through the register unit", cycle);
    format_on = 1'b1;
    while (format_on) @(tick);
    meta_on = 1'b1;
    while (meta_on) @(tick);
    $display("[%0d]   %0d format words checked", cycle, format_written.size());
    finish_case("ns_format", e0);
  endtask

  // A stopped Read still on the device-to-host queue never reaches a context
  task automatic halt_read_directed(input int tag);
    tmo_force_q.push_back(tag);
    while (tmo_force_q.size() > 0) @(tick);
  endtask

  // Zone Append entries with pointers that pass and no PI field set
  function automatic bit [511:0] io_sqe(input bit [7:0] opc, input int nsid,
                                        input longint unsigned slba, input int nlb,
                                        input bit piremap, input int cid);
    bit [511:0] s;
    s = '0;
    s[7:0]     = opc;
    s[31:16]   = cid[15:0];
    s[63:32]   = nsid;
    s[191:128] = 64'h0000_0000_1234_5000;
    s[255:192] = 64'h0000_0000_0010_0000;
    s[319:256] = 64'h0000_0000_0020_0000;
    s[383:320] = slba;
    s[399:384] = nlb[15:0];
    s[409]     = piremap;
    return s;
  endfunction

  function automatic int new_cid();
    do next_cid = (next_cid + 1) % 65536; while (cmds.exists(next_cid));
    return next_cid;
  endfunction

  task automatic io_send(input int qid, input bit [511:0] sqe);
    item_t it;
    it.sqe    = sqe;
    it.qid    = qid;
    it.cqid   = 1 + (qid % 7);
    it.urgent = 1'b0;
    direct_q.push_back(it);
  endtask

  task automatic wait_cpl(input int cid);
    int waited = 0;
    while (!seen_status.exists(cid) && waited < 5000) begin
      @(tick);
      waited++;
    end
    if (!seen_status.exists(cid)) fail($sformatf("cid %0d never completed", cid));
  endtask

  // Wait until the data-done of a command has been joined
  task automatic wait_data_done(input int cid);
    int waited = 0;
    while (!(cmds.exists(cid) && cmds[cid].data_done) && waited < 5000) begin
      @(tick);
      waited++;
    end
    if (!(cmds.exists(cid) && cmds[cid].data_done)) fail($sformatf("cid %0d has no data-done", cid));
  endtask

  // Let the held back-end completion of a Zone Append go with the given LBA
  task automatic release_bec(input int cid, input bit [63:0] lba);
    int found = 0;
    foreach (evq[EV_BEC][k]) begin
      if (evq[EV_BEC][k].tag == cmds[cid].tag) begin
        evq[EV_BEC][k].due = cycle;
        evq[EV_BEC][k].lba = lba;
        found++;
      end
    end
    if (found != 1) fail($sformatf("cid %0d has %0d held back-end completions", cid, found));
  endtask

  task automatic expect_seen(input string name, input int cid, input bit [10:0] status,
                             input bit [63:0] dw);
    if (!seen_status.exists(cid)) return;
    if (seen_status[cid] != status || seen_dw[cid] != dw)
      fail($sformatf("%s: status %h dwords %h, expected %h and %h", name, seen_status[cid],
                     seen_dw[cid], status, dw));
  endtask

  // One admission case of Zone Append, the status from the specification
  task automatic za_case(input string name, input bit zs, input int limit, input bit [7:0] opc,
                         input int nsid, input longint unsigned slba, input int nlb,
                         input bit piremap, input bit [10:0] want, input bit want_remap,
                         input int fuse = 0, input longint ilbrt = -1);
    int cid;
    bit [511:0] sqe;
    zoned_set <= zs;
    zasl      <= limit[3:0];
    repeat (2) @(tick);
    cid = new_cid();
    sqe = io_sqe(opc, nsid, slba, nlb, piremap, cid);
    sqe[9:8] = fuse[1:0];
    if (ilbrt >= 0) begin
      sqe[410]     = 1'b1;
      sqe[479:448] = ilbrt[31:0];
    end
    io_send(5, sqe);
    wait_cpl(cid);
    if (seen_status.exists(cid) && seen_status[cid] != want)
      fail($sformatf("%s: status %h, expected %h", name, seen_status[cid], want));
    if (want == 0 && seen_remap.exists(cid) && seen_remap[cid] != want_remap)
      fail($sformatf("%s: PI remap %0d, expected %0d", name, seen_remap[cid], want_remap));
    if (want == 0 && !seen_remap.exists(cid)) fail($sformatf("%s: no descriptor", name));
  endtask

  // Admission of Zone Append: each status, the order of the checks, and the ZSZE and ZASL
  // edges. Namespace 1 has no PI, 512-byte LBAs, 2^20 LBAs and 256-LBA zones; namespace 2
  // PI type 1, 4 KiB LBAs and 16-LBA zones; namespace 4 PI type 2, 1,000 LBAs and one-LBA
  // zones; namespace 6 PI type 3 and 2^63-LBA zones; namespace 13 is not zoned.
  task automatic test_za_admission();
    int e0 = errors;
    int err0 = err_pct;
    $display("[%0d] test: Zone Append admission", cycle);
    quiet_traffic();
    err_pct = 0;
    seen_status.delete();
    za_case("not zoned set", 0, 0, 8'h7D, 1, 256, 0, 0, `SMB_ST_INVALID_OPCODE, 0);
    za_case("not zoned namespace", 1, 0, 8'h7D, 13, 256, 0, 0, `SMB_ST_INVALID_OPCODE, 0);
    za_case("FUSE before zoned", 0, 0, 8'h7D, 1, 256, 0, 0, `SMB_ST_INVALID_FIELD, 0, 1);
    za_case("NSID before zoned", 0, 0, 8'h7D, 3, 256, 0, 0, `SMB_ST_INVALID_NS, 0);
    za_case("NSID 17", 1, 0, 8'h7D, 17, 0, 0, 0, `SMB_ST_INVALID_NS, 0);
    za_case("zone 1", 1, 0, 8'h7D, 1, 256, 0, 0, `SMB_ST_SUCCESS, 0);
    za_case("Zone Management Send, ZSA 00h", 1, 0, 8'h79, 1, 256, 0, 0, `SMB_ST_INVALID_FIELD, 0);
    za_case("Zone Management Receive", 1, 0, 8'h7A, 1, 256, 0, 0, `SMB_ST_SUCCESS, 0);
    za_case("zoned before range", 1, 0, 8'h7D, 13, 64'd1 << 40, 0, 0, `SMB_ST_INVALID_OPCODE, 0);
    za_case("MDTS edge", 1, 0, 8'h7D, 1, 0, 255, 0, `SMB_ST_SUCCESS, 0);
    za_case("MDTS", 1, 0, 8'h7D, 1, 0, 256, 0, `SMB_ST_INVALID_FIELD, 0);
    za_case("range is ZSLBA only", 1, 0, 8'h7D, 4, 999, 7, 1, `SMB_ST_SUCCESS, 1);
    za_case("Write crossing the end", 1, 0, 8'h01, 4, 999, 7, 0, `SMB_ST_LBA_RANGE, 0);
    za_case("ZSLBA at the size", 1, 0, 8'h7D, 4, 1000, 0, 1, `SMB_ST_LBA_RANGE, 0);
    za_case("ZSLBA at the size, 2^20", 1, 0, 8'h7D, 1, 64'd1 << 20, 0, 0, `SMB_ST_LBA_RANGE, 0);
    za_case("range before zone start", 1, 0, 8'h7D, 1, (64'd1 << 20) + 1, 0, 0,
            `SMB_ST_LBA_RANGE, 0);
    za_case("last zone", 1, 0, 8'h7D, 1, (64'd1 << 20) - 256, 255, 0, `SMB_ST_SUCCESS, 0);
    za_case("ZSLBA 257", 1, 0, 8'h7D, 1, 257, 0, 0, `SMB_ST_INVALID_FIELD, 0);
    za_case("ZSLBA 128", 1, 0, 8'h7D, 1, 128, 0, 0, `SMB_ST_INVALID_FIELD, 0);
    za_case("ZSLBA 255", 1, 0, 8'h7D, 1, 255, 0, 0, `SMB_ST_INVALID_FIELD, 0);
    za_case("ZSZE 0", 1, 0, 8'h7D, 4, 777, 0, 0, `SMB_ST_SUCCESS, 0);
    za_case("ZSZE 63 at 2^63", 1, 0, 8'h7D, 6, 64'd1 << 63, 0, 0, `SMB_ST_SUCCESS, 0);
    za_case("ZSZE 63 at 2^62", 1, 0, 8'h7D, 6, 64'd1 << 62, 0, 0, `SMB_ST_INVALID_FIELD, 0);
    za_case("Write ignores zones", 1, 0, 8'h01, 1, 257, 0, 0, `SMB_ST_SUCCESS, 0);
    za_case("ZASL 1 edge", 1, 1, 8'h7D, 1, 0, 15, 0, `SMB_ST_SUCCESS, 0);
    za_case("ZASL 1", 1, 1, 8'h7D, 1, 0, 16, 0, `SMB_ST_INVALID_FIELD, 0);
    za_case("ZASL 4 edge", 1, 4, 8'h7D, 1, 0, 127, 0, `SMB_ST_SUCCESS, 0);
    za_case("ZASL 4", 1, 4, 8'h7D, 1, 0, 128, 0, `SMB_ST_INVALID_FIELD, 0);
    za_case("ZASL 5 is MDTS", 1, 5, 8'h7D, 1, 0, 255, 0, `SMB_ST_SUCCESS, 0);
    za_case("ZASL 15 is MDTS", 1, 15, 8'h7D, 1, 0, 255, 0, `SMB_ST_SUCCESS, 0);
    za_case("ZASL 15 over MDTS", 1, 15, 8'h7D, 1, 0, 256, 0, `SMB_ST_INVALID_FIELD, 0);
    za_case("ZASL 1 on Write", 1, 1, 8'h01, 1, 0, 255, 0, `SMB_ST_SUCCESS, 0);
    za_case("ZASL 2, 4 KiB edge", 1, 2, 8'h7D, 2, 16, 3, 1, `SMB_ST_SUCCESS, 1);
    za_case("ZASL 2, 4 KiB", 1, 2, 8'h7D, 2, 16, 4, 1, `SMB_ST_INVALID_FIELD, 0);
    za_case("type 1 without PIREMAP", 1, 0, 8'h7D, 2, 16, 0, 0, `SMB_ST_INVALID_PI, 0);
    za_case("type 1 zone start before PI", 1, 0, 8'h7D, 2, 17, 0, 0, `SMB_ST_INVALID_FIELD, 0);
    za_case("type 1 ILBRT off", 1, 0, 8'h7D, 2, 32, 0, 1, `SMB_ST_INVALID_PI, 0, 0, 33);
    za_case("type 1 ILBRT at ZSLBA", 1, 0, 8'h7D, 2, 32, 0, 1, `SMB_ST_SUCCESS, 1, 0, 32);
    za_case("type 2 with PIREMAP", 1, 0, 8'h7D, 4, 5, 0, 1, `SMB_ST_SUCCESS, 1);
    za_case("type 2 without PIREMAP", 1, 0, 8'h7D, 4, 5, 0, 0, `SMB_ST_SUCCESS, 0);
    za_case("type 3 with PIREMAP", 1, 0, 8'h7D, 6, 0, 0, 1, `SMB_ST_INVALID_PI, 0);
    za_case("type 3 without PIREMAP", 1, 0, 8'h7D, 6, 0, 0, 0, `SMB_ST_SUCCESS, 0);
    za_case("no PI ignores PIREMAP", 1, 0, 8'h7D, 1, 512, 0, 1, `SMB_ST_SUCCESS, 0);
    za_case("Write ignores PIREMAP", 1, 0, 8'h01, 2, 16, 0, 1, `SMB_ST_SUCCESS, 0);
    za_case("Write type 1 without PIREMAP", 1, 0, 8'h01, 2, 16, 0, 0, `SMB_ST_SUCCESS, 0);
    zoned_set <= 1'b0;
    zasl      <= '0;
    drain(20000);
    err_pct = err0;
    normal_traffic();
    finish_case("za_admission", e0);
  endtask

  // The placed rule: after its successful back-end completion a Zone Append keeps success
  // and its LBA through an Abort, a timeout and SQ deletion. An Abort that marks it before
  // is answered at that completion, and a timeout does not count once it is placed.
  task automatic test_za_placed();
    int e0 = errors;
    int err0 = err_pct;
    int fill[4];
    int a[3];
    int b;
    int ign0 = za_tmo_ignored;
    int c_tmo, d_abort, e_abort, f_tmo, g_data, h_plain;
    bit [63:0] lba[8];
    int waited;
    $display("[%0d] test: placed Zone Appends and their stops", cycle);
    quiet_traffic();
    err_pct = 0;
    zoned_set <= 1'b1;
    zasl <= '0;
    for (int k = 0; k < 8; k++) lba[k] = {$urandom | 32'h8000_0000, $urandom};

    // Fill the output FIFO with Flush completions, so that nothing more is picked
    cpl_hold = 1'b1;
    fill_output_fifo(fill);

    // Three Zone Appends placed and one failed by the back end, all held at the pick
    be_hold = 1'b1;
    for (int k = 0; k < 3; k++) begin
      a[k] = new_cid();
      io_send(30, io_sqe(8'h7D, 1, 256 * (k + 1), 3, 0, a[k]));
    end
    b = new_cid();
    za_bec_status[b] = ZONE_IS_FULL;
    io_send(30, io_sqe(8'h7D, 1, 4096, 3, 0, b));
    for (int k = 0; k < 3; k++) wait_data_done(a[k]);
    wait_data_done(b);
    for (int k = 0; k < 3; k++) release_bec(a[k], lba[k]);
    release_bec(b, lba[3]);
    waited = 0;
    while (!(cmds[a[0]].bec_done && cmds[a[1]].bec_done && cmds[a[2]].bec_done &&
             cmds[b].bec_done) && waited < 1000) begin
      @(tick);
      waited++;
    end
    repeat (4) @(tick);
    if (!cmds[a[0]].placed || !cmds[a[1]].placed || !cmds[a[2]].placed)
      fail("a Zone Append was not placed");
    if (seen_status.exists(a[0]) || seen_status.exists(b)) fail("a completion left the full FIFO");

    // An Abort of a placed Zone Append is not found, a timeout marks nothing
    @(tick);
    send_abort(30, a[0]);
    wait_answer();
    if (abort_last_found) fail("the Abort of a placed Zone Append was found");
    tmo_force_q.push_back(cmds[a[1]].tag);
    while (tmo_force_q.size() > 0) @(tick);
    repeat (6) @(tick);
    if (za_tmo_ignored != ign0 + 1) fail("the timeout of the placed Zone Append was not sent");

    // Delete the SQ, then let the completions go
    @(tick);
    cmds[b].exp_delete = 1'b1;
    sq_deleting[30] <= 1'b1;
    repeat (2) @(tick);
    cpl_hold = 1'b0;
    for (int k = 0; k < 3; k++) wait_cpl(a[k]);
    wait_cpl(b);
    for (int k = 0; k < 4; k++) wait_cpl(fill[k]);
    sq_deleting[30] <= 1'b0;
    expect_seen("placed, Abort after", a[0], `SMB_ST_SUCCESS, lba[0]);
    expect_seen("placed, timeout after", a[1], `SMB_ST_SUCCESS, lba[1]);
    expect_seen("placed, SQ deleted", a[2], `SMB_ST_SUCCESS, lba[2]);
    expect_seen("failed, SQ deleted", b, `SMB_ST_ABORT_SQ_DELETE, 64'd0);

    // Stops before the placement, on PI type 1 with PIREMAP set
    c_tmo = new_cid();
    io_send(29, io_sqe(8'h7D, 2, 16, 1, 1, c_tmo));
    d_abort = new_cid();
    io_send(29, io_sqe(8'h7D, 2, 32, 1, 1, d_abort));
    e_abort = new_cid();
    io_send(29, io_sqe(8'h7D, 2, 48, 1, 1, e_abort));
    f_tmo = new_cid();
    io_send(29, io_sqe(8'h7D, 2, 64, 1, 1, f_tmo));
    g_data = new_cid();
    io_send(29, io_sqe(8'h7D, 2, 80, 1, 1, g_data));
    h_plain = new_cid();
    io_send(29, io_sqe(8'h7D, 2, 96, 1, 1, h_plain));
    za_bec_status[d_abort] = `SMB_ST_SUCCESS;
    za_bec_status[e_abort] = `SMB_ST_INTERNAL_ERROR;
    za_bec_status[f_tmo] = ZONE_IS_FULL;
    za_h2d_status[g_data] = `SMB_ST_GUARD_ERROR;
    wait_data_done(c_tmo);
    wait_data_done(d_abort);
    wait_data_done(e_abort);
    wait_data_done(f_tmo);
    wait_data_done(g_data);
    wait_data_done(h_plain);
    tmo_force_q.push_back(cmds[c_tmo].tag);
    tmo_force_q.push_back(cmds[f_tmo].tag);
    while (tmo_force_q.size() > 0) @(tick);
    repeat (6) @(tick);
    @(tick);
    send_abort(29, d_abort);
    repeat (30) @(tick);
    if (!abort_open) fail("the Abort of a held Zone Append was answered before its completion");
    release_bec(d_abort, lba[5]);
    wait_answer();
    if (abort_last_found) fail("the Abort of a Zone Append placed after its mark was found");
    @(tick);
    send_abort(29, e_abort);
    repeat (30) @(tick);
    release_bec(e_abort, lba[6]);
    wait_answer();
    if (!abort_last_found) fail("the Abort of a Zone Append that failed was not found");
    release_bec(c_tmo, lba[4]);
    release_bec(f_tmo, lba[7]);
    release_bec(g_data, lba[0]);
    release_bec(h_plain, lba[1]);
    be_hold = 1'b0;
    wait_cpl(c_tmo);
    wait_cpl(d_abort);
    wait_cpl(e_abort);
    wait_cpl(f_tmo);
    wait_cpl(g_data);
    wait_cpl(h_plain);
    expect_seen("timeout, then placed", c_tmo, `SMB_ST_SUCCESS, lba[4]);
    expect_seen("Abort marked, then placed", d_abort, `SMB_ST_SUCCESS, lba[5]);
    expect_seen("Abort marked, not placed", e_abort, `SMB_ST_ABORT_REQUESTED, 64'd0);
    expect_seen("timeout, then zone full", f_tmo, ZONE_IS_FULL, 64'd0);
    expect_seen("data error", g_data, `SMB_ST_GUARD_ERROR, 64'd0);
    expect_seen("placed", h_plain, `SMB_ST_SUCCESS, lba[1]);

    drain(20000);
    za_bec_status.delete();
    za_h2d_status.delete();
    zoned_set <= 1'b0;
    err_pct = err0;
    normal_traffic();
    finish_case("za_placed", e0);
  endtask

  // Abort a Zone Append held in the back end, and let its completion reach the unit the given
  // number of cycles after the lookup's compare
  task automatic za_abort_before(input int cid, input int lead, input bit [63:0] lba);
    int waited = 0;
    int stops_before = abort_stops;
    send_abort(28, cid);
    while (!abort_compare_next && waited < 200) begin
      @(tick);
      waited++;
    end
    release_bec(cid, lba);
    foreach (evq[EV_BEC][j]) if (evq[EV_BEC][j].tag == cmds[cid].tag) evq[EV_BEC][j].due = cycle + 1 + lead;
    wait_answer();
    $display("[%0d]   Abort marked %0d cycles before the completion: %s", cycle, lead,
             abort_last_found ? "found" : "not found");
    if (abort_stops != stops_before + 1) fail("the Abort sent no stop at its mark");
  endtask

  // An Abort that marks a Zone Append before its back-end completion stops it at once and
  // answers at the completion: not found with success and the LBA when it places the
  // command, found with 0/07h otherwise. A quiesce ends a waiting request without an answer.
  task automatic test_za_abort_wait();
    int e0 = errors;
    int err0 = err_pct;
    int lead[4] = '{1, 2, 5, 10};
    int c[4];
    int bad;
    int late;
    int answered;
    int waited;
    bit [63:0] lba[5];
    $display("[%0d] test: Abort answers that wait for the Zone Append's completion", cycle);
    quiet_traffic();
    err_pct = 0;
    zoned_set <= 1'b1;
    zasl <= '0;
    for (int k = 0; k < 5; k++) lba[k] = {$urandom | 32'h8000_0000, $urandom};
    be_hold = 1'b1;

    // Found 1, 2, 5 and 10 cycles before a successful completion
    for (int k = 0; k < 4; k++) begin
      c[k] = new_cid();
      io_send(28, io_sqe(8'h7D, 1, 8192 + 256 * k, 0, 0, c[k]));
      wait_data_done(c[k]);
      @(tick);
      za_abort_before(c[k], lead[k], lba[k]);
      if (abort_last_found) fail($sformatf("Abort %0d cycles before placement found", lead[k]));
      wait_cpl(c[k]);
      expect_seen($sformatf("Abort %0d cycles before placement", lead[k]), c[k], `SMB_ST_SUCCESS,
                  lba[k]);
    end

    // Found before a completion with an error
    bad = new_cid();
    za_bec_status[bad] = ZONE_IS_FULL;
    io_send(28, io_sqe(8'h7D, 1, 8192 + 256 * 4, 0, 0, bad));
    wait_data_done(bad);
    @(tick);
    za_abort_before(bad, 3, lba[4]);
    if (!abort_last_found) fail("Abort before a failed completion not found");
    wait_cpl(bad);
    expect_seen("Abort before a failed completion", bad, `SMB_ST_ABORT_REQUESTED, 64'd0);

    // A second Abort of a Zone Append that was stopped and then placed
    late = new_cid();
    io_send(28, io_sqe(8'h7D, 1, 8192 + 256 * 5, 0, 0, late));
    wait_data_done(late);
    @(tick);
    cpl_hold = 1'b1;
    za_abort_before(late, 4, lba[0]);
    repeat (4) @(tick);
    send_abort(28, late);
    wait_answer();
    if (abort_last_found) fail("second Abort of a placed Zone Append found");
    cpl_hold = 1'b0;
    wait_cpl(late);
    expect_seen("second Abort after placement", late, `SMB_ST_SUCCESS, lba[0]);

    // A quiesce while the answer waits ends the request without an answer
    c[0] = new_cid();
    io_send(28, io_sqe(8'h7D, 1, 8192 + 256 * 6, 0, 0, c[0]));
    wait_data_done(c[0]);
    @(tick);
    send_abort(28, c[0]);
    waited = 0;
    while (dut.u_cid.ab_state_reg != 3'd5 && waited < 200) begin
      @(tick);
      waited++;
    end
    repeat (5) @(tick);
    if (!abort_open) fail("the Abort of a held Zone Append was answered");
    answered = abort_answered;
    qsc_stop <= 1'b1;
    abort_open = 1'b0;
    wait_quiesce_idle(waited);
    repeat (5) @(tick);
    clear_quiesce();
    be_hold = 1'b0;
    repeat (2) @(tick);
    qsc_stop <= 1'b0;
    repeat (20) @(tick);
    if (abort_answered != answered) fail("an Abort ended by a quiesce was answered");

    be_hold = 1'b0;
    drain(20000);
    za_bec_status.delete();
    zoned_set <= 1'b0;
    err_pct = err0;
    normal_traffic();
    finish_case("za_abort_wait", e0);
  endtask

  // Zone Appends in random traffic with aborts and timeouts, under a random ZASL
  task automatic test_za_random();
    int e0 = errors;
    int placed0 = za_placed;
    int ignored0 = za_tmo_ignored;
    $display("[%0d] test: random traffic with Zone Appends", cycle);
    zoned_set <= 1'b1;
    zasl <= 4'($urandom_range(0, 6));
    repeat (2) @(tick);
    za_pct = 60;
    // Aborts and timeouts in turn, because the Abort answer check of this bench does not
    // tell a repeated timeout stop in the answer's cycle from an Abort stop
    abort_check = 1'b1;
    abort_live_pct = 70;
    run_traffic(1500, 60000);
    abort_check = 1'b0;
    wait_answer();
    tmo_pct = 2;
    run_traffic(1500, 60000);
    tmo_pct = 0;
    za_pct = 0;
    zoned_set <= 1'b0;
    zasl <= '0;
    $display("[%0d]   %0d Zone Appends placed, %0d timeouts of placed ones ignored", cycle,
             za_placed - placed0, za_tmo_ignored - ignored0);
    if (za_placed == placed0) fail("no Zone Append was placed");
    finish_case("za_random", e0);
  endtask

  // Zone Management entries: CDW12 and CDW13 bits 16:0 as given, pointers that pass
  function automatic bit [511:0] zm_sqe(input bit [7:0] opc, input int nsid,
                                        input longint unsigned slba, input bit [31:0] cdw12,
                                        input bit [16:0] cdw13, input int cid);
    bit [511:0] s;
    s = io_sqe(opc, nsid, slba, 0, 0, cid);
    s[415:384] = cdw12;
    s[432:416] = cdw13;
    return s;
  endfunction

  function automatic bit [16:0] zsa(input bit [7:0] action, input bit all);
    return {8'd0, all, action};
  endfunction

  // One admission case of Zone Management, the status written from the admission table
  task automatic zm_case(input string name, input bit zs, input bit [7:0] opc, input int nsid,
                         input longint unsigned slba, input bit [31:0] cdw12,
                         input bit [16:0] cdw13, input bit [10:0] want, input int fuse = 0,
                         input bit [1:0] psdt = 2'b00,
                         input longint unsigned prp1 = 64'h10_0000,
                         input longint unsigned prp2 = 64'h20_0000,
                         input longint unsigned mptr = 64'h1234_5000);
    int cid;
    bit [511:0] sqe;
    zoned_set <= zs;
    repeat (2) @(tick);
    cid = new_cid();
    sqe = zm_sqe(opc, nsid, slba, cdw12, cdw13, cid);
    sqe[9:8] = fuse[1:0];
    sqe[15:14] = psdt;
    sqe[191:128] = mptr;
    sqe[255:192] = prp1;
    sqe[319:256] = prp2;
    if (expect_admit(sqe, 5) != want)
      fail($sformatf("%s: the bench model gives %h, the table %h", name, expect_admit(sqe, 5),
                     want));
    io_send(5, sqe);
    wait_cpl(cid);
    if (seen_status.exists(cid) && seen_status[cid] != want)
      fail($sformatf("%s: status %h, expected %h", name, seen_status[cid], want));
    if (seen_dw.exists(cid) && seen_dw[cid] != 0)
      fail($sformatf("%s: dwords %h, expected 0", name, seen_dw[cid]));
  endtask

  // Admission of Zone Management Send and Receive: each row of the table, its order and
  // edges. Namespace 1 has 256-LBA zones, 2^20 LBAs and a ZDES of 2; namespace 2 PI type 1,
  // metadata, 16-LBA zones and ZDES 0; namespace 4 PI type 2, 1,000 LBAs, one-LBA zones
  // and ZDES 255; namespace 6 2^63-LBA zones and ZDES 1; namespace 13 is not zoned.
  task automatic test_zm_admission();
    int e0 = errors;
    int err0 = err_pct;
    bit [7:0] good[5] = '{8'h01, 8'h02, 8'h03, 8'h04, 8'h05};
    bit [7:0] bad[7] = '{8'h00, 8'h06, 8'h0F, 8'h11, 8'h20, 8'h90, 8'hFF};
    longint unsigned size1 = 64'd1 << 20;
    $display("[%0d] test: Zone Management admission", cycle);
    quiet_traffic();
    err_pct = 0;
    seen_status.delete();

    $display("[%0d]   opcode, FUSE, NSID and the zoned check", cycle);
    zm_case("Send, CSS not 110b", 0, 8'h79, 1, 256, 0, zsa(8'h04, 0), `SMB_ST_INVALID_OPCODE);
    zm_case("Receive, CSS not 110b", 0, 8'h7A, 1, 0, 0, 0, `SMB_ST_INVALID_OPCODE);
    zm_case("Send, not zoned", 1, 8'h79, 13, 0, 0, zsa(8'h04, 0), `SMB_ST_INVALID_OPCODE);
    zm_case("Receive, not zoned", 1, 8'h7A, 13, 0, 0, 0, `SMB_ST_INVALID_OPCODE);
    zm_case("Send, FUSE before zoned", 0, 8'h79, 1, 256, 0, zsa(8'h04, 0), `SMB_ST_INVALID_FIELD,
            1);
    zm_case("Receive, FUSE", 1, 8'h7A, 1, 0, 0, 0, `SMB_ST_INVALID_FIELD, 3);
    zm_case("Send, NSID 0", 1, 8'h79, 0, 0, 0, zsa(8'h04, 0), `SMB_ST_INVALID_NS);
    zm_case("Receive, NSID FFFFFFFFh", 1, 8'h7A, -1, 0, 0, 0, `SMB_ST_INVALID_NS);
    zm_case("Send, NSID 17", 1, 8'h79, 17, 0, 0, zsa(8'h01, 0), `SMB_ST_INVALID_NS);
    zm_case("Receive, namespace not valid", 1, 8'h7A, 3, 0, 0, 0, `SMB_ST_INVALID_NS);
    zm_case("Send, zoned before range", 1, 8'h79, 13, 64'd1 << 40, 0, zsa(8'hFF, 0),
            `SMB_ST_INVALID_OPCODE);

    $display("[%0d]   Zone Send Actions and Select All", cycle);
    foreach (good[k]) begin
      zm_case($sformatf("Send ZSA %h", good[k]), 1, 8'h79, 1, 512, 0, zsa(good[k], 0),
              `SMB_ST_SUCCESS);
      zm_case($sformatf("Send ZSA %h, Select All off the zone start", good[k]), 1, 8'h79, 1, 5,
              0, zsa(good[k], 1), `SMB_ST_SUCCESS);
    end
    foreach (bad[k]) begin
      zm_case($sformatf("Send ZSA %h", bad[k]), 1, 8'h79, 1, 256, 0, zsa(bad[k], 0),
              `SMB_ST_INVALID_FIELD);
      zm_case($sformatf("Send ZSA %h, Select All", bad[k]), 1, 8'h79, 1, 256, 0, zsa(bad[k], 1),
              `SMB_ST_INVALID_FIELD);
    end
    zm_case("Set extension", 1, 8'h79, 1, 256, 0, zsa(8'h10, 0), `SMB_ST_SUCCESS);
    zm_case("Set extension, Select All", 1, 8'h79, 1, 256, 0, zsa(8'h10, 1),
            `SMB_ST_INVALID_FIELD);
    zm_case("Set extension, ZDES 0", 1, 8'h79, 2, 16, 0, zsa(8'h10, 0), `SMB_ST_INVALID_FIELD);
    zm_case("Set extension, ZDES 255", 1, 8'h79, 4, 7, 0, zsa(8'h10, 0), `SMB_ST_SUCCESS, 0,
            2'b00, 64'h10_0100, 64'h20_0008);
    zm_case("Set extension, ZDES 1", 1, 8'h79, 6, 0, 0, zsa(8'h10, 0), `SMB_ST_SUCCESS);
    zm_case("Send, high CDW13 bits kept", 1, 8'h79, 1, 768, 32'hFFFF_FFFF,
            {8'hA5, 1'b0, 8'h04}, `SMB_ST_SUCCESS);

    $display("[%0d]   SLBA against the size and the zone start", cycle);
    zm_case("Send, SLBA at the size", 1, 8'h79, 1, size1, 0, zsa(8'h04, 0), `SMB_ST_LBA_RANGE);
    zm_case("Send, last zone", 1, 8'h79, 1, size1 - 256, 0, zsa(8'h04, 0), `SMB_ST_SUCCESS);
    zm_case("Send, SLBA 257", 1, 8'h79, 1, 257, 0, zsa(8'h04, 0), `SMB_ST_INVALID_FIELD);
    zm_case("Send, SLBA 255", 1, 8'h79, 1, 255, 0, zsa(8'h01, 0), `SMB_ST_INVALID_FIELD);
    zm_case("Send, range before zone start", 1, 8'h79, 1, size1 + 1, 0, zsa(8'h04, 0),
            `SMB_ST_LBA_RANGE);
    zm_case("Send, range before ZSA", 1, 8'h79, 1, size1, 0, zsa(8'h00, 0), `SMB_ST_LBA_RANGE);
    zm_case("Send, Select All past the size", 1, 8'h79, 1, size1 + 1, 0, zsa(8'h04, 1),
            `SMB_ST_SUCCESS);
    zm_case("Send, Select All at 2^64-1", 1, 8'h79, 1, 64'hFFFF_FFFF_FFFF_FFFF, 0,
            zsa(8'h02, 1), `SMB_ST_SUCCESS);
    zm_case("Send, one-LBA zones, last LBA", 1, 8'h79, 4, 999, 0, zsa(8'h03, 0),
            `SMB_ST_SUCCESS);
    zm_case("Send, one-LBA zones, at the size", 1, 8'h79, 4, 1000, 0, zsa(8'h03, 0),
            `SMB_ST_LBA_RANGE);
    zm_case("Send, ZSZE 63 at 2^62", 1, 8'h79, 6, 64'd1 << 62, 0, zsa(8'h04, 0),
            `SMB_ST_INVALID_FIELD);
    zm_case("Send, ZSZE 63 at 2^63", 1, 8'h79, 6, 64'd1 << 63, 0, zsa(8'h04, 0),
            `SMB_ST_SUCCESS);
    zm_case("Receive, SLBA off a zone start", 1, 8'h7A, 1, size1 - 1, 0, 0, `SMB_ST_SUCCESS);
    zm_case("Receive, SLBA at the size", 1, 8'h7A, 1, size1, 0, 0, `SMB_ST_LBA_RANGE);
    zm_case("Receive, bit 8 set at the size", 1, 8'h7A, 1, size1, 0, 17'h100,
            `SMB_ST_LBA_RANGE);
    zm_case("Receive, range before MDTS", 1, 8'h7A, 1, size1, 32'hFFFF_FFFF, 0,
            `SMB_ST_LBA_RANGE);

    $display("[%0d]   Zone Receive Actions and NUMD", cycle);
    zm_case("Report Zones", 1, 8'h7A, 1, 0, 0, 0, `SMB_ST_SUCCESS);
    zm_case("Extended Report Zones", 1, 8'h7A, 1, 0, 15, 17'h1_0001, `SMB_ST_SUCCESS);
    zm_case("Extended Report Zones, ZDES 0", 1, 8'h7A, 2, 0, 15, 17'h1, `SMB_ST_INVALID_FIELD);
    zm_case("Extended Report Zones, ZDES 255", 1, 8'h7A, 4, 7, 16, 17'h1, `SMB_ST_SUCCESS);
    zm_case("ZRA 02h", 1, 8'h7A, 1, 0, 0, 17'h2, `SMB_ST_INVALID_FIELD);
    zm_case("ZRA FFh", 1, 8'h7A, 1, 0, 0, 17'hFF, `SMB_ST_INVALID_FIELD);
    zm_case("Reporting options kept", 1, 8'h7A, 1, 0, 17, 17'h1_FE00, `SMB_ST_SUCCESS);
    zm_case("NUMD 1 dword below MDTS", 1, 8'h7A, 1, 0, 32766, 0, `SMB_ST_SUCCESS, 0, 2'b00,
            64'h10_0000, 64'h20_0008);
    zm_case("NUMD at MDTS", 1, 8'h7A, 1, 0, 32767, 0, `SMB_ST_SUCCESS, 0, 2'b00, 64'h10_0000,
            64'h20_0008);
    zm_case("NUMD past MDTS", 1, 8'h7A, 1, 0, 32768, 0, `SMB_ST_INVALID_FIELD);
    zm_case("NUMD 10000h", 1, 8'h7A, 1, 0, 32'h1_0000, 0, `SMB_ST_INVALID_FIELD);
    zm_case("NUMD 80000000h", 1, 8'h7A, 1, 0, 32'h8000_0000, 0, `SMB_ST_INVALID_FIELD);
    zm_case("NUMD FFFFFFFFh", 1, 8'h7A, 1, 0, 32'hFFFF_FFFF, 0, `SMB_ST_INVALID_FIELD);

    $display("[%0d]   PSDT, pointers, MPTR and PI", cycle);
    zm_case("Send, PSDT 11b", 1, 8'h79, 1, 256, 0, zsa(8'h01, 0), `SMB_ST_INVALID_FIELD, 0,
            2'b11);
    zm_case("Receive, PSDT 11b", 1, 8'h7A, 1, 0, 0, 0, `SMB_ST_INVALID_FIELD, 0, 2'b11);
    zm_case("Receive, MDTS before PRP1", 1, 8'h7A, 1, 0, 32'hFFFF_FFFF, 0,
            `SMB_ST_INVALID_FIELD, 0, 2'b00, 64'h10_0002);
    zm_case("Receive, PRP1 bits 1:0", 1, 8'h7A, 1, 0, 0, 0, `SMB_ST_PRP_OFFSET, 0, 2'b00,
            64'h10_0002);
    zm_case("Receive, one dword to the page end", 1, 8'h7A, 1, 0, 0, 0, `SMB_ST_SUCCESS, 0,
            2'b00, 64'h10_0FFC, 64'h3);
    zm_case("Receive, two dwords across the page", 1, 8'h7A, 1, 0, 1, 0, `SMB_ST_PRP_OFFSET,
            0, 2'b00, 64'h10_0FFC, 64'h20_0004);
    zm_case("Receive, one page", 1, 8'h7A, 1, 0, 1023, 0, `SMB_ST_SUCCESS, 0, 2'b00,
            64'h10_0000, 64'h3);
    zm_case("Receive, PRP2 page offset", 1, 8'h7A, 1, 0, 1024, 0, `SMB_ST_PRP_OFFSET, 0, 2'b00,
            64'h10_0000, 64'h20_0008);
    zm_case("Receive, PRP2 page", 1, 8'h7A, 1, 0, 1024, 0, `SMB_ST_SUCCESS, 0, 2'b00,
            64'h10_0000, 64'h20_1000);
    zm_case("Receive, PRP list", 1, 8'h7A, 1, 0, 2047, 0, `SMB_ST_SUCCESS, 0, 2'b00,
            64'h10_0004, 64'h20_0004);
    zm_case("Receive, PRP list bits 1:0", 1, 8'h7A, 1, 0, 2047, 0, `SMB_ST_PRP_OFFSET, 0,
            2'b00, 64'h10_0004, 64'h20_0006);
    zm_case("Receive, SGL ignores PRP1", 1, 8'h7A, 1, 0, 3, 0, `SMB_ST_SUCCESS, 0, 2'b01,
            64'h10_0003, 64'h5);
    zm_case("Send, Close ignores PRP1", 1, 8'h79, 1, 256, 0, zsa(8'h02, 0), `SMB_ST_SUCCESS, 0,
            2'b00, 64'h10_0003, 64'h20_0007);
    zm_case("Send, Reset ignores PRP2", 1, 8'h79, 4, 3, 0, zsa(8'h04, 0), `SMB_ST_SUCCESS, 0,
            2'b00, 64'h10_0FFC, 64'h20_0003);
    zm_case("Set extension, PRP1 bits 1:0", 1, 8'h79, 1, 256, 0, zsa(8'h10, 0),
            `SMB_ST_PRP_OFFSET, 0, 2'b00, 64'h10_0001);
    zm_case("Set extension, 64 bytes to the page end", 1, 8'h79, 6, 0, 0, zsa(8'h10, 0),
            `SMB_ST_SUCCESS, 0, 2'b00, 64'h10_0FC0, 64'h3);
    zm_case("Set extension, 64 bytes across the page", 1, 8'h79, 6, 0, 0, zsa(8'h10, 0),
            `SMB_ST_PRP_OFFSET, 0, 2'b00, 64'h10_0FC4, 64'h20_0004);
    zm_case("Set extension, PRP list bits 1:0", 1, 8'h79, 4, 7, 0, zsa(8'h10, 0),
            `SMB_ST_PRP_OFFSET, 0, 2'b00, 64'h10_0100, 64'h20_0002);
    zm_case("Send, no MPTR or PI check", 1, 8'h79, 2, 32, 32'h1D00_0000, zsa(8'h03, 0),
            `SMB_ST_SUCCESS, 0, 2'b00, 64'h10_0000, 64'h20_0000, 64'h3);
    zm_case("Receive, no MPTR or PI check", 1, 8'h7A, 2, 5, 32'h3, 0, `SMB_ST_SUCCESS,
            0, 2'b10, 64'h10_0000, 64'h20_0000, 64'h5);
    zoned_set <= 1'b0;
    drain(20000);
    err_pct = err0;
    normal_traffic();
    finish_case("zm_admission", e0);
  endtask

  // Wait until the descriptor of an admitted command has been taken
  function automatic bit has_tag(input int cid);
    return cmds.exists(cid) && cmds[cid].kind >= 0 && cmds[cid].tag >= 0;
  endfunction

  task automatic wait_tag(input int cid);
    int waited = 0;
    while (!has_tag(cid) && waited < 5000) begin
      @(tick);
      waited++;
    end
    if (!has_tag(cid)) fail($sformatf("cid %0d has no tag", cid));
  endtask

  // The placement rule for Sends: an Abort that marks a Send before its back-end completion
  // is answered at that completion, not found after a success and found after an error,
  // and a placed Send keeps its success through an Abort, a timeout and SQ deletion. The
  // extension waits for its data-done as a Zone Append does.
  task automatic test_zm_placed();
    int e0 = errors;
    int err0 = err_pct;
    int ign0 = za_tmo_ignored;
    int lead[4] = '{1, 2, 5, 10};
    bit [16:0] act[4] = '{17'h02, 17'h04, 17'h10, 17'h03};
    int c[4];
    int bad[2];
    int fill[4];
    int p[4];
    int waited;
    $display("[%0d] test: placement of Zone Management Sends", cycle);
    quiet_traffic();
    err_pct = 0;
    zoned_set <= 1'b1;
    zasl <= '0;
    be_hold = 1'b1;

    $display("[%0d]   Abort before a successful completion", cycle);
    for (int k = 0; k < 4; k++) begin
      c[k] = new_cid();
      io_send(28, zm_sqe(8'h79, 1, 256 * (k + 1), $urandom, act[k], c[k]));
      wait_tag(c[k]);
      if (act[k] == 17'h10) wait_data_done(c[k]);
      @(tick);
      za_abort_before(c[k], lead[k], {$urandom, $urandom});
      if (abort_last_found)
        fail($sformatf("Abort %0d cycles before a Send's success found", lead[k]));
      wait_cpl(c[k]);
      expect_seen($sformatf("Send %h, Abort %0d cycles before", act[k], lead[k]), c[k],
                  `SMB_ST_SUCCESS, 64'd0);
    end

    $display("[%0d]   Abort before a completion with an error", cycle);
    for (int k = 0; k < 2; k++) begin
      bad[k] = new_cid();
      za_bec_status[bad[k]] = ZONE_IS_FULL;
      io_send(28, zm_sqe(8'h79, 1, 4096 + 256 * k, 0, (k == 0) ? 17'h01 : 17'h10, bad[k]));
      wait_tag(bad[k]);
      if (k == 1) wait_data_done(bad[k]);
      @(tick);
      za_abort_before(bad[k], 3, {$urandom, $urandom});
      if (!abort_last_found) fail("Abort before a Send's failed completion not found");
      wait_cpl(bad[k]);
      expect_seen("Send, Abort before an error", bad[k], `SMB_ST_ABORT_REQUESTED, 64'd0);
    end

    $display("[%0d]   Abort, timeout and SQ deletion after the placement", cycle);
    be_hold  = 1'b0;
    cpl_hold = 1'b1;
    fill_output_fifo(fill);
    be_hold = 1'b1;
    for (int k = 0; k < 4; k++) begin
      p[k] = new_cid();
      io_send(27, zm_sqe(8'h79, 1, 8192 + 256 * k, 0, act[k], p[k]));
      wait_tag(p[k]);
      if (act[k] == 17'h10) wait_data_done(p[k]);
      release_bec(p[k], {$urandom, $urandom});
    end
    waited = 0;
    while (!(cmds[p[0]].placed && cmds[p[1]].placed && cmds[p[2]].placed && cmds[p[3]].placed)
           && waited < 1000) begin
      @(tick);
      waited++;
    end
    if (!(cmds[p[0]].placed && cmds[p[1]].placed && cmds[p[2]].placed && cmds[p[3]].placed))
      fail("a Send was not placed");
    repeat (4) @(tick);
    send_abort(27, p[0]);
    wait_answer();
    if (abort_last_found) fail("the Abort of a placed Send was found");
    send_abort(27, p[2]);
    wait_answer();
    if (abort_last_found) fail("the Abort of a placed extension was found");
    tmo_force_q.push_back(cmds[p[1]].tag);
    while (tmo_force_q.size() > 0) @(tick);
    repeat (6) @(tick);
    if (za_tmo_ignored != ign0 + 1) fail("the timeout of the placed Send was not sent");
    sq_deleting[27] <= 1'b1;
    repeat (2) @(tick);
    cpl_hold = 1'b0;
    for (int k = 0; k < 4; k++) wait_cpl(p[k]);
    for (int k = 0; k < 4; k++) wait_cpl(fill[k]);
    sq_deleting[27] <= 1'b0;
    for (int k = 0; k < 4; k++)
      expect_seen($sformatf("placed Send %h, SQ deleted", act[k]), p[k], `SMB_ST_SUCCESS, 64'd0);

    be_hold = 1'b0;
    drain(20000);
    za_bec_status.delete();
    zoned_set <= 1'b0;
    err_pct = err0;
    normal_traffic();
    finish_case("zm_placed", e0);
  endtask

  // Zone Management among Zone Appends and other commands, with aborts and timeouts
  task automatic test_zm_random();
    int e0 = errors;
    int placed0 = zm_placed;
    $display("[%0d] test: random traffic with Zone Management", cycle);
    zoned_set <= 1'b1;
    repeat (2) @(tick);
    za_pct = 30;
    zm_pct = 50;
    abort_check = 1'b1;
    abort_live_pct = 70;
    run_traffic(1500, 60000);
    abort_check = 1'b0;
    wait_answer();
    tmo_pct = 2;
    run_traffic(1500, 60000);
    tmo_pct = 0;
    za_pct = 0;
    zm_pct = 0;
    zoned_set <= 1'b0;
    $display("[%0d]   %0d Sends placed without data", cycle, zm_placed - placed0);
    if (zm_placed == placed0) fail("no Send was placed");
    finish_case("zm_random", e0);
  endtask


  // A Copy with pointers that pass and no PI field set. Namespace 1 limits it to four
  // ranges, and the others take 256.
  function automatic bit [511:0] copy_sqe(input int nsid, input int nr, input int format,
                                          input int cid);
    bit [511:0] s;
    s = '0;
    s[7:0]     = 8'h19;
    s[31:16]   = cid[15:0];
    s[63:32]   = nsid;
    s[191:128] = 64'h0000_0000_1234_5003;
    s[255:192] = 64'h0000_0000_0010_0000;
    s[319:256] = 64'h0000_0000_0020_0000;
    s[383:320] = 64'h0000_0000_0000_0040;
    s[391:384] = nr[7:0];
    s[395:392] = format[3:0];
    s[414]     = 1'b1;
    s[495:480] = 16'hBEEF;
    s[511:496] = 16'h0FF0;
    return s;
  endfunction

  task automatic load_copy_table();
    copy_table <= '0;
    for (int k = 0; k < `SMB_NNS; k++) begin
      copy_table[k*`SMB_CPT_W+16+:8] <= (k == 0) ? 8'd3 : (k == 12) ? 8'd0 : 8'd255;
      copy_table[k*`SMB_CPT_W+:16]   <= 16'($urandom);
      copy_table[k*`SMB_CPT_W+24+:9] <= 9'($urandom);
    end
  endtask

  // One admission case of Copy, the status written from the specification. A Copy that
  // passes must reach smb_copy, and one that fails must not.
  task automatic copy_case(input string name, input bit [2:0] ctrl, input bit [511:0] sqe,
                           input bit [10:0] want);
    int cid;
    copy_ctrl <= ctrl;
    repeat (2) @(tick);
    cid = int'(sqe[31:16]);
    copy_cpe_status[cid] = `SMB_ST_SUCCESS;
    io_send(5, sqe);
    wait_cpl(cid);
    if (seen_status.exists(cid) && seen_status[cid] != want)
      fail($sformatf("%s: status %h, expected %h", name, seen_status[cid], want));
    if (want == 0 && !copy_seen.exists(cid)) fail($sformatf("%s: not given to smb_copy", name));
    if (want != 0 && copy_seen.exists(cid)) fail($sformatf("%s: given to smb_copy", name));
  endtask

  // Admission of Copy: each status, and each check against the one that follows it.
  // Namespace 1 has no PI, 2 PI type 1 with 16b Guard and no storage tag, 4 is 1,000 LBAs,
  // 6 type 3, 7 type 1 with 32b Guard, 8 type 1 with 64b Guard, 9 type 1 with an 8-bit
  // storage tag, 10 type 2 with 32b Guard and 13 has plain metadata.
  task automatic test_copy_admission();
    int e0 = errors;
    int err0 = err_pct;
    bit [511:0] s;
    $display("[%0d] test: Copy admission", cycle);
    quiet_traffic();
    err_pct = 0;
    seen_status.delete();
    load_copy_table();
    s = copy_sqe(1, 0, 0, new_cid());
    copy_case("Copy disabled", 3'b110, s, `SMB_ST_INVALID_OPCODE);
    s = copy_sqe(1, 0, 0, new_cid());
    s[9:8] = 2'd1;
    copy_case("opcode before FUSE", 3'b000, s, `SMB_ST_INVALID_OPCODE);
    s = copy_sqe(0, 0, 0, new_cid());
    s[9:8] = 2'd2;
    copy_case("FUSE before NSID", 3'b111, s, `SMB_ST_INVALID_FIELD);
    copy_case("NSID 0", 3'b111, copy_sqe(0, 0, 0, new_cid()), `SMB_ST_INVALID_NS);
    copy_case("NSID 17", 3'b111, copy_sqe(17, 0, 0, new_cid()), `SMB_ST_INVALID_NS);
    copy_case("namespace not valid", 3'b111, copy_sqe(3, 0, 0, new_cid()), `SMB_ST_INVALID_NS);
    copy_case("NSID before format", 3'b001, copy_sqe(16, 0, 7, new_cid()), `SMB_ST_INVALID_NS);
    copy_case("format 0 not enabled", 3'b101, copy_sqe(1, 0, 0, new_cid()), `SMB_ST_INVALID_FIELD);
    copy_case("format 0 enabled", 3'b011, copy_sqe(1, 0, 0, new_cid()), `SMB_ST_SUCCESS);
    copy_case("format 1 not enabled", 3'b011, copy_sqe(7, 0, 1, new_cid()), `SMB_ST_INVALID_FIELD);
    copy_case("format 1 enabled", 3'b101, copy_sqe(7, 0, 1, new_cid()), `SMB_ST_SUCCESS);
    copy_case("format 2", 3'b111, copy_sqe(1, 0, 2, new_cid()), `SMB_ST_INVALID_FIELD);
    copy_case("format 15", 3'b111, copy_sqe(7, 0, 15, new_cid()), `SMB_ST_INVALID_FIELD);
    copy_case("format 1 without PI", 3'b111, copy_sqe(1, 0, 1, new_cid()), `SMB_ST_INVALID_FIELD);
    copy_case("format 1 on 16b Guard", 3'b111, copy_sqe(2, 0, 1, new_cid()),
              `SMB_ST_INVALID_FIELD);
    copy_case("format 0 on 32b Guard", 3'b111, copy_sqe(7, 0, 0, new_cid()),
              `SMB_ST_INVALID_FIELD);
    copy_case("format 0 on 64b Guard", 3'b111, copy_sqe(8, 0, 0, new_cid()),
              `SMB_ST_INVALID_FIELD);
    copy_case("format 0 on 16b Guard", 3'b111, copy_sqe(2, 0, 0, new_cid()), `SMB_ST_SUCCESS);
    copy_case("format 0 on type 3", 3'b111, copy_sqe(6, 0, 0, new_cid()), `SMB_ST_SUCCESS);
    copy_case("format 1 on 64b Guard", 3'b111, copy_sqe(8, 0, 1, new_cid()), `SMB_ST_SUCCESS);
    copy_case("format 1 on type 2", 3'b111, copy_sqe(10, 0, 1, new_cid()), `SMB_ST_SUCCESS);
    copy_case("format before NR", 3'b111, copy_sqe(1, 200, 1, new_cid()), `SMB_ST_INVALID_FIELD);
    s = copy_sqe(1, 200, 0, new_cid());
    s[15:14] = 2'b11;
    copy_case("PSDT 11b before NR", 3'b111, s, `SMB_ST_INVALID_FIELD);
    copy_case("NR above MSRC", 3'b111, copy_sqe(1, 4, 0, new_cid()), `SMB_ST_CMD_SIZE_LIMIT);
    copy_case("NR at MSRC", 3'b111, copy_sqe(1, 3, 0, new_cid()), `SMB_ST_SUCCESS);
    copy_case("MSRC 0", 3'b111, copy_sqe(13, 1, 0, new_cid()), `SMB_ST_CMD_SIZE_LIMIT);
    copy_case("NR 0 at MSRC 0", 3'b111, copy_sqe(13, 0, 0, new_cid()), `SMB_ST_SUCCESS);
    s = copy_sqe(1, 4, 0, new_cid());
    s[193:192] = 2'd1;
    copy_case("NR before PRP", 3'b111, s, `SMB_ST_CMD_SIZE_LIMIT);
    s = copy_sqe(1, 0, 0, new_cid());
    s[193:192] = 2'd2;
    copy_case("PRP1 offset", 3'b111, s, `SMB_ST_PRP_OFFSET);
    s = copy_sqe(1, 0, 0, new_cid());
    s[255:192] = 64'h0010_0FE4;
    copy_case("PRP1 dword offset", 3'b111, s, `SMB_ST_SUCCESS);
    s = copy_sqe(2, 127, 0, new_cid());
    s[319:256] = 64'h0020_0010;
    copy_case("4 KiB of entries in one page", 3'b111, s, `SMB_ST_SUCCESS);
    s[31:16] = 16'(new_cid());
    s[255:192] = 64'h0010_0800;
    copy_case("PRP2 page offset", 3'b111, s, `SMB_ST_PRP_OFFSET);
    s = copy_sqe(7, 102, 1, new_cid());
    s[319:256] = 64'h0020_0008;
    copy_case("format 1 crosses a page", 3'b111, s, `SMB_ST_PRP_OFFSET);
    s = copy_sqe(7, 101, 1, new_cid());
    s[319:256] = 64'h0020_0008;
    copy_case("format 1 within a page", 3'b111, s, `SMB_ST_SUCCESS);
    s = copy_sqe(7, 255, 1, new_cid());
    s[319:256] = 64'h0020_0002;
    copy_case("PRP2 list offset", 3'b111, s, `SMB_ST_PRP_OFFSET);
    s[31:16] = 16'(new_cid());
    s[319:256] = 64'h0020_0004;
    copy_case("256 ranges of format 1", 3'b111, s, `SMB_ST_SUCCESS);
    s = copy_sqe(2, 0, 0, new_cid());
    s[15:14]   = 2'b01;
    s[193:192] = 2'd3;
    copy_case("SGL skips PRP checks", 3'b111, s, `SMB_ST_SUCCESS);
    copy_case("no MPTR check", 3'b111, copy_sqe(13, 0, 0, new_cid()), `SMB_ST_SUCCESS);
    s = copy_sqe(4, 0, 0, new_cid());
    s[383:320] = 64'd5000;
    copy_case("no LBA range check", 3'b111, s, `SMB_ST_SUCCESS);
    s = copy_sqe(2, 0, 0, new_cid());
    s[193:192] = 2'd1;
    s[399]     = 1'b1;
    copy_case("PRP before PRACT", 3'b111, s, `SMB_ST_PRP_OFFSET);
    s = copy_sqe(2, 0, 0, new_cid());
    s[399] = 1'b1;
    s[408] = 1'b1;
    copy_case("PRACT of PRINFOR only, before STCR", 3'b111, s, `SMB_ST_INVALID_FIELD);
    s = copy_sqe(2, 0, 0, new_cid());
    s[413] = 1'b1;
    copy_case("PRACT of PRINFOW only", 3'b111, s, `SMB_ST_INVALID_FIELD);
    s = copy_sqe(2, 0, 0, new_cid());
    s[399]     = 1'b1;
    s[413:410] = 4'b1110;
    s[398:396] = 3'b111;
    copy_case("PRACT in both", 3'b111, s, `SMB_ST_SUCCESS);
    s = copy_sqe(2, 0, 0, new_cid());
    s[408] = 1'b1;
    copy_case("STCR with STS 0", 3'b111, s, `SMB_ST_INVALID_PI);
    s = copy_sqe(2, 0, 0, new_cid());
    s[409] = 1'b1;
    copy_case("STCW with STS 0", 3'b111, s, `SMB_ST_INVALID_PI);
    s = copy_sqe(2, 0, 0, new_cid());
    s[410]     = 1'b1;
    s[479:448] = 32'h41;
    copy_case("ILBRT off SDLBA", 3'b111, s, `SMB_ST_INVALID_PI);
    s[31:16]   = 16'(new_cid());
    s[479:448] = 32'h40;
    copy_case("ILBRT at SDLBA", 3'b111, s, `SMB_ST_SUCCESS);
    s = copy_sqe(2, 0, 0, new_cid());
    s[396]     = 1'b1;
    s[479:448] = 32'h41;
    copy_case("PRINFOR leaves ILBRT alone", 3'b111, s, `SMB_ST_SUCCESS);
    s = copy_sqe(9, 0, 0, new_cid());
    s[409:408] = 2'b11;
    s[410]     = 1'b1;
    s[479:448] = 32'h5A00_0040;
    copy_case("storage tag of 8 bits", 3'b111, s, `SMB_ST_SUCCESS);
    s[31:16]   = 16'(new_cid());
    s[479:448] = 32'h5A01_0040;
    copy_case("reference tag of 24 bits", 3'b111, s, `SMB_ST_INVALID_PI);
    s = copy_sqe(6, 0, 0, new_cid());
    s[410]     = 1'b1;
    s[479:448] = 32'h41;
    copy_case("type 3 has no ILBRT check", 3'b111, s, `SMB_ST_SUCCESS);
    s[31:16] = 16'(new_cid());
    s[409]   = 1'b1;
    copy_case("type 3 STCW", 3'b111, s, `SMB_ST_INVALID_PI);
    s = copy_sqe(10, 0, 1, new_cid());
    s[410]     = 1'b1;
    s[479:448] = 32'h41;
    copy_case("type 2 has no ILBRT check", 3'b111, s, `SMB_ST_SUCCESS);
    s = copy_sqe(7, 0, 1, new_cid());
    s[410] = 1'b1;
    s      = put_srt(s, ns[6], srt_matching(s, ns[6]));
    copy_case("32b Guard ILBRT at SDLBA", 3'b111, s, `SMB_ST_SUCCESS);
    s[31:16] = 16'(new_cid());
    s[127:96] = 32'h1;
    copy_case("32b Guard ILBRT off in CDW3", 3'b111, s, `SMB_ST_INVALID_PI);
    s = copy_sqe(8, 0, 1, new_cid());
    s[409] = 1'b1;
    copy_case("64b Guard STCW with STS 0", 3'b111, s, `SMB_ST_INVALID_PI);
    s = copy_sqe(1, 0, 0, new_cid());
    s[399]     = 1'b1;
    s[410:408] = 3'b111;
    s[479:448] = 32'h41;
    copy_case("no PI ignores PI fields", 3'b111, s, `SMB_ST_SUCCESS);
    copy_ctrl <= '0;
    drain(20000);
    err_pct = err0;
    normal_traffic();
    finish_case("copy_admission", e0);
  endtask

  // Let a held Copy complete once its back-end completions are in
  task automatic release_cpe(input int cid);
    int found = 0;
    foreach (evq[EV_CPE][k]) if (evq[EV_CPE][k].tag == cmds[cid].tag) found++;
    if (found != 1) fail($sformatf("cid %0d has %0d held Copy completions", cid, found));
    copy_cpe_held.delete(cid);
    copy_cpe_go(cid);
  endtask

  task automatic wait_copy_taken(input int cid);
    int waited = 0;
    while (!copy_seen.exists(cid) && waited < 2000) begin
      @(tick);
      waited++;
    end
    if (!copy_seen.exists(cid)) fail($sformatf("Copy cid %0d never taken", cid));
  endtask

  // Wait until the Copy at the head of the queue is on offer
  task automatic wait_copy_offer();
    int waited = 0;
    while (!cpq_valid && waited < 2000) begin
      @(tick);
      waited++;
    end
    if (!cpq_valid) fail("no Copy on offer");
  endtask

  task automatic copy_send(input int qid, input int cid, input bit [10:0] cpe, input bit held);
    copy_cpe_status[cid] = cpe;
    if (held) copy_cpe_held[cid] = 1'b1;
    io_send(qid, copy_sqe(2, 0, 0, cid));
  endtask

  // The join of a Copy: its own event decides, back-end completions do not count, and the
  // stops take their usual precedence, in and out of the queue
  task automatic test_copy_join();
    int e0 = errors;
    int c[12];
    int tag;
    int waited;
    $display("[%0d] test: Copy completions and stops", cycle);
    quiet_traffic();
    seen_status.delete();
    load_copy_table();
    copy_ctrl <= 3'b111;
    repeat (2) @(tick);
    for (int k = 0; k < 12; k++) c[k] = new_cid();

    // Own status, whatever the back end reported
    copy_send(5, c[0], `SMB_ST_SUCCESS, 1'b0);
    copy_send(5, c[1], `SMB_ST_READ_ERROR, 1'b0);
    copy_send(5, c[2], `SMB_ST_GUARD_ERROR, 1'b0);
    for (int k = 0; k < 3; k++) wait_cpl(c[k]);
    expect_seen("Copy success", c[0], `SMB_ST_SUCCESS, 64'd0);
    expect_seen("Copy error", c[1], `SMB_ST_READ_ERROR, 64'd0);
    expect_seen("Copy guard error", c[2], `SMB_ST_GUARD_ERROR, 64'd0);

    // Stops after smb_copy took the Copy: Abort, timeout without and with an error
    copy_send(7, c[3], `SMB_ST_READ_ERROR, 1'b1);
    copy_send(7, c[4], `SMB_ST_SUCCESS, 1'b1);
    copy_send(7, c[5], `SMB_ST_WRITE_FAULT, 1'b1);
    for (int k = 3; k < 6; k++) wait_copy_taken(c[k]);
    repeat (2 * max_delay + 4) @(tick);
    if (seen_status.exists(c[3]) || seen_status.exists(c[4]) || seen_status.exists(c[5]))
      fail("a Copy completed before its own event");
    @(tick);
    send_abort(7, c[3]);
    wait_answer();
    if (!abort_last_found) fail("a Copy held by smb_copy was not found");
    halt_read_directed(cmds[c[4]].tag);
    halt_read_directed(cmds[c[5]].tag);
    repeat (8) @(tick);
    for (int k = 3; k < 6; k++) release_cpe(c[k]);
    for (int k = 3; k < 6; k++) wait_cpl(c[k]);
    expect_seen("Abort after the take", c[3], `SMB_ST_ABORT_REQUESTED, 64'd0);
    expect_seen("timeout after the take", c[4], `SMB_ST_INTERNAL_ERROR, 64'd0);
    expect_seen("timeout and an error", c[5], `SMB_ST_WRITE_FAULT, 64'd0);

    // SQ deletion after the take
    copy_send(11, c[6], `SMB_ST_SUCCESS, 1'b1);
    wait_copy_taken(c[6]);
    @(tick);
    cmds[c[6]].exp_delete = 1'b1;
    sq_deleting[11] <= 1'b1;
    repeat (4) @(tick);
    release_cpe(c[6]);
    wait_cpl(c[6]);
    expect_seen("SQ deletion after the take", c[6], `SMB_ST_ABORT_SQ_DELETE, 64'd0);
    sq_deleting[11] <= 1'b0;

    // Stops while queued: smb_copy holds off, three Copies wait, the middle one is aborted
    // and the head times out while on offer. A Copy of a deleting SQ behind the last one
    // completes once the queue moves on.
    copy_hold = 1'b1;
    copy_send(9, c[7], `SMB_ST_SUCCESS, 1'b0);
    copy_send(9, c[8], `SMB_ST_SUCCESS, 1'b0);
    copy_send(9, c[9], `SMB_ST_SUCCESS, 1'b0);
    wait_copy_offer();
    waited = 0;
    while (direct_q.size() > 0 || send_q.size() > 0 || exp_copy_q.size() < 3) @(tick);
    repeat (8) @(tick);
    @(tick);
    send_abort(9, c[8]);
    wait_answer();
    if (!abort_last_found) fail("a queued Copy was not found");
    // The head is the first Copy, whose tag the bench learns from the offer
    tag = cpq_xfer[9:0];
    if (exp_copy_q[0] != c[7]) fail("the first queued Copy is not at the head");
    claim_tag(tag, c[7]);
    halt_read_directed(tag);
    repeat (4) @(tick);
    if (cpq_valid && cpq_xfer[9:0] == tag) fail("a timed-out Copy is still on offer");
    wait_cpl(c[7]);
    wait_cpl(c[8]);
    expect_seen("timeout on offer", c[7], `SMB_ST_INTERNAL_ERROR, 64'd0);
    expect_seen("Abort while queued", c[8], `SMB_ST_ABORT_REQUESTED, 64'd0);
    if (copy_seen.exists(c[7]) || copy_seen.exists(c[8])) fail("a stopped Copy reached smb_copy");

    // SQ deletion while queued
    copy_send(12, c[10], `SMB_ST_SUCCESS, 1'b0);
    while (direct_q.size() > 0 || send_q.size() > 0 || exp_copy_q.size() < 2) @(tick);
    @(tick);
    sq_deleting[12] <= 1'b1;
    cmds[c[10]].exp_delete = 1'b1;
    stop_queued_copy(c[10]);
    repeat (20) @(tick);
    if (seen_status.exists(c[10])) fail("a queued Copy passed the one on offer");
    copy_hold = 1'b0;
    wait_cpl(c[9]);
    wait_cpl(c[10]);
    expect_seen("Copy behind stopped ones", c[9], `SMB_ST_SUCCESS, 64'd0);
    expect_seen("SQ deletion while queued", c[10], `SMB_ST_ABORT_SQ_DELETE, 64'd0);
    if (copy_seen.exists(c[10])) fail("a Copy of a deleted SQ reached smb_copy");
    sq_deleting[12] <= 1'b0;
    copy_send(12, c[11], `SMB_ST_SUCCESS, 1'b0);
    wait_cpl(c[11]);
    expect_seen("Copy after the deletion", c[11], `SMB_ST_SUCCESS, 64'd0);
    $display("[%0d]   %0d Copies taken, %0d stopped while queued, %0d back-end events ignored",
             cycle, copies_taken, copies_skipped, copy_bec_ignored);
    copy_ctrl <= '0;
    drain(20000);
    normal_traffic();
    finish_case("copy_join", e0);
  endtask

  // Copies among the other commands, with Aborts and then with timeouts
  task automatic test_copy_random();
    int e0 = errors;
    int taken0 = copies_taken;
    int skipped0 = copies_skipped;
    $display("[%0d] test: Copies in traffic", cycle);
    load_copy_table();
    copy_ctrl <= 3'b111;
    repeat (2) @(tick);
    copy_pct = 30;
    abort_check = 1'b1;
    abort_live_pct = 70;
    run_traffic(1000, 60000);
    abort_check = 1'b0;
    wait_answer();
    tmo_pct = 2;
    run_traffic(1000, 60000);
    tmo_pct = 0;
    copy_pct = 0;
    copy_ctrl <= '0;
    $display("[%0d]   %0d Copies taken, %0d stopped while queued", cycle,
             copies_taken - taken0, copies_skipped - skipped0);
    if (copies_taken == taken0) fail("no Copy reached smb_copy");
    finish_case("copy_random", e0);
  endtask

  initial begin
    model_reset();
    for (int g = 0; g < GEN_KINDS; g++) gen_count[g] = 0;
    $display("tb_smb_ctag: start");
    load_ns_table();
    do_reset(1'b0);
    if ($test$plusargs("REVIEW")) begin
      test_mailbox_stop_cycles();
      $display("%0d passed, %0d failed", passed, failed);
      if (failed != 0 || errors != 0) $fatal(1, "tb_smb_ctag failed");
      $finish;
    end
    test_ns_format();
    test_each_kind();
    test_pi_admission();
    test_ns_validity();
    test_random(3000);
    test_full_pool();
    test_group_fairness();
    test_deep_queues();
    test_urgent_order();
    test_move_directions();
    test_reset_mid_traffic();
    test_quiesce();
    test_parity();
    test_abort_directed();
    test_abort_window();
    test_cid_overflow();
    test_sq_delete();
    test_abort_random();
    test_aer();
    test_timeout();
    test_za_admission();
    test_za_placed();
    test_za_abort_wait();
    test_za_random();
    test_zm_admission();
    test_zm_placed();
    test_zm_random();
    test_copy_admission();
    test_copy_join();
    test_copy_random();
    tmo_pct = 2;
    aer_pct = 30;
    test_random(3000);
    tmo_pct = 0;
    aer_pct = 0;
    test_reset_events();
    $display("stops: %0d timeouts, %0d stopped Reads kept off a context, %0d repeated",
             tmo_stops, tmo_skips, restops);
    $display("event requests: %0d CQ entries returned, %0d granted, %0d completed", aer_returns,
             aer_grants, aer_cpls);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0 || errors != 0) $fatal(1, "tb_smb_ctag failed");
    $finish;
  end

endmodule
