// Random check of one two-port RAM wrapper against a reference array

module bnv_ram_1r1w_check #(
    parameter  int unsigned DEPTH       = 64,
    parameter  int unsigned WIDTH       = 64,
    parameter  int unsigned CYCLES      = 4000,
    parameter  bit          MACRO = 1'b0,
    localparam int unsigned ADDR_W      = $clog2(DEPTH)
) (
    input  logic clk,
    output logic o_done,
    output int   o_errors
);

  logic              we;
  logic [ADDR_W-1:0] waddr;
  logic [ WIDTH-1:0] wdata;
  logic              re;
  logic [ADDR_W-1:0] raddr;
  logic [ WIDTH-1:0] rdata;
  logic [ WIDTH-1:0] ref_mem  [DEPTH];
  logic [ WIDTH-1:0] expected;
  bit                checking;

  bnv_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .MACRO(MACRO)
  ) u_dut (
      .clk    (clk),
      .i_we   (we),
      .i_waddr(waddr),
      .i_wdata(wdata),
      .i_re   (re),
      .i_raddr(raddr),
      .o_rdata(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  function automatic logic [ADDR_W-1:0] random_addr();
    return ADDR_W'($urandom_range(DEPTH - 1));
  endfunction

  initial begin
    o_done = 1'b0;
    o_errors = 0;
    checking = 1'b0;
    we = 1'b0;
    re = 1'b0;
    waddr = '0;
    raddr = '0;
    wdata = '0;

    // Fill every row
    for (int row = 0; row < DEPTH; row++) begin
      @(negedge clk);
      we = 1'b1;
      waddr = ADDR_W'(row);
      wdata = random_word();
      ref_mem[row] = wdata;
    end

    // Mix reads, writes and collisions
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (checking && rdata !== expected) begin
        o_errors++;
        if (o_errors <= 5) begin
          $display("ram_check: 1r1w %0dx%0d mismatch at cycle %0d, got %h expected %h", DEPTH,
                   WIDTH, cycle, rdata, expected);
        end
      end
      we = ($urandom_range(3) != 0);
      re = ($urandom_range(3) != 0);
      waddr = random_addr();
      raddr = ($urandom_range(7) == 0) ? waddr : random_addr();
      wdata = random_word();
      if (re) begin
        expected = ref_mem[raddr];
        checking = 1'b1;
      end
      if (we) begin
        ref_mem[waddr] = wdata;
      end
    end

    @(negedge clk);
    we = 1'b0;
    re = 1'b0;
    o_done = 1'b1;
  end

endmodule
