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
  if (DEPTH == 256 && WIDTH == 256) begin : g_fakeram_256x256
    fakeram7_256x256 u_macro (
        .clk      (clk),
        .ce_in    (i_en),
        .we_in    (i_we),
        .addr_in  (i_addr),
        .wd_in    (i_wdata),
        .w_mask_in({WIDTH{1'b1}}),
        .rd_out   (o_rdata)
    );
  end else begin : g_flops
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
