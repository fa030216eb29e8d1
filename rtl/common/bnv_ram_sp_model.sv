// Single-port RAM behavioral model

module bnv_ram_sp_model #(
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

  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [WIDTH-1:0] rdata_r;

  // Write, or read with one cycle of latency
  always_ff @(posedge clk) begin
    if (i_en) begin
      if (i_we) begin
        mem_r[i_addr] <= i_wdata;
      end else begin
        rdata_r <= mem_r[i_addr];
      end
    end
  end

  assign o_rdata = rdata_r;

endmodule
