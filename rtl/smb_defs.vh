// Samburu-NVMe shared definitions

`ifndef SMB_DEFS_VH
`define SMB_DEFS_VH

// Datapath and bus widths
`define SMB_DATA_W          512
`define SMB_STRB_W          64
`define SMB_HADDR_W         64
`define SMB_DADDR_W         40
`define SMB_MID_W           5
`define SMB_DID_W           4
`define SMB_SADDR_W         16
`define SMB_SDATA_W         32
`define SMB_SID_W           4
`define SMB_PADDR_W         16
`define SMB_PDATA_W         32
`define SMB_LEN_W           8
`define SMB_DESC_W          128
`define SMB_CPL_W           96
`define SMB_CREDIT_W        32

// Queues
`define SMB_NQ              129
`define SMB_NIOQ            128
`define SMB_QID_W           8
`define SMB_QPTR_W          14
`define SMB_QSIZE_W         14
`define SMB_MQES            16383
`define SMB_PRIO_W          2
`define SMB_VEC_W           7
`define SMB_NVEC            128

// Queue priority classes (SQ QPRIO encoding)
`define SMB_PRIO_URGENT     2'd0
`define SMB_PRIO_HIGH       2'd1
`define SMB_PRIO_MEDIUM     2'd2
`define SMB_PRIO_LOW        2'd3

// Commands and tags
`define SMB_NTAG            1024
`define SMB_TAG_W           10
`define SMB_TAGCNT_W        11

// Command kind held per tag
`define SMB_KIND_FLUSH      2'd0
`define SMB_KIND_WRITE      2'd1
`define SMB_KIND_READ       2'd2
`define SMB_KIND_ADMIN      2'd3
`define SMB_SQE_W           512
`define SMB_CQE_W           128
`define SMB_CID_W           16
`define SMB_NNS             16
`define SMB_NSIDX_W         4
`define SMB_BYTES_W         18
`define SMB_MDTS_BYTES      131072
`define SMB_SLOT_SHIFT      17
`define SMB_MSLOT_SHIFT     12
`define SMB_BLK_W           12
`define SMB_STATUS_W        11
`define SMB_PAGE_SHIFT      12
`define SMB_PGLEN_W         13

// Fetch
`define SMB_NFSLOT          8
`define SMB_FSLOT_W         3
`define SMB_FSLOT_URGENT    3'd7
`define SMB_FCNT_W          4

// Data paths
`define SMB_NSTREAM         8
`define SMB_STREAM_W        3
`define SMB_STREAM_URGENT   3'd7
`define SMB_REWALK_W        144
`define SMB_SEG_DEPTH       64
`define SMB_SEG_PTR_W       6
`define SMB_STAGE_DEPTH     512
`define SMB_STAGE_ADDR_W    9
`define SMB_NCTX            4
`define SMB_CTX_W           2
`define SMB_CTX_URGENT      2'd3
`define SMB_MBX_DEPTH       16
`define SMB_MBX_CNT_W       5

// m_axi ID map
`define SMB_ID_FETCH0       5'd0
`define SMB_ID_FETCH_URGENT 5'd7
`define SMB_ID_H2D0         5'd8
`define SMB_ID_D2H0         5'd16
`define SMB_ID_CQ           5'd20
`define SMB_ID_LIST         5'd24
`define SMB_ID_COPY         5'd21

// m_dram ID map
`define SMB_DID_WRITE       4'd0
`define SMB_DID_META_WRITE  4'd1
`define SMB_DID_READ0       4'd0
`define SMB_DID_META_READ0  4'd4
`define SMB_DID_COPY_WRITE  4'd2
`define SMB_DID_COPY_READ   4'd8

// AXI responses
`define SMB_RESP_OKAY       2'b00
`define SMB_RESP_EXOKAY     2'b01
`define SMB_RESP_SLVERR     2'b10
`define SMB_RESP_DECERR     2'b11

