// Bitmap cache line fills

module bnv_trk_fill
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

    // Lines of a mark under a cleared level 3 bit, which start at zero
    input  logic                   i_zero,
    input  logic [2:0]             i_zero_miss,
    input  logic [2:0][LINE_W-1:0] i_zero_cline,
    output logic                   o_zero_busy,

    // DRAM line reads returned
    input  logic                 i_fill_valid,
    output logic                 o_fill_ready,
    input  logic [DRAM_ID_W-1:0] i_fill_id,
    input  logic [LINE_BITS-1:0] i_fill_data,
    input  logic                 i_fill_err,
    input  logic [   LINE_W-1:0] i_miss_cline,
    output logic                 o_miss_done,
    input  logic                 i_reloading,
    output logic                 o_reload_we,
    output logic [          3:0] o_reload_line,
    output logic [LINE_BITS-1:0] o_reload_data,

    // Line bank write
    output logic                 o_write_valid,
    input  logic                 i_write_ready,
    output logic [   LINE_W-1:0] o_write_cline,
    output logic [LINE_BITS-1:0] o_write_data,

    // Line filled, and a DRAM fill taken but not yet in its bank
    output logic              o_filled,
    output logic [LINE_W-1:0] o_filled_cline,
    output logic              o_pend_valid,
    output logic [LINE_W-1:0] o_pend_cline,

    // Failed line read
    input  logic [      LINES-1:0][LINE_IDX_W-1:0] i_tag_line,
    output logic                                   o_rd_err,
    output logic [DRAM_ADDR_W-1:0]                 o_rd_err_addr
);

  function automatic logic [1:0] line_level(input logic [LINE_W-1:0] cline);
    return !cline[LINE_W-1] ? 2'd0 : (!cline[LINE_W-2] ? 2'd1 : 2'd2);
  endfunction

  // Zero fills wait here for a bank write port, one line of each level
  logic [2:0] zq_valid_r;
  logic [2:0][LINE_W-1:0] zq_cline_r;
  logic [1:0] zq_level;
  logic zq_take;

  always_comb begin
    zq_level = zq_valid_r[0] ? 2'd0 : (zq_valid_r[1] ? 2'd1 : 2'd2);
  end

  assign o_zero_busy = (zq_valid_r != '0);

  // A DRAM fill is held in a register with its line before it takes a bank, so that the bank
  // choice and the bank address never wait for the identifier lookup of the read slice. The line
  // counts as filled when it is taken, to keep the replay of a cold lookup as early as before,
  // and the read stage holds an operation on it until the bank write.
  logic f_valid_r;
  logic [LINE_W-1:0] f_cline_r;
  logic [LINE_BITS-1:0] f_data_r;
  logic f_write;
  logic f_capture;

  // Zero fills go ahead of DRAM fills
  assign o_write_cline = (zq_valid_r != '0) ? zq_cline_r[zq_level] : f_cline_r;
  assign o_write_data = (zq_valid_r != '0) ? '0 : f_data_r;
  assign o_write_valid = (zq_valid_r != '0) || f_valid_r;
  assign zq_take = (zq_valid_r != '0) && i_write_ready;
  assign f_write = (zq_valid_r == '0) && f_valid_r && i_write_ready;
  // Zero fills and DRAM fills never end in the same cycle
  assign f_capture = (zq_valid_r == '0) && i_fill_valid && (i_fill_id < RELOAD_ID_BASE) &&
      (!f_valid_r || f_write);
  assign o_filled = zq_take || f_capture;
  assign o_filled_cline = (zq_valid_r != '0) ? zq_cline_r[zq_level] : i_miss_cline;
  assign o_pend_valid = f_valid_r;
  assign o_pend_cline = f_cline_r;
  assign o_miss_done = f_capture;
  assign o_fill_ready = f_capture || (i_reloading && (i_fill_id >= RELOAD_ID_BASE));

  // Level 3 lines of a reload
  assign o_reload_we = i_fill_valid && o_fill_ready && (i_fill_id >= RELOAD_ID_BASE);
  assign o_reload_line = i_fill_id[3:0];
  // A failed read loads ones, as any failed fill does, so every level 2 line under it is read
  assign o_reload_data = i_fill_err ? '1 : i_fill_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      zq_valid_r <= '0;
      f_valid_r  <= 1'b0;
    end else begin
      for (int l = 0; l < 3; l++) begin
        if (zq_take && (zq_level == 2'(l))) begin
          zq_valid_r[l] <= 1'b0;
        end
        if (i_zero && i_zero_miss[l]) begin
          zq_valid_r[l] <= 1'b1;
        end
      end
      if (f_capture) begin
        f_valid_r <= 1'b1;
      end else if (f_write) begin
        f_valid_r <= 1'b0;
      end
    end
  end

  // A failed read fills its line with ones, so every block reads as deallocated
  always_ff @(posedge clk) begin
    for (int l = 0; l < 3; l++) begin
      if (i_zero && i_zero_miss[l]) begin
        zq_cline_r[l] <= i_zero_cline[l];
      end
    end
    if (f_capture) begin
      f_cline_r <= i_miss_cline;
      f_data_r  <= i_fill_err ? '1 : i_fill_data;
    end
  end

  // Report a failed fill with the address of its line, two cycles after it is taken. The line is
  // registered first and its tag read a cycle later, which keeps the read slice's miss lookup, the
  // tag select and the address adder in three cycles. The tag cannot change in between, because a
  // way whose fill was taken in one cycle is a victim candidate only from the next and is
  // allocated a cycle after that.
  logic err_taken_r;
  logic err_reload_r;
  logic [LINE_W-1:0] err_cline_r;
  logic [3:0] err_id_r;
  logic err_line_valid_r;
  logic [1:0] err_level_r;
  logic [LINE_IDX_W-1:0] err_line_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_taken_r <= 1'b0;
      err_line_valid_r <= 1'b0;
      o_rd_err <= 1'b0;
      o_rd_err_addr <= '0;
    end else begin
      err_taken_r <= i_fill_valid && o_fill_ready && i_fill_err;
      err_line_valid_r <= err_taken_r;
      o_rd_err <= err_line_valid_r;
      if (err_line_valid_r) begin
        o_rd_err_addr <= line_addr(i_base, err_level_r, err_line_r);
      end
    end
  end

  always_ff @(posedge clk) begin
    err_reload_r <= !f_capture;
    err_cline_r <= i_miss_cline;
    err_id_r <= i_fill_id[3:0];
    err_level_r <= err_reload_r ? 2'd3 : line_level(err_cline_r);
    err_line_r <= err_reload_r ? LINE_IDX_W'(err_id_r) : i_tag_line[err_cline_r];
  end

`ifndef SYNTHESIS
  a_zero_one_level :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_zero |-> ((i_zero_miss & zq_valid_r) == '0));
`endif

endmodule
