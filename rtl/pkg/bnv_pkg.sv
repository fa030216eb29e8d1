// Babaco-NVMe shared types

package bnv_pkg;

  // Queues and commands
  localparam int unsigned NUM_QUEUES = 129;
  localparam int unsigned QID_W = 8;
  localparam int unsigned QPTR_W = 16;
  localparam int unsigned NUM_TAGS = 4096;
  localparam int unsigned TAG_W = 12;
  localparam int unsigned FETCH_MAX = 8;
  localparam int unsigned FETCH_CNT_W = 4;
  localparam int unsigned FETCH_ENTRIES = 32;
  localparam int unsigned FETCH_ENTRY_W = 5;
  localparam int unsigned SQE_W = 512;
  localparam int unsigned CID_W = 16;

  // Namespaces and blocks
  localparam int unsigned NUM_NS = 32;
  localparam int unsigned NS_W = 5;
  localparam int unsigned LBA_W = 64;
  localparam int unsigned NLB_W = 16;
  localparam int unsigned GLBA_W = 36;
  localparam int unsigned NSZE_W = 40;
  // A namespace write count advances at most once for each command that waits in the dispatch
  // queue, so one bit more than the tag index keeps a waiting command's count from coming back
  localparam int unsigned NS_EPOCH_W = TAG_W + 1;
  localparam int unsigned UNIT_BLOCKS = 8;
  localparam int unsigned UNIT_MASK_W = 8;
  localparam int unsigned UNIT_CNT_W = 4;
  localparam int unsigned UNIT_ID_W = 10;

  // Data buffer
  localparam int unsigned NUM_SLOTS = 128;
  localparam int unsigned SLOT_W = 7;
  localparam int unsigned GEN_W = 4;
  localparam int unsigned BEAT_BYTES = 32;
  localparam int unsigned DATA_W = 256;
  localparam int unsigned SLOT_DATA_WORDS = 128;
  localparam int unsigned SLOT_META_WORDS = 2;
  localparam int unsigned SLOT_WORDS = 130;
  localparam int unsigned WORD_W = 8;
  localparam int unsigned SLOT_BYTE_W = 13;
  localparam int unsigned META_WORD_BASE = 128;

  // Host AXI master
  localparam int unsigned HOST_ADDR_W = 64;
  localparam int unsigned HOST_DATA_W = 256;
  localparam int unsigned HOST_STRB_W = 32;
  localparam int unsigned HOST_ID_W = 8;
  localparam int unsigned HOST_RD_TAGS = 128;
  localparam int unsigned HOST_RD_MAX_BYTES = 512;
  localparam int unsigned HOST_PAGE_BYTES = 4096;
  localparam int unsigned RD_LEN_W = 10;
  localparam int unsigned SEG_LEN_W = 13;

  // BAR0 AXI slave
  localparam int unsigned BAR_ADDR_W = 14;
  localparam int unsigned BAR_DATA_W = 64;
  localparam int unsigned BAR_STRB_W = 8;
  localparam int unsigned BAR_ID_W = 8;

  // DRAM AXI master
  localparam int unsigned DRAM_ADDR_W = 40;
  localparam int unsigned DRAM_DATA_W = 256;
  localparam int unsigned DRAM_STRB_W = 32;
  localparam int unsigned DRAM_ID_W = 6;

  // Firmware AXI4-Lite slave and configuration bus
  localparam int unsigned FW_ADDR_W = 16;
  localparam int unsigned FW_DATA_W = 32;
  localparam int unsigned CFG_ADDR_W = 16;
  localparam int unsigned CFG_DATA_W = 32;

  // MSI-X
  localparam int unsigned MSIX_VECTORS = 129;
  localparam int unsigned VEC_W = 8;

  // Allocation tracker
  localparam int unsigned PT_ENTRIES = 256;
  localparam int unsigned PT_IDX_W = 8;
  localparam int unsigned DSM_RANGES = 256;

  // Clock-derived constants
  localparam int unsigned CYCLES_PER_100US = 57500;

  // Firmware port address map (byte addresses)
  localparam logic [CFG_ADDR_W-1:0] FW_REGS_BASE = 16'h0000;
  localparam logic [CFG_ADDR_W-1:0] FW_VAL_BASE = 16'h0100;
  localparam logic [CFG_ADDR_W-1:0] FW_SCHED_BASE = 16'h0140;
  localparam logic [CFG_ADDR_W-1:0] FW_EXC_BASE = 16'h0180;
  localparam logic [CFG_ADDR_W-1:0] FW_CPL_BASE = 16'h01C0;
  localparam logic [CFG_ADDR_W-1:0] FW_TRK_BASE = 16'h0200;
  localparam logic [CFG_ADDR_W-1:0] FW_SQT_BASE = 16'h1000;
  localparam logic [CFG_ADDR_W-1:0] FW_CQT_BASE = 16'h2000;
  localparam logic [CFG_ADDR_W-1:0] FW_NST_BASE = 16'h3000;

  // Opcodes
  localparam logic [7:0] OPC_FLUSH = 8'h00;
  localparam logic [7:0] OPC_WRITE = 8'h01;
  localparam logic [7:0] OPC_READ = 8'h02;
  localparam logic [7:0] OPC_COMPARE = 8'h05;
  localparam logic [7:0] OPC_WRITE_ZEROES = 8'h08;
  localparam logic [7:0] OPC_DSM = 8'h09;
  localparam logic [7:0] OPC_VERIFY = 8'h0C;

  // Completion status
  typedef struct packed {
    logic       dnr;
    logic       more;
    logic [2:0] sct;
    logic [7:0] sc;
  } status_t;

  localparam status_t ST_SUCCESS = '{dnr: 1'b0, more: 1'b0, sct: 3'h0, sc: 8'h00};
  localparam status_t ST_INVALID_OPCODE = '{dnr: 1'b1, more: 1'b0, sct: 3'h0, sc: 8'h01};
  localparam status_t ST_INVALID_FIELD = '{dnr: 1'b1, more: 1'b0, sct: 3'h0, sc: 8'h02};
  localparam status_t ST_CID_CONFLICT = '{dnr: 1'b1, more: 1'b0, sct: 3'h0, sc: 8'h03};
  localparam status_t ST_DATA_XFER_ERROR = '{dnr: 1'b0, more: 1'b0, sct: 3'h0, sc: 8'h04};
  localparam status_t ST_INTERNAL_ERROR = '{dnr: 1'b0, more: 1'b0, sct: 3'h0, sc: 8'h06};
  localparam status_t ST_ABORT_REQ = '{dnr: 1'b0, more: 1'b0, sct: 3'h0, sc: 8'h07};
  localparam status_t ST_ABORT_SQ_DEL = '{dnr: 1'b0, more: 1'b0, sct: 3'h0, sc: 8'h08};
  localparam status_t ST_INVALID_NS = '{dnr: 1'b1, more: 1'b0, sct: 3'h0, sc: 8'h0B};
  localparam status_t ST_INVALID_PRP_OFFSET = '{dnr: 1'b1, more: 1'b0, sct: 3'h0, sc: 8'h13};
  localparam status_t ST_INVALID_SGL_DESC = '{dnr: 1'b1, more: 1'b0, sct: 3'h0, sc: 8'h0D};
  localparam status_t ST_DATA_SGL_LEN = '{dnr: 1'b1, more: 1'b0, sct: 3'h0, sc: 8'h0F};
  localparam status_t ST_SGL_TYPE = '{dnr: 1'b1, more: 1'b0, sct: 3'h0, sc: 8'h11};
  localparam status_t ST_LBA_RANGE = '{dnr: 1'b1, more: 1'b0, sct: 3'h0, sc: 8'h80};
  localparam status_t ST_NS_NOT_READY = '{dnr: 1'b0, more: 1'b0, sct: 3'h0, sc: 8'h82};
  localparam status_t ST_DSM_CONFLICT = '{dnr: 1'b1, more: 1'b0, sct: 3'h1, sc: 8'h80};
  localparam status_t ST_DSM_READ_ONLY = '{dnr: 1'b1, more: 1'b0, sct: 3'h1, sc: 8'h82};
  localparam status_t ST_DSM_SIZE_LIMIT = '{dnr: 1'b1, more: 1'b0, sct: 3'h1, sc: 8'h83};
  localparam status_t ST_WRITE_FAULT = '{dnr: 1'b0, more: 1'b0, sct: 3'h2, sc: 8'h80};
  localparam status_t ST_UNRECOVERED_READ = '{dnr: 1'b0, more: 1'b0, sct: 3'h2, sc: 8'h81};
  localparam status_t ST_GUARD_ERROR = '{dnr: 1'b1, more: 1'b0, sct: 3'h2, sc: 8'h82};
  localparam status_t ST_APPTAG_ERROR = '{dnr: 1'b1, more: 1'b0, sct: 3'h2, sc: 8'h83};
  localparam status_t ST_REFTAG_ERROR = '{dnr: 1'b1, more: 1'b0, sct: 3'h2, sc: 8'h84};
  localparam status_t ST_COMPARE_FAILURE = '{dnr: 1'b1, more: 1'b0, sct: 3'h2, sc: 8'h85};
  localparam status_t ST_DEALLOCATED = '{dnr: 1'b1, more: 1'b0, sct: 3'h2, sc: 8'h87};

  // Controller state from the register file
  typedef struct packed {
    logic enable;
    logic stop;
    logic clear;
    logic shutdown;
    logic flush;
    logic ready;
  } ctrl_t;

  // Configuration bus from the register file
  typedef struct packed {
    logic [CFG_ADDR_W-1:0] addr;
    logic [CFG_DATA_W-1:0] data;
  } cfg_wr_t;

  // Namespace attributes carried with each command
  typedef struct packed {
    logic [NSZE_W-1:0] nsze;
    logic [GLBA_W-1:0] base;
    logic              lbads4k;
    logic              meta8;
    logic              ext_lba;
    logic [1:0]        pi_type;
    logic              pi_first;
    logic [2:0]        drb;
    logic              dulbe;
  } ns_info_t;

  // Count of writes to a namespace entry
  typedef logic [NS_EPOCH_W-1:0] epoch_t;

  // Validated command at the validator output
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [QID_W-1:0] sqid;
    logic [CID_W-1:0] cid;
    logic [7:0]       opcode;
    logic [NS_W-1:0]  ns;
    logic             ns_all;
    logic [LBA_W-1:0] slba;
    logic [NLB_W-1:0] nlb;
    logic [1:0]       psdt;
    logic [63:0]      dptr1;
    logic [63:0]      dptr2;
    logic [63:0]      mptr;
    logic             fua;
    logic             deac;
    logic             pract;
    logic [2:0]       prchk;
    logic [31:0]      eilbrt;
    logic [15:0]      elbat;
    logic [15:0]      elbatm;
    logic [7:0]       dsm_nr;
    logic             dsm_ad;
    logic             dsm_idw;
    logic             dsm_idr;
    ns_info_t         nsi;
    epoch_t           ns_epoch;
  } cmd_t;

  // Fields the scheduler reads at dispatch, one dispatch queue entry. Only the low
  // GLBA_W bits of SLBA are kept, because the scheduler adds them to the namespace base.
  typedef struct packed {
    logic [TAG_W-1:0]  tag;
    logic [QID_W-1:0]  sqid;
    logic [7:0]        opcode;
    logic [NS_W-1:0]   ns;
    logic              ns_all;
    epoch_t            ns_epoch;
    logic [GLBA_W-1:0] slba;
    logic [NLB_W-1:0]  nlb;
    logic              fua;
    logic              deac;
    logic              pract;
    logic [2:0]        prchk;
    logic [31:0]       eilbrt;
    logic [15:0]       elbat;
    logic [15:0]       elbatm;
    logic [7:0]        dsm_nr;
    logic              dsm_ad;
    logic              dsm_idw;
    logic              dsm_idr;
  } disp_cmd_t;

  // Dispatched command with the namespace entry read at the dispatch queue output
  typedef struct packed {
    disp_cmd_t cmd;
    ns_info_t  nsi;
  } disp_t;

  // Completion record for the completion engine
  typedef struct packed {
    logic [QID_W-1:0] sqid;
    logic [CID_W-1:0] cid;
    status_t          status;
    logic [31:0]      dw0;
  } cpl_t;

  // Command end reported to the command table
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    status_t          status;
    logic [31:0]      dw0;
  } done_t;

  // Cancel request from the command table to the scheduler
  typedef struct packed {
    logic             by_sq;
    logic [TAG_W-1:0] tag;
    logic [QID_W-1:0] sqid;
    status_t          status;
  } cancel_req_t;

  typedef enum logic [1:0] {
    CANCEL_ABSENT,
    CANCEL_DONE,
    CANCEL_STARTED
  } cancel_rsp_e;

  // Error log record for firmware
  typedef struct packed {
    logic [QID_W-1:0] sqid;
    logic [CID_W-1:0] cid;
    status_t          status;
    logic [NS_W-1:0]  ns;
    logic [LBA_W-1:0] lba;
  } err_rec_t;

  // Kind of a posted host write, as the error log names it
  typedef enum logic [1:0] {
    HWR_NONE = 2'd0,
    HWR_DATA = 2'd1,
    HWR_CQE  = 2'd2,
    HWR_MSIX = 2'd3
  } hwr_kind_e;

  // Host write held from AW to B. A data burst keeps its address (bits 63:5),
  // a CQE or message keeps {index, sqid, cid} in the low 32 bits.
  localparam int unsigned HWR_INFO_W = HOST_ADDR_W - 5;

  typedef struct packed {
    hwr_kind_e             kind;
    logic [HWR_INFO_W-1:0] info;
  } hwr_id_t;

  // Error log entry
  typedef struct packed {
    err_rec_t         rec;
    hwr_kind_e        kind;
    logic [QID_W-1:0] index;
  } log_rec_t;

  // Asynchronous event sources, one pulse each
  typedef struct packed {
    logic inv_sq_db;
    logic inv_cq_db;
    logic stale_be_rsp;
    logic stale_be_data;
    logic stale_host_rsp;
    logic stale_dram_rsp;
    logic host_wr_err;
    logic host_fetch_err;
    logic dram_err;
    logic be_timeout;
  } exc_evt_t;

  // Doorbells
  typedef struct packed {
    logic [QID_W-1:0]  qid;
    logic [QPTR_W-1:0] value;
  } db_t;

  // Fetched submission entry
  typedef struct packed {
    logic [QID_W-1:0] sqid;
    logic [SQE_W-1:0] sqe;
  } sqe_t;

  // SQ head report for CQE builds
  typedef struct packed {
    logic [QID_W-1:0]  sqid;
    logic [QPTR_W-1:0] head;
  } sq_head_t;

  // CQ entry reservation before a fetch
  typedef struct packed {
    logic [QID_W-1:0]       cqid;
    logic [FETCH_CNT_W-1:0] count;
  } cq_res_t;

  // Host read client request and return beat
  typedef struct packed {
    logic [HOST_ADDR_W-1:0] addr;
    logic [RD_LEN_W-1:0]    len;
  } host_rd_req_t;

  typedef struct packed {
    logic [HOST_DATA_W-1:0] data;
    logic                   last;
    logic                   err;
  } host_rd_beat_t;

  // DMA segment between a slot and host memory
  typedef struct packed {
    logic                   c2h;
    logic                   bucket;
    logic [HOST_ADDR_W-1:0] addr;
    logic [SEG_LEN_W-1:0]   len;
    logic [SLOT_W-1:0]      slot;
    logic [SLOT_BYTE_W-1:0] slot_off;
    logic [TAG_W-1:0]       tag;
    logic                   last;
  } seg_t;

  // Unit transfer events from the DMA
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [TAG_W-1:0]  tag;
    logic              err;
  } xfer_evt_t;

  // Posted write from the completion engine, with the CQ number of a CQE or the
  // vector of a message in index
  typedef struct packed {
    logic [HOST_ADDR_W-1:0] addr;
    logic [127:0]           data;
    logic                   msix;
    logic [QID_W-1:0]       index;
  } cpl_wr_t;

  // Walker context written when the command is validated
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [1:0]       psdt;
    logic [63:0]      dptr1;
    logic [63:0]      dptr2;
    logic [63:0]      mptr;
    logic             lbads4k;
    logic             host_meta;
    logic             ext_lba;
    logic [NLB_W-1:0] nlb;
    logic             dsm;
    logic [7:0]       dsm_nr;
  } walk_ctx_t;

  // Unit transfer request to the walker
  typedef struct packed {
    logic [TAG_W-1:0]      tag;
    logic [SLOT_W-1:0]     slot;
    logic                  c2h;
    logic [NLB_W-1:0]      first_block;
    logic [UNIT_CNT_W-1:0] nblocks;
  } xfer_req_t;

  typedef struct packed {
    logic [TAG_W-1:0]  tag;
    logic [SLOT_W-1:0] slot;
    status_t           status;
  } xfer_err_t;

  // Data buffer ports
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [WORD_W-1:0] word;
    logic [DATA_W-1:0] data;
    logic              last;
  } buf_wr_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [WORD_W-1:0] word;
  } buf_rd_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [GEN_W-1:0]  gen;
  } slot_t;

  // Back-end request stream
  typedef enum logic [1:0] {
    BE_READ = 2'd0,
    BE_WRITE = 2'd1,
    BE_FLUSH = 2'd2,
    BE_DEALLOC = 2'd3
  } be_op_e;

  typedef struct packed {
    be_op_e            op;
    logic [SLOT_W-1:0] slot;
    logic [GEN_W-1:0]  gen;
    logic [NS_W-1:0]   ns;
    logic [GLBA_W-1:0] glba;
    logic [31:0]       nblocks;
    logic              lbads4k;
    logic              meta8;
    logic              fua;
    logic              deac;
  } be_req_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [GEN_W-1:0]  gen;
    logic [DATA_W-1:0] data;
    logic              last;
    logic              poison;
  } be_wbeat_t;

  typedef struct packed {
    logic [SLOT_W-1:0]      slot;
    logic [GEN_W-1:0]       gen;
    logic [DATA_W-1:0]      data;
    logic                   last;
    logic [UNIT_MASK_W-1:0] nodata;
  } be_rbeat_t;

  localparam logic [1:0] BE_ST_OK = 2'd0;
  localparam logic [1:0] BE_ST_MEDIA = 2'd1;
  localparam logic [1:0] BE_ST_INTERNAL = 2'd2;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [GEN_W-1:0]  gen;
    logic [1:0]        status;
  } be_rsp_t;

  // Allocation tracker unit operations
  typedef enum logic [1:0] {
    TRK_LOOKUP = 2'd0,
    TRK_READ   = 2'd1,
    TRK_MARK   = 2'd2,
    TRK_FLUSH  = 2'd3
  } trk_op_e;

  typedef struct packed {
    trk_op_e               op;
    logic [UNIT_ID_W-1:0]  uid;
    logic [SLOT_W-1:0]     slot;
    logic [GEN_W-1:0]      gen;
    logic [NS_W-1:0]       ns;
    logic [GLBA_W-1:0]     glba;
    logic [UNIT_CNT_W-1:0] nblocks;
    logic                  lbads4k;
    logic                  meta8;
    logic                  fua;
    logic                  deac;
    logic                  drain;
  } trk_op_t;

  typedef struct packed {
    trk_op_e                op;
    logic [UNIT_ID_W-1:0]   uid;
    logic [SLOT_W-1:0]      slot;
    logic [UNIT_MASK_W-1:0] dealloc;
    logic                   err;
  } trk_rsp_t;

  // Dataset Management job and result
  typedef struct packed {
    logic [TAG_W-1:0]  tag;
    logic [SLOT_W-1:0] slot;
    logic [GEN_W-1:0]  gen;
    logic [7:0]        nr;
    logic              ad;
    logic              idr;
    logic              idw;
    logic [NS_W-1:0]   ns;
    ns_info_t          nsi;
  } dsm_job_t;

  typedef struct packed {
    logic [TAG_W-1:0]  tag;
    logic [SLOT_W-1:0] slot;
    status_t           status;
  } dsm_done_t;

  // Hint queue record
  typedef struct packed {
    logic [NS_W-1:0]  ns;
    logic [LBA_W-1:0] slba;
    logic [31:0]      nlb;
    logic [31:0]      cattr;
    logic             ad;
    logic             idr;
    logic             idw;
  } hint_t;

  // Slot trace events
  typedef struct packed {
    logic              release_evt;
    logic [TAG_W-1:0]  tag;
    logic [SLOT_W-1:0] slot;
  } trace_t;

  // BAR0 access to the MSI-X table and PBA
  typedef struct packed {
    logic                  write;
    logic [12:0]           addr;
    logic [BAR_DATA_W-1:0] wdata;
    logic [BAR_STRB_W-1:0] wstrb;
  } msix_acc_t;

  // Admin completion from firmware
  typedef struct packed {
    logic [CID_W-1:0] cid;
    status_t          status;
    logic [31:0]      dw0;
    logic [31:0]      dw1;
  } acpl_t;

  // Protection engine context, one per unit, and result
  typedef enum logic [1:0] {
    PI_PASS   = 2'd0,
    PI_CHECK  = 2'd1,
    PI_INSERT = 2'd2
  } pi_mode_e;

  typedef struct packed {
    logic [SLOT_W-1:0]      slot;
    pi_mode_e               mode;
    logic [1:0]             pi_type;
    logic                   lbads4k;
    logic [UNIT_CNT_W-1:0]  nblocks;
    logic [2:0]             prchk;
    logic [31:0]            reftag;
    logic [15:0]            apptag;
    logic [15:0]            appmask;
    logic [UNIT_MASK_W-1:0] skip;
  } pi_ctx_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    status_t           status;
  } pi_res_t;

endpackage
