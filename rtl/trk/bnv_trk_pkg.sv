// Allocation tracker internal types

package bnv_trk_pkg;

  import bnv_pkg::*;

  // Bitmap geometry
  localparam int unsigned LINE_BITS = 256;
  localparam int unsigned LINE_SHIFT = 8;
  localparam int unsigned LINE_IDX_W = GLBA_W - LINE_SHIFT;
  localparam int unsigned L3_BITS = 4096;
  localparam int unsigned L3_LINES = L3_BITS / LINE_BITS;
  localparam int unsigned END_W = GLBA_W + 1;
  localparam int unsigned BIT_W = 8;
  localparam int unsigned BIT_END_W = 9;

  // Search for the largest end under a split, bits a cycle and cycles in each table group
  localparam int unsigned MAX_BITS = 5;
  localparam int unsigned MAX_STEPS = (END_W + MAX_BITS - 1) / MAX_BITS;

  // Insert numbers that tie a table entry to its deallocate, from a wrapping counter. At most
  // seven inserts wait for the back end, so the numbers of those never repeat.
  localparam int unsigned DEALLOC_SEQ_W = 4;
  localparam int unsigned DEALLOC_SEQS = 1 << DEALLOC_SEQ_W;

  // Fixed byte offsets of each level from BITMAP_BASE
  localparam logic [DRAM_ADDR_W-1:0] L0_OFFSET = 40'h00_0400_0000;
  localparam logic [DRAM_ADDR_W-1:0] L1_OFFSET = 40'h00_0100_0000;
  localparam logic [DRAM_ADDR_W-1:0] L2_OFFSET = 40'h00_0010_0000;
  localparam logic [DRAM_ADDR_W-1:0] L3_OFFSET = 40'h00_0000_0000;

  // Cache geometry, of which the set count is the default of the cache parameter SETS
  localparam int unsigned CACHE_WAYS = 4;
  localparam int unsigned CACHE_SETS = 64;
  localparam int unsigned WAY_W = 2;

  // Parked operations, line reads in flight and the operations waiting for the compare stage,
  // all defaults of cache parameters
  localparam int unsigned CACHE_PARK_DEPTH = 48;
  localparam int unsigned CACHE_MISS_IDS = 48;
  localparam int unsigned CACHE_WAIT_DEPTH = 28;
  localparam logic [DRAM_ID_W-1:0] RELOAD_ID_BASE = 6'd48;

  // Retries of a failed bitmap line write, and failed lines remembered, both defaults of the DRAM
  // master's parameters
  localparam int unsigned DRAM_WR_RETRIES = 4;
  localparam int unsigned DRAM_FAIL_LINES = 4;

  // Pipeline operations
  typedef enum logic [2:0] {
    POP_LOOKUP  = 3'd0,
    POP_READ    = 3'd1,
    POP_MARK    = 3'd2,
    POP_FLUSH   = 3'd3,
    POP_INSERT  = 3'd4,
    POP_STEP    = 3'd5,
    POP_RELOAD  = 3'd6,
    POP_FWFLUSH = 3'd7
  } pop_e;

  typedef struct packed {
    pop_e                  kind;
    logic [UNIT_ID_W-1:0]  uid;
    logic [SLOT_W-1:0]     slot;
    logic [GEN_W-1:0]      gen;
    logic [NS_W-1:0]       ns;
    logic [GLBA_W-1:0]     glba;
    logic [END_W-1:0]      glba_end;
    logic [31:0]           len;
    logic [UNIT_CNT_W-1:0] nblocks;
    logic                  lbads4k;
    logic                  meta8;
    logic                  fua;
    logic                  deac;
    logic                  drain;
    logic [PT_IDX_W-1:0]   entry;
  } pop_t;

  // Walker line operation computed from one entry
  typedef struct packed {
    logic [1:0]            level;
    logic [LINE_IDX_W-1:0] line;
    logic [BIT_W-1:0]      lo;
    logic [BIT_END_W-1:0]  hi;
    logic [GLBA_W-1:0]     new_start;
    logic [END_W-1:0]      new_end;
    logic                  retire;
    logic                  live;
  } step_t;

  // Operation handed from the table stage to the bitmap stage
  typedef struct packed {
    pop_e                   kind;
    logic [UNIT_ID_W-1:0]   uid;
    logic [SLOT_W-1:0]      slot;
    logic [GLBA_W-1:0]      glba;
    logic [UNIT_CNT_W-1:0]  nblocks;
    logic [UNIT_MASK_W-1:0] tmask;
    logic                   drain;
    logic                   respond;
    logic [1:0]             level;
    logic [LINE_IDX_W-1:0]  line;
    logic [BIT_W-1:0]       lo;
    logic [BIT_END_W-1:0]   hi;
  } cop_t;

  // Back-end queue entry
  typedef struct packed {
    be_req_t              req;
    logic                 respond;
    logic                 dealloc;
    trk_op_e              op;
    logic [UNIT_ID_W-1:0] uid;
  } breq_t;

  // Answer waiting for the DRAM writes before it
  typedef struct packed {
    logic [UNIT_ID_W-1:0] uid;
    logic [SLOT_W-1:0]    slot;
    logic                 respond;
    logic                 mark;
    logic [15:0]          seq;
  } ack_t;

  // Line address of a bitmap line
  function automatic logic [DRAM_ADDR_W-1:0] line_addr(input logic [DRAM_ADDR_W-1:0] base,
                                                       input logic [1:0] level,
                                                       input logic [LINE_IDX_W-1:0] line);
    logic [DRAM_ADDR_W-1:0] offset;
    case (level)
      2'd0: offset = L0_OFFSET;
      2'd1: offset = L1_OFFSET;
      2'd2: offset = L2_OFFSET;
      default: offset = L3_OFFSET;
    endcase
    return base + offset + DRAM_ADDR_W'({line, 5'b0});
  endfunction

  // Thermometer of the bits in [lo, hi) of a line
  function automatic logic [LINE_BITS-1:0] range_bits(input logic [BIT_W-1:0] lo,
                                                      input logic [BIT_END_W-1:0] hi);
    logic [LINE_BITS-1:0] result;
    for (int i = 0; i < LINE_BITS; i++) begin
      result[i] = (BIT_END_W'(i) >= BIT_END_W'(lo)) && (BIT_END_W'(i) < hi);
    end
    return result;
  endfunction

  // Helpers read only some fields of their arguments
  /* verilator lint_off UNUSEDSIGNAL */

  function automatic logic [LINE_IDX_W-1:0] path_line(input logic [GLBA_W-1:0] glba,
                                                      input logic [1:0] level);
    case (level)
      2'd0: return LINE_IDX_W'(glba >> 8);
      2'd1: return LINE_IDX_W'(glba >> 16);
      default: return LINE_IDX_W'(glba >> 24);
    endcase
  endfunction

  // Line of each level an operation uses
  function automatic logic [LINE_IDX_W-1:0] op_line(input cop_t op, input logic [1:0] level);
    return (op.kind == POP_STEP) ? op.line : path_line(op.glba, level);
  endfunction

  // Level 3 line an operation reads or writes
  function automatic logic [3:0] op_top_line(input cop_t op);
    return (op.kind == POP_STEP) ? op.line[3:0] : op.glba[35:32];
  endfunction

  function automatic logic op_writes_top(input cop_t op);
    return (op.kind == POP_MARK) || ((op.kind == POP_STEP) && (op.level == 2'd3));
  endfunction

  function automatic logic op_writes_lines(input cop_t op);
    return (op.kind == POP_MARK) || (op.kind == POP_STEP);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