// SQE fields (bit positions in the 512-bit entry, little endian)
`define SMB_SQE_OPC         7:0
`define SMB_SQE_FUSE        9:8
`define SMB_SQE_PSDT        15:14
`define SMB_SQE_CID         31:16
`define SMB_SQE_NSID        63:32
`define SMB_SQE_MPTR        191:128
`define SMB_SQE_PRP1        255:192
`define SMB_SQE_PRP2        319:256
`define SMB_SQE_SGL1        319:192
`define SMB_SQE_CDW10       351:320
`define SMB_SQE_CDW11       383:352
`define SMB_SQE_CDW12       415:384
`define SMB_SQE_CDW13       447:416
`define SMB_SQE_CDW14       479:448
`define SMB_SQE_CDW15       511:480
`define SMB_SQE_SLBA        383:320
`define SMB_SQE_NLB         399:384
`define SMB_SQE_PRINFO      413:410
`define SMB_SQE_PRCHK       412:410
`define SMB_SQE_PRACT       413
`define SMB_SQE_FUA         414
`define SMB_SQE_LR          415
`define SMB_SQE_EILBRT      479:448
`define SMB_SQE_ELBAT       495:480
`define SMB_SQE_ELBATM      511:496

// PSDT values
`define SMB_PSDT_PRP        2'b00
`define SMB_PSDT_SGL        2'b01
`define SMB_PSDT_SGL_MSGL   2'b10

// SGL descriptor fields (16 bytes, little endian)
`define SMB_SGL_W           128
`define SMB_SGL_ADDR        63:0
`define SMB_SGL_LEN         95:64
`define SMB_SGL_SUBTYPE     123:120
`define SMB_SGL_TYPE        127:124
`define SMB_SGLT_DATA       4'h0
`define SMB_SGLT_BUCKET     4'h1
`define SMB_SGLT_SEGMENT    4'h2
`define SMB_SGLT_LAST       4'h3
`define SMB_SGLS_ADDRESS    4'h0

// Protection information formats (PIF) and their tuples
`define SMB_PIF_W           2
`define SMB_PIF_16          2'd0
`define SMB_PIF_32          2'd1
`define SMB_PIF_64          2'd2
`define SMB_STS_W           7
`define SMB_SRT_W           80
`define SMB_GUARD_W         64
`define SMB_TUPLE_W         128
`define SMB_STS_MAX_16      7'd32
`define SMB_STS_MIN_32      7'd16
`define SMB_STS_MAX_32      7'd64
`define SMB_STS_MAX_64      7'd48
`define SMB_SQE_CDW2        95:64
`define SMB_SQE_CDW3        127:96
`define SMB_SQE_STC         408
`define SMB_SQE_PIREMAP     409

// Zone Management Send and Receive fields
`define SMB_SQE_NUMD        415:384
`define SMB_SQE_ZACT        423:416
`define SMB_SQE_ZSALL       424
`define SMB_SQE_ZCDW13      432:416

// Copy fields
`define SMB_SQE_SDLBA       383:320
`define SMB_SQE_NR          391:384
`define SMB_SQE_DESFMT      395:392
`define SMB_SQE_PRINFOR     399:396
`define SMB_SQE_STCR        408
`define SMB_SQE_STCW        409
`define SMB_SQE_PRINFOW     413:410
`define SMB_DESFMT_0        4'd0
`define SMB_DESFMT_1        4'd1
`define SMB_CPE0_W          32
`define SMB_CPE1_W          40
`define SMB_CP_MAX_RANGES   256
`define SMB_CP_IDX_W        8
`define SMB_CP_NBANK        2
`define SMB_ZSA_CLOSE       8'h01
`define SMB_ZSA_FINISH      8'h02
`define SMB_ZSA_OPEN        8'h03
`define SMB_ZSA_RESET       8'h04
`define SMB_ZSA_OFFLINE     8'h05
`define SMB_ZSA_SET_ZDE     8'h10
`define SMB_ZRA_REPORT      8'h00
`define SMB_ZRA_EXT_REPORT  8'h01

