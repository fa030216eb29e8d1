// Back-end scheduler types

package bnv_sched_pkg;

  import bnv_pkg::*;

  // Command contexts and lookahead ring, the defaults of the unit's sizes
  localparam int unsigned CTX_NUM = 256;
  localparam int unsigned CTX_W = 8;
  localparam int unsigned RING_DEPTH = 128;
  localparam int unsigned UCNT_W = 9;

  // SQ deletion epoch carried by each context
  localparam int unsigned EPOCH_W = 4;

  // Data beats of a full unit
  localparam int unsigned UNIT_DATA_BEATS = 128;
  localparam int unsigned BEAT_IDX_W = 8;

  typedef enum logic [2:0] {
    CLS_READ    = 3'd0,
    CLS_VERIFY  = 3'd1,
    CLS_COMPARE = 3'd2,
    CLS_WRITE   = 3'd3,
    CLS_ZEROES  = 3'd4,
    CLS_FLUSH   = 3'd5,
    CLS_DSM     = 3'd6
  } cls_e;

  // Data path view of a unit, kept per slot
  typedef struct packed {
    cls_e                   cls;
    logic [UNIT_CNT_W-1:0]  nblocks;
    logic                   lbads4k;
    logic                   meta8;
    logic [1:0]             pi_type;
    logic [2:0]             prchk;
    logic                   pract;
    logic [2:0]             drb;
    logic                   dulbe;
    logic [UNIT_MASK_W-1:0] dealloc;
    logic [31:0]            reftag;
    logic [15:0]            apptag;
    logic [15:0]            appmask;
  } unit_dp_t;

  // Unit as produced by the splitter
  typedef struct packed {
    logic [CTX_W-1:0]   ctx;
    logic [TAG_W-1:0]   tag;
    logic [QID_W-1:0]   sqid;
    logic [EPOCH_W-1:0] epoch;
    logic [NS_W-1:0]    ns;
    logic [GLBA_W-1:0]  glba;
    logic [NLB_W-1:0]   first_block;
    logic               fua;
    logic               deac;
    unit_dp_t           dp;
  } unit_t;

  // Tracker fields of a unit, kept per slot
  typedef struct packed {
    logic [NS_W-1:0]       ns;
    logic [GLBA_W-1:0]     glba;
    logic [UNIT_CNT_W-1:0] nblocks;
    logic                  lbads4k;
    logic                  meta8;
    logic                  fua;
    logic                  deac;
  } unit_trk_t;

  // Dataset Management fields, kept per command context
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [7:0]       nr;
    logic             ad;
    logic             idr;
    logic             idw;
    logic [NS_W-1:0]  ns;
    ns_info_t         nsi;
  } dsm_info_t;

  // Slot bind record from the lookahead stage
  typedef struct packed {
    logic [SLOT_W-1:0]     slot;
    logic [GEN_W-1:0]      gen;
    logic [CTX_W-1:0]      ctx;
    logic [TAG_W-1:0]      tag;
    cls_e                  cls;
    logic                  drain;
    logic                  fill;
    logic                  pi;
    logic [UNIT_CNT_W-1:0] nblocks;
    logic                  lbads4k;
    logic                  meta8;
  } bind_t;

  // Unit finished, reported to the command context table
  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    status_t          status;
  } fin_t;

  // Unit work request picked from a slot bitmap
  typedef struct packed {
    logic [SLOT_W-1:0]     slot;
    logic [GEN_W-1:0]      gen;
    logic [UNIT_CNT_W-1:0] nblocks;
    logic                  lbads4k;
    logic                  meta8;
  } work_t;

  // Slot event with a status
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    status_t           status;
  } slot_evt_t;

  // Context word written at take
  typedef struct packed {
    logic [TAG_W-1:0]   tag;
    logic [QID_W-1:0]   sqid;
    logic [EPOCH_W-1:0] epoch;
  } ctx_info_t;

  // Units left when the split ended, and the status so far
  typedef struct packed {
    logic [UCNT_W-1:0] remaining;
    status_t           status;
  } ctx_end_t;

  // Units finished since the split ended, and the status so far
  typedef struct packed {
    logic [UCNT_W-1:0] finished;
    status_t           status;
  } ctx_fin_t;

  // Command end waiting for o_done
  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic [TAG_W-1:0] tag;
    status_t          status;
  } end_rec_t;

  // Data beats of a unit
  function automatic logic [BEAT_IDX_W-1:0] data_beats(input logic [UNIT_CNT_W-1:0] nblocks,
                                                       input logic lbads4k);
    return lbads4k ? BEAT_IDX_W'(UNIT_DATA_BEATS) : {nblocks[3:0], 4'b0000};
  endfunction

  // Metadata beats of a unit
  function automatic logic [1:0] meta_beats(input logic [UNIT_CNT_W-1:0] nblocks,
                                            input logic lbads4k, input logic meta8);
    if (!meta8) begin
      return 2'd0;
    end
    return lbads4k ? 2'd1 : 2'((nblocks + UNIT_CNT_W'(3)) >> 2);
  endfunction

  // Valid blocks of a unit
  function automatic logic [UNIT_MASK_W-1:0] block_mask(input logic [UNIT_CNT_W-1:0] nblocks);
    logic [UNIT_MASK_W-1:0] mask;
    for (int i = 0; i < UNIT_MASK_W; i++) begin
      mask[i] = (UNIT_CNT_W'(i) < nblocks);
    end
    return mask;
  endfunction

endpackage
