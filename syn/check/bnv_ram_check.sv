// Macro-mapped RAM wrapper check

module bnv_ram_check;

  // Two-port shapes: spare row in flops, deep, wide, flops only, part-filled
  // tile, a spare tile that needs its own macro, the smallest macro array, one
  // shallow macro, and two small arrays forced onto a shallow macro
  localparam int unsigned TWO_PORT_CASES = 11;
  localparam int unsigned TWO_PORT_DEPTH[TWO_PORT_CASES] = '{
      129,
      4096,
      512,
      128,
      32,
      100,
      200,
      128,
      64,
      16,
      32
  };
  localparam int unsigned TWO_PORT_WIDTH[TWO_PORT_CASES] = '{
      32,
      12,
      268,
      288,
      117,
      50,
      40,
      32,
      64,
      91,
      22
  };
  localparam bit TWO_PORT_FORCE[TWO_PORT_CASES] = '{
      1'b0,
      1'b0,
      1'b0,
      1'b0,
      1'b0,
      1'b0,
      1'b0,
      1'b0,
      1'b0,
      1'b1,
      1'b1
  };

  // Single-port shapes: one macro, spare rows in flops, spare tile, flops
  // only, one shallow macro, and a part-filled shallow macro
  localparam int unsigned ONE_PORT_CASES = 6;
  localparam int unsigned ONE_PORT_DEPTH[ONE_PORT_CASES] = '{256, 260, 300, 16, 64, 40};
  localparam int unsigned ONE_PORT_WIDTH[ONE_PORT_CASES] = '{256, 200, 256, 200, 256, 300};

  logic clk;
  logic [TWO_PORT_CASES-1:0] two_port_done;
  logic [ONE_PORT_CASES-1:0] one_port_done;
  int two_port_errors[TWO_PORT_CASES];
  int one_port_errors[ONE_PORT_CASES];

  // Run a free clock
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  for (genvar index = 0; index < TWO_PORT_CASES; index++) begin : g_two_port
    bnv_ram_1r1w_check #(
        .DEPTH(TWO_PORT_DEPTH[index]),
        .WIDTH(TWO_PORT_WIDTH[index]),
        .MACRO(TWO_PORT_FORCE[index])
    ) u_check (
        .clk     (clk),
        .o_done  (two_port_done[index]),
        .o_errors(two_port_errors[index])
    );
  end

  for (genvar index = 0; index < ONE_PORT_CASES; index++) begin : g_one_port
    bnv_ram_sp_check #(
        .DEPTH(ONE_PORT_DEPTH[index]),
        .WIDTH(ONE_PORT_WIDTH[index])
    ) u_check (
        .clk     (clk),
        .o_done  (one_port_done[index]),
        .o_errors(one_port_errors[index])
    );
  end

  // Report every shape, then the total
  initial begin
    int errors;
    errors = 0;
    wait (&two_port_done && &one_port_done);
    for (int index = 0; index < TWO_PORT_CASES; index++) begin
      $display("ram_check: 1r1w %0dx%0d errors %0d", TWO_PORT_DEPTH[index], TWO_PORT_WIDTH[index],
               two_port_errors[index]);
      errors += two_port_errors[index];
    end
    for (int index = 0; index < ONE_PORT_CASES; index++) begin
      $display("ram_check: sp %0dx%0d errors %0d", ONE_PORT_DEPTH[index], ONE_PORT_WIDTH[index],
               one_port_errors[index]);
      errors += one_port_errors[index];
    end
    if (errors != 0) begin
      $fatal(1, "ram_check: FAILED with %0d errors", errors);
    end
    $display("ram_check: passed");
    $finish;
  end

endmodule