// PRCHK bits
`define SMB_PRCHK_REF       0
`define SMB_PRCHK_APP       1
`define SMB_PRCHK_GUARD     2

// Opcodes
`define SMB_OPC_ADMIN_AER   8'h0C
`define SMB_OPC_FLUSH       8'h00
`define SMB_OPC_WRITE       8'h01
`define SMB_OPC_READ        8'h02
`define SMB_OPC_ZONE_APPEND 8'h7D
`define SMB_OPC_ZONE_SEND   8'h79
`define SMB_OPC_ZONE_RECV   8'h7A
`define SMB_OPC_COPY        8'h19

// CQE fields (bit positions in the 128-bit entry)
`define SMB_CQE_DW0         31:0
`define SMB_CQE_DW1         63:32
`define SMB_CQE_SQHD        79:64
`define SMB_CQE_SQID        95:80
`define SMB_CQE_CID         111:96
`define SMB_CQE_PHASE       112
`define SMB_CQE_STATUS      127:113
`define SMB_CQE_SC          120:113
`define SMB_CQE_SCT         123:121
`define SMB_CQE_DNR         127

// Status: {DNR, MORE, SCT[2:0], SC[7:0]} as carried inside the block is 11 bits {SCT, SC}
`define SMB_SCT_GENERIC     3'd0
`define SMB_SCT_CMDSPEC     3'd1
`define SMB_SCT_MEDIA       3'd2
`define SMB_ST_SUCCESS          11'h000
`define SMB_ST_INVALID_OPCODE   11'h001
`define SMB_ST_INVALID_FIELD    11'h002
`define SMB_ST_DATA_XFER_ERROR  11'h004
`define SMB_ST_INTERNAL_ERROR   11'h006
`define SMB_ST_ABORT_REQUESTED  11'h007
`define SMB_ST_ABORT_SQ_DELETE  11'h008
`define SMB_ST_INVALID_NS       11'h00B
`define SMB_ST_SGL_COUNT        11'h00E
`define SMB_ST_SGL_DATA_LEN     11'h00F
`define SMB_ST_SGL_META_LEN     11'h010
`define SMB_ST_SGL_TYPE         11'h011
`define SMB_ST_PRP_OFFSET       11'h013
`define SMB_ST_SGL_OFFSET       11'h016
`define SMB_ST_LBA_RANGE        11'h080
`define SMB_ST_WRITE_FAULT      11'h280
`define SMB_ST_READ_ERROR       11'h281
`define SMB_ST_GUARD_ERROR      11'h282
`define SMB_ST_APPTAG_ERROR     11'h283
`define SMB_ST_REFTAG_ERROR     11'h284
`define SMB_ST_STORTAG_ERROR    11'h288
`define SMB_ST_INVALID_PI       11'h181
`define SMB_ST_CMD_SIZE_LIMIT   11'h183

// Transfer record from smb_ctag to smb_h2d, smb_d2h and smb_dptr
`define SMB_XF_TAG          9:0
`define SMB_XF_QID          17:10
`define SMB_XF_MOVE         18
`define SMB_XF_URGENT       19
`define SMB_XF_PSDT         21:20
`define SMB_XF_LBA4K        22
`define SMB_XF_PITYPE       24:23
`define SMB_XF_PRACT        25
`define SMB_XF_PRCHK        28:26
`define SMB_XF_BYTES        46:29
`define SMB_XF_OFFSET       64:47
`define SMB_XF_PRP1         128:65
`define SMB_XF_PRP2         192:129
`define SMB_XF_MPTR         256:193
`define SMB_XF_SRT          336:257
`define SMB_XF_APPTAG       352:337
`define SMB_XF_APPMASK      368:353
`define SMB_XF_TOTAL        386:369
`define SMB_XF_META         387
`define SMB_XF_TUPLE16      388
`define SMB_XF_PIF          390:389
`define SMB_XF_STS          397:391
`define SMB_XF_STC          398
`define SMB_XF_ZFILL        399
`define SMB_XF_RLEN         417:400
`define SMB_XF_W            418

// Copy record from smb_ctag to smb_copy, beside its transfer record
`define SMB_CP_SDLBA        63:0
`define SMB_CP_NR           71:64
`define SMB_CP_NSIDX        75:72
`define SMB_CP_PRINFOR      79:76
`define SMB_CP_STCR         80
`define SMB_CP_FMT1         81
`define SMB_CP_FUA          82
`define SMB_CP_W            83

// Range entry as kept in the range RAM
`define SMB_RG_SLBA         63:0
`define SMB_RG_NLB          79:64
`define SMB_RG_SRT          159:80
`define SMB_RG_APPTAG       175:160
`define SMB_RG_APPMASK      191:176
`define SMB_RG_W            192

// Page request from smb_dptr
`define SMB_PG_ADDR         63:0
`define SMB_PG_LEN          76:64
`define SMB_PG_OFFSET       94:77
`define SMB_PG_LAST         95
`define SMB_PG_ERR          96
`define SMB_PG_STATUS       107:97
`define SMB_PG_BUCKET       108
`define SMB_PG_META         109
`define SMB_PG_W            110

