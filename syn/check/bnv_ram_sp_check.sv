// Random check of one single-port RAM wrapper against a reference array

module bnv_ram_sp_check #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 256,
    parameter  int unsigned CYCLES = 4000,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic clk,
    output logic o_done,
    output int   o_errors
);

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;
  logic [ WIDTH-1:0] ref_mem  [DEPTH];
  logic [ WIDTH-1:0] expected;
  bit                checking;

  bnv_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk    (clk),
      .i_en   (en),
      .i_we   (we),
      .i_addr (addr),
      .i_wdata(wdata),
      .o_rdata(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  initial begin
    o_done = 1'b0;
    o_errors = 0;
    checking = 1'b0;
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;

    // Fill every row
    for (int row = 0; row < DEPTH; row++) begin
      @(negedge clk);
      en = 1'b1;
      we = 1'b1;
      addr = ADDR_W'(row);
      wdata = random_word();
      ref_mem[row] = wdata;
    end

    // Mix reads, writes and idle cycles
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (checking && rdata !== expected) begin
        o_errors++;
        if (o_errors <= 5) begin
          $display("ram_check: sp %0dx%0d mismatch at cycle %0d, got %h expected %h", DEPTH, WIDTH,
                   cycle, rdata, expected);
        end
      end
      en = ($urandom_range(3) != 0);
      we = ($urandom_range(1) != 0);
      addr = ADDR_W'($urandom_range(DEPTH - 1));
      wdata = random_word();
      if (en && !we) begin
        expected = ref_mem[addr];
        checking = 1'b1;
      end
      if (en && we) begin
        ref_mem[addr] = wdata;
      end
    end

    @(negedge clk);
    en = 1'b0;
    o_done = 1'b1;
  end

endmodule
