// Register unit testbench

`timescale 1ns / 1ps

`include "smb_defs.vh"

module tb_smb_regs;

  // Addresses, fields and expected values
  localparam logic [15:0] BAR_CAP_HI = 16'h0004;
  localparam logic [15:0] BAR_CC = 16'h0014;
  localparam logic [15:0] APB_NS_BASE = 16'h0400;
  localparam logic [15:0] APB_ZASL = 16'h051C;
  localparam logic [31:0] CAP_HI_EXPECTED = 32'h41 << 5;
  localparam logic [31:0] ZASL_MASK = 32'h0000_000F;
  localparam logic [31:0] ZONE_MASK = 32'h00FF_3F01;
  localparam logic [31:0] ZDES_MASK = 32'h00FF_0000;
  localparam int ZDES_SHIFT = 16;
  localparam logic [31:0] CC_EN = 32'h0000_0001;
  localparam logic [31:0] CC_CSS_MASK = 32'h0000_0070;
  localparam int CSS_SHIFT = 4;
  localparam int NNS = 16;
  localparam int ZASL_WRITES = 32;
  localparam int ZONE_WRITES = 96;
  localparam logic [15:0] APB_COPY_CTRL = 16'h0540;
  localparam logic [15:0] APB_COPY_BASE = 16'h0C00;
  localparam logic [31:0] COPY_CTRL_MASK = 32'h0000_0007;
  localparam logic [31:0] COPY_LIMITS_MASK = 32'h00FF_FFFF;
  localparam logic [31:0] NS_FMT_LBA4K = 32'h0000_0002;
  localparam int MCL_MAX = 256;
  localparam int MCL_MAX_4K = 32;
  localparam int COPY_WRITES = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // BAR0 and APB drive
  logic [        `SMB_SID_W-1:0] s_axi_awid = '0;
  logic [      `SMB_SADDR_W-1:0] s_axi_awaddr = '0;
  logic [        `SMB_LEN_W-1:0] s_axi_awlen = '0;
  logic [                   2:0] s_axi_awsize = 3'd2;
  logic [                   1:0] s_axi_awburst = 2'b01;
  logic                          s_axi_awvalid = 1'b0;
  logic                          s_axi_awready;
  logic [      `SMB_SDATA_W-1:0] s_axi_wdata = '0;
  logic [                   3:0] s_axi_wstrb = 4'hF;
  logic                          s_axi_wlast = 1'b1;
  logic                          s_axi_wvalid = 1'b0;
  logic                          s_axi_wready;
  logic                          s_axi_bvalid;
  logic                          s_axi_bready = 1'b0;
  logic [        `SMB_SID_W-1:0] s_axi_arid = '0;
  logic [      `SMB_SADDR_W-1:0] s_axi_araddr = '0;
  logic [        `SMB_LEN_W-1:0] s_axi_arlen = '0;
  logic [                   2:0] s_axi_arsize = 3'd2;
  logic [                   1:0] s_axi_arburst = 2'b01;
  logic                          s_axi_arvalid = 1'b0;
  logic                          s_axi_arready;
  logic [      `SMB_SDATA_W-1:0] s_axi_rdata;
  logic                          s_axi_rvalid;
  logic                          s_axi_rready = 1'b0;
  logic                          s_apb_psel = 1'b0;
  logic                          s_apb_penable = 1'b0;
  logic                          s_apb_pwrite = 1'b0;
  logic [      `SMB_PADDR_W-1:0] s_apb_paddr = '0;
  logic [      `SMB_PDATA_W-1:0] s_apb_pwdata = '0;
  logic [      `SMB_PDATA_W-1:0] s_apb_prdata;
  logic                          s_apb_pready;

  // Controller state and request handshakes
  logic                          csts_rdy = 1'b0;
  logic [                   1:0] csts_shst = `SMB_SHST_NORMAL;
  logic                          qsc_stop = 1'b0;
  logic                          qsc_clear = 1'b0;
  logic                          qop_ready = 1'b0;
  logic                          qop_done_valid = 1'b0;
  logic                          fwc_ready = 1'b0;
  logic [                   1:0] fwm_ready = 2'b00;
  logic                          abr_ready = 1'b0;
  logic                          abs_valid = 1'b0;
  logic                          qop_valid;
  logic                          fwm_valid;
  logic                          fwc_valid;
  logic                          abr_valid;

  // Observed outputs
  logic                          zoned_set;
  logic [`SMB_NNS*`SMB_NS_W-1:0] ns_table;
  logic [       `SMB_ZASL_W-1:0] zasl;
  logic [                   2:0] copy_ctrl;
  logic [`SMB_NNS*`SMB_CPT_W-1:0] copy_table;

  smb_regs dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axi_awid(s_axi_awid),
      .s_axi_awaddr(s_axi_awaddr),
      .s_axi_awlen(s_axi_awlen),
      .s_axi_awsize(s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata(s_axi_wdata),
      .s_axi_wstrb(s_axi_wstrb),
      .s_axi_wlast(s_axi_wlast),
      .s_axi_wvalid(s_axi_wvalid),
      .s_axi_wready(s_axi_wready),
      .s_axi_bid(),
      .s_axi_bresp(),
      .s_axi_bvalid(s_axi_bvalid),
      .s_axi_bready(s_axi_bready),
      .s_axi_arid(s_axi_arid),
      .s_axi_araddr(s_axi_araddr),
      .s_axi_arlen(s_axi_arlen),
      .s_axi_arsize(s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid(),
      .s_axi_rdata(s_axi_rdata),
      .s_axi_rresp(),
      .s_axi_rlast(),
      .s_axi_rvalid(s_axi_rvalid),
      .s_axi_rready(s_axi_rready),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(),
      .fw_irq(),
      .cc_en(),
      .cc_shn(),
      .cc_ams(),
      .zoned_set(zoned_set),
      .csts_rdy(csts_rdy),
      .csts_cfs('0),
      .csts_shst(csts_shst),
      .qsc_stop(qsc_stop),
      .qsc_clear(qsc_clear),
      .aqa_asqs(),
      .aqa_acqs(),
      .asq_base(),
      .acq_base(),
      .db_valid(),
      .db_cq(),
      .db_qid(),
      .db_value(),
      .qop_valid(qop_valid),
      .qop_ready(qop_ready),
      .qop_code(),
      .qop_qid(),
      .qop_base(),
      .qop_size(),
      .qop_cqid(),
      .qop_prio(),
      .qop_vector(),
      .qop_ien(),
      .qop_done_valid(qop_done_valid),
      .qop_done_status('0),
      .ns_table(ns_table),
      .data_base(),
      .meta_base(),
      .pace_depth(),
      .cmd_timeout(),
      .sweep_interval(),
      .zasl(zasl),
      .coal_threshold(),
      .coal_time(),
      .coal_disable(),
      .arb_burst(),
      .arb_lpw(),
      .arb_mpw(),
      .arb_hpw(),
      .copy_ctrl(copy_ctrl),
      .copy_table(copy_table),
      .mbx_valid('0),
      .mbx_tag('0),
      .mbx_sqe('0),
      .mbx_pop_valid(),
      .mbx_pop_tag(),
      .fwm_valid(fwm_valid),
      .fwm_ready(fwm_ready),
      .fwm_tag(),
      .fwm_dir(),
      .fwm_offset(),
      .fwm_len(),
      .fwm_buflen(),
      .mvd_valid('0),
      .mvd_tag('0),
      .mvd_status('0),
      .fwc_valid(fwc_valid),
      .fwc_ready(fwc_ready),
      .fwc_tag(),
      .fwc_status(),
      .fwc_dw0(),
      .abr_valid(abr_valid),
      .abr_ready(abr_ready),
      .abr_sqid(),
      .abr_cid(),
      .abs_valid(abs_valid),
      .abs_found('0),
      .elog_valid('0),
      .elog_ready(),
      .elog_data('0),
      .msix_rd_en('0),
      .msix_rd_vec('0),
      .msix_rd_addr(),
      .msix_rd_data(),
      .msix_mask(),
      .msix_pba(),
      .pba_set_valid('0),
      .pba_set_vec('0),
      .pba_clr_valid('0),
      .pba_clr_vec('0)
  );

  int passed = 0;
  int failed = 0;

  // Record one check
  task automatic check(input string what, input logic [63:0] seen, input logic [63:0] expected);
    if (seen === expected) begin
      passed++;
    end else begin
      failed++;
      $display("[%0t] ERROR %s: seen %0h, expected %0h", $time, what, seen, expected);
    end
  endtask

  // Run one APB transfer
  task automatic apb_write(input logic [15:0] addr, input logic [31:0] data);
    logic ready;
    @(negedge clk);
    s_apb_psel   = 1'b1;
    s_apb_pwrite = 1'b1;
    s_apb_paddr  = addr;
    s_apb_pwdata = data;
    @(negedge clk);
    s_apb_penable = 1'b1;
    do begin
      ready = s_apb_pready;
      @(negedge clk);
    end while (!ready);
    s_apb_psel    = 1'b0;
    s_apb_penable = 1'b0;
  endtask

  task automatic apb_read(input logic [15:0] addr, output logic [31:0] data);
    logic ready;
    @(negedge clk);
    s_apb_psel   = 1'b1;
    s_apb_pwrite = 1'b0;
    s_apb_paddr  = addr;
    @(negedge clk);
    s_apb_penable = 1'b1;
    do begin
      ready = s_apb_pready;
      data  = s_apb_prdata;
      @(negedge clk);
    end while (!ready);
    s_apb_psel    = 1'b0;
    s_apb_penable = 1'b0;
  endtask

  // Run one single-beat BAR0 access
  task automatic bar_write(input logic [15:0] addr, input logic [31:0] data);
    @(negedge clk);
    s_axi_awaddr  = addr;
    s_axi_awvalid = 1'b1;
    while (!s_axi_awready) @(negedge clk);
    @(negedge clk);
    s_axi_awvalid = 1'b0;
    s_axi_wdata   = data;
    s_axi_wvalid  = 1'b1;
    while (!s_axi_wready) @(negedge clk);
    @(negedge clk);
    s_axi_wvalid = 1'b0;
    s_axi_bready = 1'b1;
    while (!s_axi_bvalid) @(negedge clk);
    @(negedge clk);
    s_axi_bready = 1'b0;
  endtask

  task automatic bar_read(input logic [15:0] addr, output logic [31:0] data);
    @(negedge clk);
    s_axi_araddr  = addr;
    s_axi_arvalid = 1'b1;
    while (!s_axi_arready) @(negedge clk);
    @(negedge clk);
    s_axi_arvalid = 1'b0;
    s_axi_rready  = 1'b1;
    while (!s_axi_rvalid) @(negedge clk);
    data = s_axi_rdata;
    @(negedge clk);
    s_axi_rready = 1'b0;
  endtask

  function automatic logic [15:0] zone_addr(input int index);
    return APB_NS_BASE + 16'(16 * index) + 16'hC;
  endfunction

  // Slice one namespace of the bus
  function automatic logic [`SMB_NS_W-1:0] ns_entry(input int index);
    return ns_table[index*`SMB_NS_W+:`SMB_NS_W];
  endfunction

  function automatic logic [31:0] zone_of_bus(input int index);
    logic [`SMB_NS_W-1:0] entry;
    logic [31:0] word;
    entry = ns_entry(index);
    word = '0;
    word[0] = entry[`SMB_NS_ZONED];
    word[13:8] = entry[`SMB_NS_ZSZE];
    word[23:16] = entry[`SMB_NS_ZDES];
    return word;
  endfunction

  function automatic logic [`SMB_NS_W-1:0] without_zone(input int index);
    logic [`SMB_NS_W-1:0] entry;
    entry = ns_entry(index);
    entry[`SMB_NS_ZONED] = 1'b0;
    entry[`SMB_NS_ZSZE] = '0;
    entry[`SMB_NS_ZDES] = '0;
    return entry;
  endfunction

  function automatic logic [15:0] copy_addr(input int index, input int word);
    return APB_COPY_BASE + 16'(8 * index) + 16'(4 * word);
  endfunction

  // MCL as firmware reads it and the block uses it: the value kept, at most 256, and at
  // most 32 on a namespace of 4 KiB LBAs
  function automatic int mcl_effective(input logic [31:0] written, input bit lba4k);
    int kept;
    kept = (written > MCL_MAX) ? MCL_MAX : int'(written);
    return (lba4k && kept > MCL_MAX_4K) ? MCL_MAX_4K : kept;
  endfunction

  // Slice one Copy table entry of the bus, as the three fields
  function automatic logic [`SMB_CPT_W-1:0] copy_entry(input int index);
    return copy_table[index*`SMB_CPT_W+:`SMB_CPT_W];
  endfunction

  task automatic check_copy_entry(input int index, input logic [31:0] limits, input int mcl);
    logic [31:0] data;
    logic [`SMB_CPT_W-1:0] entry;
    apb_read(copy_addr(index, 0), data);
    check($sformatf("Copy limits %0d read", index), 64'(data), 64'(limits & COPY_LIMITS_MASK));
    apb_read(copy_addr(index, 1), data);
    check($sformatf("MCL %0d read", index), 64'(data), 64'(mcl));
    entry = copy_entry(index);
    check($sformatf("MSSRL %0d bus", index), 64'(entry[`SMB_CPT_MSSRL]), 64'(limits[15:0]));
    check($sformatf("MSRC %0d bus", index), 64'(entry[`SMB_CPT_MSRC]), 64'(limits[23:16]));
    check($sformatf("MCL %0d bus", index), 64'(entry[`SMB_CPT_MCL]), 64'(mcl));
  endtask

  // COPY_CTRL, and the Copy table with MCL cut at 256 and by the LBA size
  task automatic check_copy();
    logic [31:0] data;
    logic [31:0] value;
    logic [31:0] limits[NNS];
    logic [31:0] mcl[NNS];
    bit lba4k[NNS];
    logic [31:0] edges[10] = '{0, 1, 31, 32, 33, 255, 256, 257, 511, 32'hFFFF_FFFF};
    int index;
    $display("[%0t] COPY_CTRL and the Copy table, %0d writes", $time, COPY_WRITES);
    for (int round = 0; round < 8; round++) begin
      value = $urandom;
      apb_write(APB_COPY_CTRL, value);
      apb_read(APB_COPY_CTRL, data);
      check("COPY_CTRL read", 64'(data), 64'(value & COPY_CTRL_MASK));
      check("copy_ctrl port", 64'(copy_ctrl), 64'(value & COPY_CTRL_MASK));
    end
    for (index = 0; index < NNS; index++) begin
      lba4k[index]  = index[0];
      limits[index] = $urandom;
      mcl[index]    = $urandom_range(300);
      apb_write(APB_NS_BASE + 16'(16 * index) + 16'h8, lba4k[index] ? NS_FMT_LBA4K : 32'd0);
      apb_write(copy_addr(index, 0), limits[index]);
      apb_write(copy_addr(index, 1), mcl[index]);
    end
    for (index = 0; index < NNS; index++) begin
      check_copy_entry(index, limits[index], mcl_effective(mcl[index], lba4k[index]));
    end

    // Walk MCL across its edges on both LBA sizes
    for (int k = 0; k < 10; k++) begin
      index = k % NNS;
      for (int size = 0; size < 2; size++) begin
        apb_write(APB_NS_BASE + 16'(16 * index) + 16'h8, size ? NS_FMT_LBA4K : 32'd0);
        apb_write(copy_addr(index, 1), edges[k]);
        apb_read(copy_addr(index, 1), data);
        check($sformatf("MCL write %0h read, 4 KiB %0d", edges[k], size), 64'(data),
              64'(mcl_effective(edges[k], size)));
        mcl[index] = edges[k];
        lba4k[index] = size[0];
      end
    end

    // The kept value returns when the format changes back to 512-byte LBAs
    index = 3;
    apb_write(APB_NS_BASE + 16'(16 * index) + 16'h8, NS_FMT_LBA4K);
    apb_write(copy_addr(index, 1), 200);
    check_copy_entry(index, limits[index], MCL_MAX_4K);
    apb_write(APB_NS_BASE + 16'(16 * index) + 16'h8, 32'd0);
    check_copy_entry(index, limits[index], 200);
    mcl[index] = 200;
    lba4k[index] = 1'b0;

    // Random writes, every entry compared after each
    for (int round = 0; round < COPY_WRITES; round++) begin
      index = $urandom_range(NNS - 1);
      value = $urandom;
      if (round % 2 == 0) begin
        apb_write(copy_addr(index, 0), value);
        limits[index] = value;
      end else begin
        if (round % 4 == 1) value = $urandom_range(400);
        apb_write(copy_addr(index, 1), value);
        mcl[index] = value;
      end
      for (int other = 0; other < NNS; other++) begin
        check_copy_entry(other, limits[other], mcl_effective(mcl[other], lba4k[other]));
      end
    end

    // Neighbours of the table read 0
    apb_read(APB_COPY_BASE + 16'h80, data);
    check("word past the Copy table", 64'(data), 64'd0);
    apb_read(APB_COPY_CTRL + 16'h4, data);
    check("word past COPY_CTRL", 64'(data), 64'd0);
  endtask

  // Check reset values
  task automatic check_reset();
    logic [31:0] data;
    $display("[%0t] reset values", $time);
    bar_read(BAR_CAP_HI, data);
    check("CAP high", 64'(data), 64'(CAP_HI_EXPECTED));
    apb_read(APB_ZASL, data);
    check("ZASL read", 64'(data), 64'd0);
    check("zasl port", 64'(zasl), 64'd0);
    check("zoned_set", 64'(zoned_set), 64'd0);
    for (int index = 0; index < NNS; index++) begin
      apb_read(zone_addr(index), data);
      check($sformatf("zone word %0d read", index), 64'(data), 64'd0);
      check($sformatf("zone word %0d bus", index), 64'(zone_of_bus(index)), 64'd0);
    end
    apb_read(APB_COPY_CTRL, data);
    check("COPY_CTRL read", 64'(data), 64'd0);
    check("copy_ctrl port", 64'(copy_ctrl), 64'd0);
    for (int index = 0; index < NNS; index++) check_copy_entry(index, 32'd0, 0);
  endtask

  // Write and read back ZASL
  task automatic check_zasl();
    logic [31:0] data;
    logic [31:0] value;
    $display("[%0t] ZASL, %0d writes", $time, ZASL_WRITES);
    for (int round = 0; round < ZASL_WRITES; round++) begin
      value = $urandom;
      apb_write(APB_ZASL, value);
      check("zasl port", 64'(zasl), 64'(value & ZASL_MASK));
      apb_read(APB_ZASL, data);
      check("ZASL read", 64'(data), 64'(value & ZASL_MASK));
    end
  endtask

  // Write zone words over filled entries and compare every entry
  task automatic check_zones();
    logic [31:0] data;
    logic [31:0] value;
    logic [31:0] model[NNS];
    logic [`SMB_NS_W-1:0] rest[NNS];
    int index;
    $display("[%0t] namespace zone words, %0d writes", $time, ZONE_WRITES);
    for (index = 0; index < NNS; index++) begin
      apb_write(APB_NS_BASE + 16'(16 * index), $urandom);
      apb_write(APB_NS_BASE + 16'(16 * index) + 16'h4, $urandom);
      apb_write(APB_NS_BASE + 16'(16 * index) + 16'h8, $urandom);
      model[index] = '0;
    end
    for (index = 0; index < NNS; index++) begin
      rest[index] = without_zone(index);
    end
    for (int round = 0; round < ZONE_WRITES; round++) begin
      index = $urandom_range(NNS - 1);
      value = $urandom;
      apb_write(zone_addr(index), value);
      model[index] = value & ZONE_MASK;
      index = $urandom_range(NNS - 1);
      apb_read(zone_addr(index), data);
      check($sformatf("zone word %0d read", index), 64'(data), 64'(model[index]));
      for (int other = 0; other < NNS; other++) begin
        check($sformatf("zone word %0d bus", other), 64'(zone_of_bus(other)), 64'(model[other]));
        if (without_zone(other) !== rest[other]) begin
          failed++;
          $display("[%0t] ERROR namespace %0d changed outside its zone fields", $time, other);
        end
      end
    end
  endtask

  // Walk ZDES through its values with every other bit of the word set
  task automatic check_zdes();
    logic [31:0] data;
    logic [31:0] value;
    logic [7:0] zdes;
    logic [`SMB_NS_W-1:0] entry;
    int index;
    $display("[%0t] ZDES in the zone word, %0d values", $time, 256);
    for (int step = 0; step < 256; step++) begin
      index = step % NNS;
      zdes  = 8'(step * 37 + 1);
      value = ~ZDES_MASK | (32'(zdes) << ZDES_SHIFT);
      apb_write(zone_addr(index), value);
      apb_read(zone_addr(index), data);
      check($sformatf("zone word %0d read with ZDES %0d", index, zdes), 64'(data),
            64'(value & ZONE_MASK));
      entry = ns_entry(index);
      check($sformatf("ZDES %0d of namespace %0d on the bus", zdes, index),
            64'(entry[`SMB_NS_ZDES]), 64'(zdes));
    end
  endtask

  // Step CC through the CSS write rule
  task automatic cc_step(input string what, input logic en, input logic [2:0] css,
                         input logic expected);
    bar_write(BAR_CC, (32'(css) << CSS_SHIFT) | (en ? CC_EN : 32'd0));
    repeat (2) @(negedge clk);
    check(what, 64'(zoned_set), 64'(expected));
  endtask

  task automatic check_css();
    logic [31:0] data;
    logic [31:0] css;
    $display("[%0t] CC.CSS and zoned_set", $time);
    cc_step("CSS 110b while disabled", 1'b0, 3'b110, 1'b1);
    cc_step("CSS 000b with the write that sets EN", 1'b1, 3'b000, 1'b0);
    cc_step("CSS 110b while enabled", 1'b1, 3'b110, 1'b0);
    cc_step("CSS 110b with the write that clears EN", 1'b0, 3'b110, 1'b0);
    cc_step("CSS 110b after EN cleared", 1'b0, 3'b110, 1'b1);
    cc_step("CSS 110b with the write that sets EN", 1'b1, 3'b110, 1'b1);
    cc_step("CSS 000b with the write that clears EN", 1'b0, 3'b000, 1'b1);
    cc_step("CSS 111b while disabled", 1'b0, 3'b111, 1'b0);
    bar_read(BAR_CC, data);
    css = (data & CC_CSS_MASK) >> CSS_SHIFT;
    check("CC.CSS read", 64'(css), 64'd7);
  endtask

  // Firmware requests are taken only while the controller is enabled and ready
  localparam logic [15:0] APB_MOVE_TAG = `SMB_APB_MOVE_TAG;
  localparam logic [15:0] APB_MOVE_LEN = `SMB_APB_MOVE_LEN;
  localparam logic [15:0] APB_MOVE_CMD = `SMB_APB_MOVE_CMD;
  localparam logic [15:0] APB_CPL_TAG = `SMB_APB_CPL_TAG;
  localparam logic [15:0] APB_CPL_STATUS = `SMB_APB_CPL_STATUS;
  localparam logic [15:0] APB_ABORT_REQ = `SMB_APB_ABORT_REQ;
  localparam logic [15:0] APB_QOP_BASE_LO = `SMB_APB_QOP_BASE_LO;
  localparam logic [15:0] APB_QOP_CMD = `SMB_APB_QOP_CMD;
  localparam logic [15:0] APB_QOP_STATUS = `SMB_APB_QOP_STATUS;
  localparam logic [31:0] BUSY_BIT = 32'h0000_8000;
  localparam logic [31:0] CC_SHN_NORMAL = 32'h0000_4000;
  localparam logic [31:0] QOP_CREATE_CQ7 = 32'h0000_0701;
  localparam logic [31:0] QOP_DONE = 32'h0000_0002;

  logic [31:0] cpl_status_kept = '0;
  logic [31:0] abort_req_kept = '0;
  logic [31:0] qop_status_kept = '0;
  int request_round = 0;

  // Write one request of each kind after its staging registers
  task automatic write_requests();
    logic [31:0] data;
    request_round++;
    apb_write(APB_MOVE_TAG, 32'(request_round));
    apb_write(APB_MOVE_LEN, 32'd256);
    apb_write(APB_MOVE_CMD, 32'd0);
    apb_write(APB_CPL_TAG, 32'(request_round));
    apb_write(APB_CPL_STATUS, 32'(request_round) & 32'h0000_07FF);
    apb_write(APB_ABORT_REQ, {16'(request_round), 16'h0001});
    apb_write(APB_QOP_BASE_LO, 32'(request_round) << 12);
    apb_write(APB_QOP_CMD, QOP_CREATE_CQ7);

    // Staging registers take every write
    apb_read(APB_MOVE_TAG, data);
    check("MOVE_TAG read", 64'(data), 64'(request_round));
    apb_read(APB_CPL_TAG, data);
    check("CPL_TAG read", 64'(data), 64'(request_round));
    apb_read(APB_QOP_BASE_LO, data);
    check("QOP_BASE read", 64'(data), 64'(32'(request_round) << 12));
  endtask

  // Compare the request ports and the busy and result fields after the writes
  task automatic expect_requests(input string state, input bit taken);
    logic [31:0] data;
    repeat (4) @(negedge clk);
    check({"move offered, ", state}, 64'(fwm_valid), 64'(taken));
    check({"completion offered, ", state}, 64'(fwc_valid), 64'(taken));
    check({"Abort request offered, ", state}, 64'(abr_valid), 64'(taken));
    check({"queue operation offered, ", state}, 64'(qop_valid), 64'(taken));
    apb_read(APB_MOVE_CMD, data);
    check({"MOVE_CMD busy, ", state}, 64'(data & BUSY_BIT), taken ? 64'(BUSY_BIT) : 64'd0);
    apb_read(APB_CPL_STATUS, data);
    if (taken) begin
      cpl_status_kept = (32'(request_round) & 32'h0000_07FF) | BUSY_BIT;
    end
    check({"CPL_STATUS, ", state}, 64'(data), 64'(cpl_status_kept));
    cpl_status_kept &= ~BUSY_BIT;
    apb_read(APB_ABORT_REQ, data);
    if (taken) begin
      abort_req_kept = {16'(request_round), 16'h0001} | BUSY_BIT;
    end
    check({"ABORT_REQ, ", state}, 64'(data), 64'(abort_req_kept));
    abort_req_kept &= ~BUSY_BIT;
    apb_read(APB_QOP_STATUS, data);
    if (taken) begin
      qop_status_kept = 32'd1;
    end
    check({"QOP_STATUS, ", state}, 64'(data), 64'(qop_status_kept));
  endtask

  // Take the offered requests and answer the queue operation and the Abort
  task automatic take_requests();
    logic [31:0] data;
    @(negedge clk);
    fwm_ready = 2'b11;
    fwc_ready = 1'b1;
    abr_ready = 1'b1;
    qop_ready = 1'b1;
    @(negedge clk);
    fwm_ready = 2'b00;
    fwc_ready = 1'b0;
    abr_ready = 1'b0;
    qop_ready = 1'b0;
    qop_done_valid = 1'b1;
    abs_valid = 1'b1;
    @(negedge clk);
    qop_done_valid = 1'b0;
    abs_valid = 1'b0;
    apb_read(APB_QOP_STATUS, data);
    check("QOP_STATUS after done", 64'(data), 64'(QOP_DONE));
    apb_write(APB_QOP_STATUS, QOP_DONE);
    qop_status_kept = '0;
  endtask

  // Run one quiesce as the recovery manager does, with RDY kept for a shutdown
  task automatic quiesce(input bit shutdown);
    @(negedge clk);
    qsc_stop = 1'b1;
    if (shutdown) csts_shst = `SMB_SHST_BUSY;
    repeat (20) @(negedge clk);
    qsc_clear = 1'b1;
    @(negedge clk);
    qsc_clear = 1'b0;
    if (shutdown) begin
      csts_shst = `SMB_SHST_DONE;
    end else begin
      csts_rdy = 1'b0;
    end
  endtask

  // Step the enable sequence up to RDY
  task automatic enable(input bit ready);
    bar_write(BAR_CC, CC_EN);
    @(negedge clk);
    qsc_stop  = 1'b0;
    csts_shst = `SMB_SHST_NORMAL;
    csts_rdy  = ready;
  endtask

  task automatic check_requests();
    $display("[%0t] firmware requests across enable, disable and shutdown", $time);
    write_requests();
    expect_requests("disabled after reset", 1'b0);
    enable(1'b0);
    write_requests();
    expect_requests("enabled, RDY not yet set", 1'b0);
    csts_rdy = 1'b1;
    write_requests();
    expect_requests("enabled and ready", 1'b1);
    take_requests();

    // Disable
    bar_write(BAR_CC, 32'd0);
    write_requests();
    expect_requests("CC.EN cleared, quiesce not started", 1'b0);
    quiesce(1'b0);
    write_requests();
    expect_requests("after the quiesce", 1'b0);
    enable(1'b0);
    write_requests();
    expect_requests("enabled again, RDY not yet set", 1'b0);
    csts_rdy = 1'b1;
    write_requests();
    expect_requests("enabled and ready again", 1'b1);
    take_requests();

    // Shut down, disable and enable again
    bar_write(BAR_CC, CC_EN | CC_SHN_NORMAL);
    write_requests();
    expect_requests("shutdown asked", 1'b0);
    quiesce(1'b1);
    write_requests();
    expect_requests("shutdown complete", 1'b0);
    bar_write(BAR_CC, 32'd0);
    @(negedge clk);
    csts_rdy = 1'b0;
    write_requests();
    expect_requests("disabled after the shutdown", 1'b0);
    enable(1'b1);
    write_requests();
    expect_requests("enabled after the shutdown", 1'b1);
    take_requests();
    bar_write(BAR_CC, 32'd0);
    quiesce(1'b0);
  endtask

  // Stop a hung run
  initial begin
    repeat (200000) @(posedge clk);
    $fatal(1, "watchdog: the bench did not finish");
  end

  initial begin
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    check_reset();
    check_zasl();
    check_zones();
    check_zdes();
    check_css();
    check_copy();
    check_requests();

    // Reset again after every register has been written
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    check_reset();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $error("register unit bench failed");
    end
    $finish;
  end

endmodule