// Descriptor to the back end (m_desc_data)
`define SMB_DESC_TYPE       3:0
`define SMB_DESC_TAG        13:4
`define SMB_DESC_OPC        21:14
`define SMB_DESC_NSID       25:22
`define SMB_DESC_FUA        26
`define SMB_DESC_LBA4K      27
`define SMB_DESC_PITYPE     29:28
`define SMB_DESC_URGENT     30
`define SMB_DESC_SLBA       95:32
`define SMB_DESC_NLB        111:96
`define SMB_DESC_META       112
`define SMB_DESC_TUPLE16    113
`define SMB_DESC_PIF        115:114
`define SMB_DESC_STS        122:116
`define SMB_DESC_PIREMAP    123
`define SMB_DESC_COPY_STEP  124
`define SMB_DESC_COPY_NR    39:32
`define SMB_DESC_RANGE_IDX  21:14
`define SMB_DESC_ZDW        110:96
`define SMB_DESC_ZCDW13     127:111
`define SMB_DESC_BLOCKS     43:32
`define SMB_DESC_STATUS     58:48
`define SMB_DESC_SQID       39:32
`define SMB_DESC_CONSUMED   63:32
`define SMB_DT_CMD          4'd1
`define SMB_DT_DATA_DONE    4'd2
`define SMB_DT_ABORT_TAG    4'd3
`define SMB_DT_ABORT_SQ     4'd4
`define SMB_DT_QUIESCE      4'd5
`define SMB_DT_RANGE        4'd6

// Completion from the back end (s_cpl_data)
`define SMB_CPL_TAG         9:0
`define SMB_CPL_QUIESCE     10
`define SMB_CPL_STATUS      26:16
`define SMB_CPL_LBA         95:32
`define SMB_CPL_RLEN        95:32

// Error-log record
`define SMB_EV_CODE         7:0
`define SMB_EV_QID          15:8
`define SMB_EV_TAG          25:16
`define SMB_EV_INFO         63:32
`define SMB_EV_W            64
`define SMB_EVC_DB_INVALID_REG    8'h01
`define SMB_EVC_DB_INVALID_VALUE  8'h02
`define SMB_EVC_SQE_RETRY         8'h10
`define SMB_EVC_SQE_FATAL         8'h11
`define SMB_EVC_LIST_RETRY        8'h12
`define SMB_EVC_LIST_FAIL         8'h13
`define SMB_EVC_COPY_LIST_RETRY    8'h14
`define SMB_EVC_COPY_LIST_FAIL     8'h15
`define SMB_EVC_H2D_ROLLBACK      8'h20
`define SMB_EVC_H2D_FAIL          8'h21
`define SMB_EVC_HOST_WRITE_ERR    8'h22
`define SMB_EVC_DRAM_WRITE_ERR    8'h23
`define SMB_EVC_DRAM_READ_ERR     8'h24
`define SMB_EVC_PI_READ_ERR       8'h25
`define SMB_EVC_H2D_PI_ROLLBACK   8'h26
`define SMB_EVC_H2D_PI_FAIL       8'h27
`define SMB_EVC_COPY_PI_FAIL      8'h28
`define SMB_EVC_CQE_WRITE_ERR     8'h30
`define SMB_EVC_MSIX_WRITE_ERR    8'h31
`define SMB_EVC_BE_TIMEOUT        8'h40
`define SMB_EVC_CID_UNINDEXED     8'h41
`define SMB_EVC_PARITY            8'h50
`define SMB_EVC_ADMIT_ERROR       8'h60
`define SMB_EVC_ELOG_LOST         8'h7F

