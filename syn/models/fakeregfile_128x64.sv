// ASAP7 register file macro model, one read and one write port

// The macro name and pins follow the platform LEF and liberty views. Both
// clocks are tied to one clock in this design. A read that meets a write to
// the same row returns the old word, and the read port holds its last word
// while ren_in is low.
module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  logic [63:0] mem_r[128];

  // Write the unmasked bits
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem_r[waddr_in] <= (mem_r[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read with one cycle of latency
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem_r[raddr_in];
    end
  end

endmodule
