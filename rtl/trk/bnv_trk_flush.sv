// Bitmap cache write-back, drain and reload

module bnv_trk_flush
  import bnv_pkg::*;
  import bnv_trk_pkg::*;
#(
    parameter  int unsigned SETS     = CACHE_SETS,
    localparam int unsigned SET_BITS = $clog2(SETS),
    localparam int unsigned LINES    = CACHE_WAYS * SETS,
    localparam int unsigned LINE_W   = SET_BITS + WAY_W
) (
    input logic clk,
    input logic rst_n,

    input logic [DRAM_ADDR_W-1:0] i_base,

    // Operation at the decide stage
    input logic i_op_valid,
    input pop_e i_op_kind,
    input logic i_op_drain,
    input logic i_quiet,
    input logic i_pass,
    input logic i_pop,

    // Eviction of a dirty victim
    input logic              i_evict,
    input logic [LINE_W-1:0] i_evict_cline,

    // Tags
    input logic [LINES-1:0]                 i_tag_valid,
    input logic [LINES-1:0]                 i_tag_dirty,
    input logic [LINES-1:0][LINE_IDX_W-1:0] i_tag_line,

    // Bank read of the line being written back
    output logic [   LINE_W-1:0] o_cline,
    input  logic                 i_bank_free,
    output logic                 o_read,
    input  logic [LINE_BITS-1:0] i_rdata,

    // DRAM line write
    input  logic                   i_wr_free,
    input  logic                   i_wr_ready,
    output logic                   o_wr_valid,
    output logic [DRAM_ADDR_W-1:0] o_wr_addr,
    output logic [  LINE_BITS-1:0] o_wr_data,
    output logic                   o_wr_done,

    // Level 3 reads of a reload
    output logic                   o_rd_valid,
    input  logic                   i_rd_ready,
    output logic [  DRAM_ID_W-1:0] o_rd_id,
    output logic [DRAM_ADDR_W-1:0] o_rd_addr,
    input  logic                   i_query_pending,
    input  logic                   i_fill_taken,

    // Status
    output logic o_reloading,
    output logic o_idle,
    output logic o_wb_busy,
    output logic o_scan_done,
    output logic o_reload_ready,
    output logic o_reload_done
);


  // Level of the lines of a set, by the set ranges of the cache
  function automatic logic [1:0] line_level(input logic [LINE_W-1:0] cline);
    return !cline[LINE_W-1] ? 2'd0 : (!cline[LINE_W-2] ? 2'd1 : 2'd2);
  endfunction

  typedef enum logic [1:0] {
    F_IDLE,
    F_SCAN,
    F_RELOAD
  } fw_state_e;

  fw_state_e state_r;
  logic [LINE_W:0] scan_r;
  logic [4:0] issue_r;
  logic [4:0] fill_r;
  logic read_r;
  logic data_r;
  logic [LINE_BITS-1:0] line_r;

  // Write-back of one line
  logic scan_hit;
  logic [LINE_W-1:0] scan_cline;
  logic read_want;

  assign scan_cline = scan_r[LINE_W-1:0];
  assign scan_hit = (state_r == F_SCAN) && !scan_r[LINE_W] && !o_wb_busy &&
      i_tag_valid[scan_cline] && i_tag_dirty[scan_cline];
  assign read_want = o_wb_busy && !read_r && !data_r;
  assign o_read = read_want && i_bank_free;
  assign o_wr_valid = data_r && i_wr_free;
  assign o_wr_data = line_r;
  assign o_wr_done = o_wr_valid && i_wr_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      o_wb_busy <= 1'b0;
      read_r <= 1'b0;
      data_r <= 1'b0;
      o_cline <= '0;
    end else begin
      if (i_evict || scan_hit) begin
        o_wb_busy <= 1'b1;
        o_cline   <= i_evict ? i_evict_cline : scan_cline;
      end
      read_r <= o_read;
      if (read_r) begin
        data_r <= 1'b1;
      end
      if (o_wr_done) begin
        data_r <= 1'b0;
        o_wb_busy <= 1'b0;
      end
    end
  end

  // Take the DRAM address with the bank read. The line keeps its tag until the write ends,
  // because a dirty line is never a victim.
  always_ff @(posedge clk) begin
    if (read_r) begin
      line_r <= i_rdata;
    end
    if (o_read) begin
      o_wr_addr <= line_addr(i_base, line_level(o_cline), i_tag_line[o_cline]);
    end
  end

  // Reload reads
  assign o_reloading = (state_r == F_RELOAD);
  assign o_rd_valid = o_reloading && !issue_r[4] && !i_query_pending;
  assign o_rd_id = RELOAD_ID_BASE + DRAM_ID_W'(issue_r[3:0]);
  assign o_idle = (state_r == F_IDLE);

  // Drain scan and reload, started once the cache is quiet
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_r <= F_IDLE;
      scan_r <= '0;
      o_scan_done <= 1'b0;
      issue_r <= '0;
      fill_r <= '0;
      o_rd_addr <= '0;
      o_reload_ready <= 1'b0;
      o_reload_done <= 1'b0;
    end else begin
      o_reload_done <= 1'b0;
      case (state_r)
        F_IDLE: begin
          if (i_op_valid && i_quiet && !o_scan_done && !o_reload_ready) begin
            if ((i_op_kind == POP_FWFLUSH) || ((i_op_kind == POP_FLUSH) && i_op_drain)) begin
              scan_r  <= '0;
              state_r <= F_SCAN;
            end else if (i_op_kind == POP_RELOAD) begin
              issue_r <= '0;
              o_rd_addr <= line_addr(i_base, 2'd3, '0);
              fill_r <= '0;
              state_r <= F_RELOAD;
            end
          end
          if (i_pass) begin
            o_scan_done <= 1'b0;
          end
          if (i_pop && (i_op_kind == POP_RELOAD)) begin
            o_reload_ready <= 1'b0;
          end
        end
        F_SCAN: begin
          if (scan_r[LINE_W] && !o_wb_busy) begin
            o_scan_done <= 1'b1;
            state_r <= F_IDLE;
          end else if (!o_wb_busy) begin
            scan_r <= scan_r + 1'b1;
          end
        end
        F_RELOAD: begin
          if (o_rd_valid && i_rd_ready) begin
            issue_r   <= issue_r + 1'b1;
            o_rd_addr <= line_addr(i_base, 2'd3, LINE_IDX_W'(issue_r[3:0] + 4'd1));
          end
          if (i_fill_taken) begin
            fill_r <= fill_r + 1'b1;
          end
          if (fill_r == 5'(L3_LINES)) begin
            o_reload_done <= 1'b1;
            o_reload_ready <= 1'b1;
            state_r <= F_IDLE;
          end
        end
        default: state_r <= F_IDLE;
      endcase
    end
  end

`ifndef SYNTHESIS
  // The reload address is registered a cycle ahead, so that the DRAM master's write match
  // starts from a register
  a_reload_addr :
  assert property (@(posedge clk) disable iff (!rst_n) o_rd_valid |-> o_rd_addr == line_addr(
      i_base, 2'd3, LINE_IDX_W'(issue_r[3:0])
  ));
  a_wb_addr_kept :
  assert property (@(posedge clk) disable iff (!rst_n) o_wr_valid |-> o_wr_addr == line_addr(
      i_base, line_level(o_cline), i_tag_line[o_cline]
  ));
  a_one_writeback :
  assert property (@(posedge clk) disable iff (!rst_n) i_evict |-> !o_wb_busy);
  a_evict_only_idle :
  assert property (@(posedge clk) disable iff (!rst_n) i_evict |-> (state_r == F_IDLE));
`endif

endmodule