// Queue operations from firmware
`define SMB_QOP_W           3
`define SMB_QOP_CREATE_CQ   3'd1
`define SMB_QOP_CREATE_SQ   3'd2
`define SMB_QOP_DELETE_SQ   3'd3
`define SMB_QOP_DELETE_CQ   3'd4
`define SMB_QOPST_OK        3'd0
`define SMB_QOPST_INVALID_QID   3'd1
`define SMB_QOPST_INVALID_CQ    3'd2
`define SMB_QOPST_INVALID_SIZE  3'd3
`define SMB_QOPST_CQ_IN_USE     3'd4
`define SMB_QOPST_INVALID_VEC   3'd5
`define SMB_QOPST_CANCELLED     3'd6

// Namespace table entry (flattened per namespace)
`define SMB_NS_SIZE         63:0
`define SMB_NS_VALID        64
`define SMB_NS_LBA4K        65
`define SMB_NS_META         66
`define SMB_NS_PITYPE       68:67
`define SMB_NS_PIF          70:69
`define SMB_NS_STS          77:71
`define SMB_NS_TUPLE16      78
`define SMB_NS_ZONED        79
`define SMB_NS_ZSZE         85:80
`define SMB_NS_ZDES         93:86
`define SMB_NS_W            94

// Copy limits per namespace
`define SMB_CPT_MSSRL       15:0
`define SMB_CPT_MSRC        23:16
`define SMB_CPT_MCL         32:24
`define SMB_CPT_W           33
`define SMB_MCL_W           9

// NS table format word (APB, offset +8 of an entry)
`define SMB_NSF_VALID       0
`define SMB_NSF_LBA4K       1
`define SMB_NSF_MS          3:2
`define SMB_NSF_PITYPE      5:4
`define SMB_NSF_PIF         7:6
`define SMB_NSF_STS         14:8

// NS table zone word (APB, offset +0xC of an entry)
`define SMB_NSZ_ZONED       0
`define SMB_NSZ_ZSZE        13:8
`define SMB_NSZ_ZDES        23:16
`define SMB_ZASL_W          4
`define SMB_MS_NONE         2'd0
`define SMB_MS_8            2'd1
`define SMB_MS_16           2'd2

// BAR0 map (byte offsets)
`define SMB_BAR_CAP_LO      16'h0000
`define SMB_BAR_CAP_HI      16'h0004
`define SMB_BAR_VS          16'h0008
`define SMB_BAR_INTMS       16'h000C
`define SMB_BAR_INTMC       16'h0010
`define SMB_BAR_CC          16'h0014
`define SMB_BAR_CSTS        16'h001C
`define SMB_BAR_NSSR        16'h0020
`define SMB_BAR_AQA         16'h0024
`define SMB_BAR_ASQ_LO      16'h0028
`define SMB_BAR_ASQ_HI      16'h002C
`define SMB_BAR_ACQ_LO      16'h0030
`define SMB_BAR_ACQ_HI      16'h0034
`define SMB_BAR_DB_BASE     16'h1000
`define SMB_BAR_DB_END      16'h1408
`define SMB_BAR_MSIX_TABLE  16'h2000
`define SMB_BAR_MSIX_PBA    16'h3000
`define SMB_BAR_SIZE_SHIFT  14

