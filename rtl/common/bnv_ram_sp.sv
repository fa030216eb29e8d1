// Single-port RAM wrapper

module bnv_ram_sp #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 256,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

`ifdef BNV_ASAP7_MACROS
  // Macro tiling
  // An array of 4,096 bits or more goes onto macros, because in flops it
  // costs a write enable per bit and a read mux over every row.
  localparam int unsigned MACRO_BITS_MIN = 4096;
  localparam int unsigned SPARE_BITS_MAX = 1024;
  localparam int unsigned MACRO_DEPTH = (DEPTH > 64) ? 256 : 64;
  localparam int unsigned MACRO_WIDTH = 256;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned FULL_TILES = DEPTH / MACRO_DEPTH;
  localparam int unsigned SPARE_ROWS = DEPTH - FULL_TILES * MACRO_DEPTH;
  localparam bit SPARE_IN_FLOPS = (SPARE_ROWS * WIDTH <= SPARE_BITS_MAX);
  localparam int unsigned ROW_TILES =
      (SPARE_IN_FLOPS || SPARE_ROWS == 0) ? FULL_TILES : FULL_TILES + 1;
  localparam int unsigned SPARE_TILE_ROWS = (SPARE_IN_FLOPS && SPARE_ROWS > 0) ? SPARE_ROWS : 0;
  localparam int unsigned COL_TILES = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned PAD_WIDTH = COL_TILES * MACRO_WIDTH;
  localparam int unsigned TILE_W = $clog2(ROW_TILES + 2);

  if (DEPTH * WIDTH < MACRO_BITS_MIN) begin : g_flops
    bnv_ram_sp_model #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_model (
        .clk    (clk),
        .i_en   (i_en),
        .i_we   (i_we),
        .i_addr (i_addr),
        .i_wdata(i_wdata),
        .o_rdata(o_rdata)
    );
  end else begin : g_macro
    logic [      TILE_W-1:0] tile;
    logic [      TILE_W-1:0] rtile_r;
    logic [MACRO_ADDR_W-1:0] row;
    logic [   PAD_WIDTH-1:0] wdata_pad;
    logic [   PAD_WIDTH-1:0] tile_rdata  [ROW_TILES];
    logic [       WIDTH-1:0] spare_rdata;
    logic [       WIDTH-1:0] rdata;

    // Split the address into tile and row
    assign tile = TILE_W'(32'(i_addr) >> MACRO_ADDR_W);
    assign row = MACRO_ADDR_W'(i_addr);
    assign wdata_pad = PAD_WIDTH'(i_wdata);

    // Remember which tile drives the read port
    always_ff @(posedge clk) begin
      if (i_en && !i_we) begin
        rtile_r <= tile;
      end
    end

    for (genvar row_tile = 0; row_tile < ROW_TILES; row_tile++) begin : g_row
      logic tile_en;

      assign tile_en = i_en && (tile == TILE_W'(row_tile));

      for (genvar col_tile = 0; col_tile < COL_TILES; col_tile++) begin : g_col
        if (MACRO_DEPTH == 256) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (tile_en),
              .we_in  (i_we),
              .addr_in(row),
              .wd_in  (wdata_pad[col_tile*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (tile_rdata[row_tile][col_tile*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (tile_en),
              .we_in  (i_we),
              .addr_in(row),
              .wd_in  (wdata_pad[col_tile*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (tile_rdata[row_tile][col_tile*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end

    // Keep the last partial tile in flops rather than a mostly empty macro
    if (SPARE_TILE_ROWS > 0) begin : g_spare
      logic [WIDTH-1:0] spare_r[SPARE_TILE_ROWS];
      logic [WIDTH-1:0] spare_rdata_r;

      always_ff @(posedge clk) begin
        if (i_en && tile == TILE_W'(ROW_TILES)) begin
          for (int spare_row = 0; spare_row < SPARE_TILE_ROWS; spare_row++) begin
            if (row == MACRO_ADDR_W'(spare_row)) begin
              if (i_we) begin
                spare_r[spare_row] <= i_wdata;
              end else begin
                spare_rdata_r <= spare_r[spare_row];
              end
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
  bnv_ram_sp_model #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_model (
      .clk    (clk),
      .i_en   (i_en),
      .i_we   (i_we),
      .i_addr (i_addr),
      .i_wdata(i_wdata),
      .o_rdata(o_rdata)
  );
`endif

endmodule
