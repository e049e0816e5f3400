// Command record and host buffer layout

class tb_alloc;
  bit [63:0] next;

  function new(bit [63:0] base);
    next = base;
  endfunction

  // Hand out a fresh 4 KiB page, leaving random holes between pages
  function bit [63:0] page();
    bit [63:0] p = next;
    next += 64'(4096 * tb_urand_range(1, 3));
    return p;
  endfunction

  function bit [63:0] pages(int count);
    bit [63:0] p = next;
    next += 64'(4096 * (count + 1));
    return p;
  endfunction
endclass

class tb_cmd;
  static int next_serial = 0;
  int serial;

  // Submission
  int sqid;
  int cqid;
  int slot;
  longint sq_seq;
  bit [15:0] cid;
  bit [7:0] opc;
  bit [1:0] fuse;
  bit [1:0] psdt;
  bit [31:0] nsid;
  bit [63:0] slba;
  int nlb;
  bit fua;
  bit [3:0] prinfo;
  bit [31:0] eilbrt;
  bit [15:0] elbat;
  bit [15:0] elbatm;
  bit [31:0] cdw2;
  bit [31:0] cdw3;
  bit stc;
  bit piremap;
  bit [63:0] mptr;
  bit [63:0] prp1;
  bit [63:0] prp2;
  bit [31:0] cdw10;
  bit [31:0] cdw11;

  // Zone Management: NUMD, the Zone Action dword and the dwords the block does not read
  bit [31:0] cdw12;
  bit [31:0] cdw13;
  bit [31:0] cdw14;
  bit [31:0] cdw15;
  bit admin;
  bit to_host;
  bit urgent;

  // Host buffer
  int bytes;
  int prp1_off;
  bit [63:0] pages[$];
  bit [63:0] list_pages[$];

  // Expectations
  bit [10:0] exp_status[$];
  bit reaches_be;
  bit [63:0] data_key;
  int fail_page;

  // Observations
  int tag;
  bit desc_seen;
  bit dd_seen;
  bit bec_seen;
  bit cqe_seen;
  bit cancelled;
  bit [10:0] bec_status;
  bit [63:0] bec_lba;

  // Report bytes the back end wrote for a Receive; the host buffer holds zeros past them
  bit [7:0] report[$];
  bit [10:0] dd_status;
  int dd_blocks;
  bit [127:0] cqe;
  int open_bursts;
  int err_hits;
  longint last_b;
  longint bytes_written;
  longint t_submit;
  longint t_doorbell;
  longint t_desc;
  longint t_cqe;
  longint t_cqe_shown;
  longint t_tag_reuse;
  bit done;

  function new();
    serial = next_serial++;
    tag = -1;
    fail_page = -1;
    last_b = -1;
    t_tag_reuse = -1;
  endfunction

  function string name();
    return $sformatf("cmd#%0d(sq %0d cid %0h opc %0h)", serial, sqid, cid, opc);
  endfunction

  function bit is_io_data();
    return !admin && (opc == `SMB_OPC_READ || opc == `SMB_OPC_WRITE);
  endfunction

  // Write, Zone Append and Set Zone Descriptor Extension move host data into the block
  function bit host_to_device();
    return !admin && (opc == `SMB_OPC_WRITE || opc == `SMB_OPC_ZONE_APPEND || zde());
  endfunction

  function bit copy();
    return !admin && opc == `SMB_OPC_COPY;
  endfunction

  function bit zone_mgmt();
    return !admin && (opc == `SMB_OPC_ZONE_SEND || opc == `SMB_OPC_ZONE_RECV);
  endfunction

  function bit zone_send();
    return !admin && opc == `SMB_OPC_ZONE_SEND;
  endfunction

  function bit zone_recv();
    return !admin && opc == `SMB_OPC_ZONE_RECV;
  endfunction

  function bit zde();
    return zone_send() && cdw13[7:0] == `SMB_ZSA_SET_ZDE;
  endfunction

  // Zone Send or Receive Action, Select All and the Receive's options
  function bit [7:0] action();
    return cdw13[7:0];
  endfunction

  function bit select_all();
    return cdw13[8];
  endfunction

  function bit [7:0] filter();
    return cdw13[15:8];
  endfunction

  function bit partial();
    return cdw13[16];
  endfunction

  virtual function bit [511:0] sqe();
    bit [511:0] e = '0;
    e[`SMB_SQE_OPC] = opc;
    e[`SMB_SQE_FUSE] = fuse;
    e[`SMB_SQE_PSDT] = psdt;
    e[`SMB_SQE_CID] = cid;
    e[`SMB_SQE_NSID] = nsid;
    e[`SMB_SQE_MPTR] = mptr;
    e[`SMB_SQE_PRP1] = prp1;
    e[`SMB_SQE_PRP2] = prp2;
    if (admin) begin
      e[`SMB_SQE_CDW10] = cdw10;
      e[`SMB_SQE_CDW11] = cdw11;
    end else if (zone_mgmt()) begin
      e[`SMB_SQE_SLBA] = slba;
      e[`SMB_SQE_NUMD] = cdw12;
      e[`SMB_SQE_CDW13] = cdw13;
      e[`SMB_SQE_CDW14] = cdw14;
      e[`SMB_SQE_CDW15] = cdw15;
    end else if (opc != `SMB_OPC_FLUSH) begin
      e[`SMB_SQE_SLBA] = slba;
      e[`SMB_SQE_NLB] = 16'(nlb);
      e[`SMB_SQE_PRINFO] = prinfo;
      e[`SMB_SQE_FUA] = fua;
      e[`SMB_SQE_EILBRT] = eilbrt;
      e[`SMB_SQE_ELBAT] = elbat;
      e[`SMB_SQE_ELBATM] = elbatm;
      e[`SMB_SQE_CDW2] = cdw2;
      e[`SMB_SQE_CDW3] = cdw3;
      e[`SMB_SQE_STC] = stc;
      e[`SMB_SQE_PIREMAP] = piremap;
    end
    return e;
  endfunction

  // Host address of command byte offset x
  virtual function bit [63:0] host_addr(int x);
    int first = 4096 - prp1_off;
    if (x < first) return pages[0] + 64'(prp1_off + x);
    return pages[1+(x-first)/4096] + 64'((x - first) % 4096);
  endfunction

  // Lay out PRP1, PRP2 and any PRP list in host memory
  function void build_prps(tb_alloc alloc, tb_mem hmem, int offset, bit list_near_end);
    int count;
    bit [63:0] entries[$];
    prp1_off = offset;
    count = (offset + bytes + 4095) / 4096;
    pages.delete();
    for (int i = 0; i < count; i++) pages.push_back(alloc.page());
    prp1 = pages[0] + 64'(offset);
    prp2 = '0;
    if (count == 2) prp2 = pages[1];
    if (count > 2) begin
      bit [63:0] list_page = alloc.page();
      int pos = list_near_end ? 512 - tb_urand_range(2, count - 2) : tb_urand_range(0, 64);
      int i = 1;
      list_pages.push_back(list_page);
      prp2 = list_page + 64'(8 * pos);
      while (i < count) begin
        int slots = 512 - pos;
        int remaining = count - i;
        if (remaining <= slots) begin
          for (int k = 0; k < remaining; k++) hmem.write64(list_page + 64'(8 * (pos + k)), pages[i+k]);
          i = count;
        end else begin
          bit [63:0] next_page = alloc.page();
          for (int k = 0; k < slots - 1; k++) hmem.write64(list_page + 64'(8 * (pos + k)), pages[i+k]);
          i += slots - 1;
          hmem.write64(list_page + 64'(8 * 511), next_page);
          list_page = next_page;
          list_pages.push_back(list_page);
          pos = 0;
        end
      end
    end
  endfunction

  function bit status_ok(bit [10:0] status);
    foreach (exp_status[i]) if (exp_status[i] == status) return 1;
    return 0;
  endfunction

  function string exp_text();
    string s = "";
    foreach (exp_status[i]) s = {s, $sformatf("%s%03h", i ? "/" : "", exp_status[i])};
    return s;
  endfunction
endclass