// CAP and VS values
`define SMB_CAP_MQES        16'd16383
`define SMB_CAP_CQR         1'b1
`define SMB_CAP_AMS         2'b01
`define SMB_CAP_TO          8'd20
`define SMB_CAP_DSTRD       4'd0
`define SMB_CAP_CSS         8'h41
`define SMB_CAP_MPSMIN      4'd0
`define SMB_CAP_MPSMAX      4'd0
`define SMB_VS_VALUE        32'h0002_0000

// CC and CSTS fields
`define SMB_CC_EN           0
`define SMB_CC_CSS          6:4
`define SMB_CC_CSS_ALL      3'b110
`define SMB_CC_MPS          10:7
`define SMB_CC_AMS          13:11
`define SMB_CC_SHN          15:14
`define SMB_CC_IOSQES       19:16
`define SMB_CC_IOCQES       23:20
`define SMB_CSTS_RDY        0
`define SMB_CSTS_CFS        1
`define SMB_CSTS_SHST       3:2
`define SMB_AMS_RR          3'd0
`define SMB_AMS_WRR         3'd1
`define SMB_SHST_NORMAL     2'b00
`define SMB_SHST_BUSY       2'b01
`define SMB_SHST_DONE       2'b10

// APB map (byte offsets)
`define SMB_APB_ID              16'h0000
`define SMB_APB_IRQ_STATUS      16'h0004
`define SMB_APB_IRQ_ENABLE      16'h0008
`define SMB_APB_CTRL_STATUS     16'h000C
`define SMB_APB_QSC_DROP        16'h0010
`define SMB_APB_MBX_STATUS      16'h0100
`define SMB_APB_MBX_TAG         16'h0104
`define SMB_APB_MBX_POP         16'h0108
`define SMB_APB_MBX_SQE         16'h0140
`define SMB_APB_QOP_BASE_LO     16'h0200
`define SMB_APB_QOP_BASE_HI     16'h0204
`define SMB_APB_QOP_SIZE        16'h0208
`define SMB_APB_QOP_ATTR        16'h020C
`define SMB_APB_QOP_CMD         16'h0210
`define SMB_APB_QOP_STATUS      16'h0214
`define SMB_APB_NS_BASE         16'h0400
`define SMB_APB_DATA_BASE_LO    16'h0500
`define SMB_APB_DATA_BASE_HI    16'h0504
`define SMB_APB_META_BASE_LO    16'h0508
`define SMB_APB_META_BASE_HI    16'h050C
`define SMB_APB_PACE_DEPTH      16'h0510
`define SMB_APB_CMD_TIMEOUT     16'h0514
`define SMB_APB_SWEEP_INTERVAL  16'h0518
`define SMB_APB_ZASL            16'h051C
`define SMB_APB_COAL            16'h0520
`define SMB_APB_ARB             16'h0524
`define SMB_APB_COAL_DISABLE    16'h0530
`define SMB_APB_COPY_CTRL       16'h0540
`define SMB_APB_COPY_BASE       16'h0C00
`define SMB_APB_MOVE_TAG        16'h0600
`define SMB_APB_MOVE_OFFSET     16'h0604
`define SMB_APB_MOVE_LEN        16'h0608
`define SMB_APB_MOVE_CMD        16'h060C
`define SMB_APB_MOVE_DONE       16'h0610
`define SMB_APB_MOVE_BUFLEN     16'h0614
`define SMB_APB_CPL_TAG         16'h0700
`define SMB_APB_CPL_DW0         16'h0704
`define SMB_APB_CPL_STATUS      16'h0708
`define SMB_APB_ABORT_REQ       16'h0800
`define SMB_APB_ABORT_ANS       16'h0804
`define SMB_APB_ELOG_STATUS     16'h0900
`define SMB_APB_ELOG_DATA0      16'h0904
`define SMB_APB_ELOG_DATA1      16'h0908
`define SMB_APB_ELOG_POP        16'h090C

// Firmware interrupt causes (IRQ_STATUS bits)
`define SMB_IRQ_MBX         0
`define SMB_IRQ_MOVE_DONE   1
`define SMB_IRQ_ABORT_ANS   2
`define SMB_IRQ_ELOG        3
`define SMB_IRQ_QOP_DONE    4
`define SMB_IRQ_CC_CHANGE   5
`define SMB_IRQ_W           6

// COPY_CTRL fields
`define SMB_COPYC_EN        0
`define SMB_COPYC_FMT0      1
`define SMB_COPYC_FMT1      2

// Event and idle source indexes at smb_err
`define SMB_NSRC            10
`define SMB_SRC_QCTX        0
`define SMB_SRC_FETCH       1
`define SMB_SRC_CTAG        2
`define SMB_SRC_DPTR        3
`define SMB_SRC_H2D         4
`define SMB_SRC_D2H         5
`define SMB_SRC_CQ          6
`define SMB_SRC_BE          7
`define SMB_SRC_HIF         8
`define SMB_SRC_COPY        9

// Reset values of firmware settings
`define SMB_PACE_DEPTH_RESET    16'd32
`define SMB_APB_ID_VALUE        32'h534D_4201

`endif
