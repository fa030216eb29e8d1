// Two-port RAM wrapper, one read and one write port

module bnv_ram_1r1w #(
    parameter  int unsigned DEPTH       = 64,
    parameter  int unsigned WIDTH       = 64,
    // Read by the macro build only
    /* verilator lint_off UNUSEDPARAM */
    parameter  bit          FORCE_MACRO = 1'b0,
    /* verilator lint_on UNUSEDPARAM */
    localparam int unsigned ADDR_W      = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata
);

`ifdef BNV_ASAP7_MACROS
  // Macro tiling
  // An array of 4,096 bits or more goes onto macros, because in flops it
  // costs a write enable per bit and a read mux over every row.
  // FORCE_MACRO puts a smaller array on macros too, so that a unit built at a
  // reduced size keeps the macros of its full-size build.
  localparam int unsigned MACRO_BITS_MIN = 4096;
  localparam int unsigned SPARE_BITS_MAX = 1024;
  localparam int unsigned MACRO_DEPTH = (DEPTH > 64) ? 128 : 64;
  localparam int unsigned MACRO_WIDTH = 64;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned FULL_TILES = DEPTH / MACRO_DEPTH;
  localparam int unsigned SPARE_ROWS = DEPTH - FULL_TILES * MACRO_DEPTH;
  localparam bit SPARE_IN_FLOPS = !FORCE_MACRO && (SPARE_ROWS * WIDTH <= SPARE_BITS_MAX);
  localparam int unsigned ROW_TILES =
      (SPARE_IN_FLOPS || SPARE_ROWS == 0) ? FULL_TILES : FULL_TILES + 1;
  localparam int unsigned SPARE_TILE_ROWS = (SPARE_IN_FLOPS && SPARE_ROWS > 0) ? SPARE_ROWS : 0;
  localparam int unsigned COL_TILES = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned PAD_WIDTH = COL_TILES * MACRO_WIDTH;
  localparam int unsigned TILE_W = $clog2(ROW_TILES + 2);

  if (!FORCE_MACRO && (DEPTH * WIDTH < MACRO_BITS_MIN)) begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge clk) begin
      if (i_we) begin
        mem_r[i_waddr] <= i_wdata;
      end
    end

    // Read returns the old word when both ports hit one address
    always_ff @(posedge clk) begin
      if (i_re) begin
        rdata_r <= mem_r[i_raddr];
      end
    end

    assign o_rdata = rdata_r;
  end else begin : g_macro
    logic [      TILE_W-1:0] wtile;
    logic [      TILE_W-1:0] rtile;
    logic [      TILE_W-1:0] rtile_r;
    logic [MACRO_ADDR_W-1:0] wrow;
    logic [MACRO_ADDR_W-1:0] rrow;
    logic [   PAD_WIDTH-1:0] wdata_pad;
    logic [   PAD_WIDTH-1:0] tile_rdata  [ROW_TILES];
    logic [       WIDTH-1:0] spare_rdata;
    logic [       WIDTH-1:0] rdata;

    // Split addresses into tile and row
    assign wtile = TILE_W'(32'(i_waddr) >> MACRO_ADDR_W);
    assign rtile = TILE_W'(32'(i_raddr) >> MACRO_ADDR_W);
    assign wrow = MACRO_ADDR_W'(i_waddr);
    assign rrow = MACRO_ADDR_W'(i_raddr);
    assign wdata_pad = PAD_WIDTH'(i_wdata);

    // Remember which tile drives the read port
    always_ff @(posedge clk) begin
      if (i_re) begin
        rtile_r <= rtile;
      end
    end

    for (genvar row_tile = 0; row_tile < ROW_TILES; row_tile++) begin : g_row
      logic tile_we;
      logic tile_re;

      assign tile_we = i_we && (wtile == TILE_W'(row_tile));
      assign tile_re = i_re && (rtile == TILE_W'(row_tile));

      for (genvar col_tile = 0; col_tile < COL_TILES; col_tile++) begin : g_col
        if (MACRO_DEPTH == 128) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .ren_in   (tile_re),
              .raddr_in (rrow),
              .rdata_out(tile_rdata[row_tile][col_tile*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (clk),
              .wen_in   (tile_we),
              .waddr_in (wrow),
              .wdata_in (wdata_pad[col_tile*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end else begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .ren_in   (tile_re),
              .raddr_in (rrow),
              .rdata_out(tile_rdata[row_tile][col_tile*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (clk),
              .wen_in   (tile_we),
              .waddr_in (wrow),
              .wdata_in (wdata_pad[col_tile*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end
      end
    end

    // Keep the last partial tile in flops rather than a mostly empty macro
    if (SPARE_TILE_ROWS > 0) begin : g_spare
      logic [WIDTH-1:0] spare_r[SPARE_TILE_ROWS];
      logic [WIDTH-1:0] spare_rdata_r;

      always_ff @(posedge clk) begin
        for (int row = 0; row < SPARE_TILE_ROWS; row++) begin
          if (i_we && wtile == TILE_W'(ROW_TILES) && wrow == MACRO_ADDR_W'(row)) begin
            spare_r[row] <= i_wdata;
          end
        end
      end

      always_ff @(posedge clk) begin
        if (i_re && rtile == TILE_W'(ROW_TILES)) begin
          for (int row = 0; row < SPARE_TILE_ROWS; row++) begin
            if (rrow == MACRO_ADDR_W'(row)) begin
              spare_rdata_r <= spare_r[row];
            end
          end
        end
      end

      assign spare_rdata = spare_rdata_r;
    end else begin : g_no_spare
      assign spare_rdata = '0;
    end

    // Select the read tile
    always_comb begin
      rdata = (rtile_r == TILE_W'(ROW_TILES)) ? spare_rdata : '0;
      for (int row_tile = 0; row_tile < ROW_TILES; row_tile++) begin
        if (rtile_r == TILE_W'(row_tile)) begin
          rdata = rdata | tile_rdata[row_tile][WIDTH-1:0];
        end
      end
    end

    assign o_rdata = rdata;
  end
`else
  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [WIDTH-1:0] rdata_r;

  always_ff @(posedge clk) begin
    if (i_we) begin
      mem_r[i_waddr] <= i_wdata;
    end
  end

  // Read returns the old word when both ports hit one address
  always_ff @(posedge clk) begin
    if (i_re) begin
      rdata_r <= mem_r[i_raddr];
    end
  end

  assign o_rdata = rdata_r;
`endif

endmodule
