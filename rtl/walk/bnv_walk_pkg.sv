// Walker internal types

package bnv_walk_pkg;

  import bnv_pkg::*;

  localparam int unsigned ADDR_W = HOST_ADDR_W;
  localparam int unsigned OFF_W = 32;
  localparam int unsigned ULEN_W = 16;
  localparam int unsigned AUX_CNT_W = 28;
  localparam int unsigned ENT_CNT_W = 3;
  localparam int unsigned EXT_FIFO_DEPTH = 32;
  localparam int unsigned UNIT_FIFO_DEPTH = 8;
  localparam int unsigned EXT_CNT_W = 6;
  localparam int unsigned PAGE_W = 12;
  localparam int unsigned DESC_W = 128;
  localparam int unsigned QWORD_W = 64;
  localparam int unsigned META_LEN_W = 7;
  localparam int unsigned SGL_BLOCK_BEATS = 16;
  localparam int unsigned SGL_BLOCK_W = $clog2(SGL_BLOCK_BEATS);
  localparam int unsigned SGL_FRAMES = 4;
  localparam int unsigned FRAME_W = $clog2(SGL_FRAMES);


  // Per-tag walk state, written at dispatch and updated as units are walked
  typedef struct packed {
    logic [1:0]           psdt;
    logic [ADDR_W-1:0]    dptr1;
    logic [ADDR_W-1:0]    dptr2;
    logic [ADDR_W-1:0]    mptr;
    logic                 lbads4k;
    logic                 host_meta;
    logic                 ext_lba;
    logic [NLB_W-1:0]     nlb;
    logic                 dsm;
    logic [7:0]           dsm_nr;
    logic [ADDR_W-1:0]    aux_addr;
    logic [AUX_CNT_W-1:0] aux_count;
    logic                 aux_flag;
    logic                 failed;
    logic [1:0]           fail_code;
  } walk_state_t;

  // Walk failure kept in the walk state, coded to keep the RAM word narrow
  localparam logic [1:0] FAIL_XFER = 2'd0;
  localparam logic [1:0] FAIL_DESC = 2'd1;
  localparam logic [1:0] FAIL_LEN = 2'd2;
  localparam logic [1:0] FAIL_TYPE = 2'd3;

  function automatic logic [1:0] fail_encode(input status_t status);
    if (status == ST_INVALID_SGL_DESC) begin
      return FAIL_DESC;
    end else if (status == ST_DATA_SGL_LEN) begin
      return FAIL_LEN;
    end else if (status == ST_SGL_TYPE) begin
      return FAIL_TYPE;
    end
    return FAIL_XFER;
  endfunction

  function automatic status_t fail_decode(input logic [1:0] code);
    case (code)
      FAIL_DESC: return ST_INVALID_SGL_DESC;
      FAIL_LEN:  return ST_DATA_SGL_LEN;
      FAIL_TYPE: return ST_SGL_TYPE;
      default:   return ST_DATA_XFER_ERROR;
    endcase
  endfunction

  // SGL position carried between units of one command
  typedef struct packed {
    logic [DESC_W-1:0]    desc;
    logic [ADDR_W-1:0]    next_addr;
    logic [AUX_CNT_W-1:0] remaining;
    logic                 seg_last;
    logic                 failed;
    status_t              status;
  } sgl_pos_t;

  // Unit handed from the front end to the resolver
  typedef struct packed {
    logic [TAG_W-1:0]      tag;
    logic [SLOT_W-1:0]     slot;
    logic                  c2h;
    logic                  lbads4k;
    logic                  ext;
    logic                  sep_meta;
    logic                  sgl;
    logic                  err;
    status_t               status;
    logic [ULEN_W-1:0]     len;
    logic [PAGE_W-1:0]     page_off;
    logic [ADDR_W-1:0]     prp1;
    logic [ADDR_W-1:0]     prp2;
    logic                  use_prp1;
    logic                  use_prp2;
    logic                  direct;
    logic                  bucket;
    logic [1:0]            first_qword;
    logic [ENT_CNT_W-1:0]  read1_entries;
    logic                  chain;
    logic [ENT_CNT_W-1:0]  read2_entries;
    logic [ADDR_W-1:0]     meta_addr;
    logic [META_LEN_W-1:0] meta_len;
    logic [EXT_CNT_W-1:0]  reserve;
  } walk_unit_t;

  // Host extent of one unit, in data space order
  // A failure record ends a streamed unit early and carries its status in addr.
  typedef struct packed {
    logic [ADDR_W-1:0] addr;
    logic [ULEN_W-1:0] len;
    logic              bucket;
    logic              meta;
    logic              last;
    logic              fail;
  } walk_ext_t;

  // Resolved unit handed to the segmenter
  typedef struct packed {
    logic [TAG_W-1:0]     tag;
    logic [SLOT_W-1:0]    slot;
    logic                 c2h;
    logic                 lbads4k;
    logic                 ext;
    logic                 err;
    status_t              status;
    logic [EXT_CNT_W-1:0] ext_count;
    logic                 stream;
  } walk_done_t;

endpackage
