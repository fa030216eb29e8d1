// Data buffer RAM banks

module bnv_buf_banks
  import bnv_pkg::*;
#(
    parameter int unsigned NUM_BANKS = 65,
    parameter int unsigned BANK_DEPTH = 256,
    parameter int unsigned META_DEPTH = BANK_DEPTH,
    parameter int unsigned NUM_WRITE_PORTS = 2,
    parameter int unsigned NUM_READ_PORTS = 4,
    localparam int unsigned NUM_PORTS = NUM_WRITE_PORTS + NUM_READ_PORTS,
    localparam int unsigned BANK_W = $clog2(NUM_BANKS),
    localparam int unsigned BANK_ADDR_W = $clog2(
        (BANK_DEPTH > META_DEPTH) ? BANK_DEPTH : META_DEPTH
    )
) (
    input logic clk,
    input logic rst_n,

    // Requests and their ranking, write ports first
    input logic [NUM_PORTS-1:0] i_valid,
    input logic [NUM_PORTS-1:0] i_beats[NUM_PORTS],
    input logic [NUM_PORTS-1:0] i_grant,
    input logic [BANK_W-1:0] i_bank[NUM_PORTS],
    input logic [BANK_ADDR_W-1:0] i_addr[NUM_PORTS],
    input logic [DATA_W-1:0] i_wdata[NUM_WRITE_PORTS],

    // Read returns
    output logic [NUM_READ_PORTS-1:0] o_rvalid,
    output logic [DATA_W-1:0] o_rdata[NUM_READ_PORTS]
);

  localparam int unsigned WRITE_SEL_W = (NUM_WRITE_PORTS > 1) ? $clog2(NUM_WRITE_PORTS) : 1;

  // Port to bank decode
  logic [NUM_BANKS-1:0] port_want[NUM_PORTS];
  logic [NUM_BANKS-1:0] port_hit[NUM_PORTS];

  // Bank inputs
  logic [NUM_BANKS-1:0] bank_en;
  logic [NUM_BANKS-1:0] bank_we;
  logic [BANK_ADDR_W-1:0] bank_addr[NUM_BANKS];
  logic [WRITE_SEL_W-1:0] bank_wsel[NUM_BANKS];
  logic [DATA_W-1:0] bank_wdata[NUM_BANKS];
  logic [DATA_W-1:0] bank_rdata[NUM_BANKS];

  // Read return
  logic [NUM_READ_PORTS-1:0] read_pend_r;
  logic [NUM_BANKS-1:0] read_sel_r[NUM_READ_PORTS];
  logic [NUM_READ_PORTS-1:0] read_valid_r;
  logic [DATA_W-1:0] read_data_r[NUM_READ_PORTS];
  logic [DATA_W-1:0] read_mux[NUM_READ_PORTS];

  // Pick the winner of every bank
  // The arbiter's rule is applied again per bank from the requests, so that
  // the port grants, which also drive the ready outputs, carry no fanout to
  // the banks. An assertion checks that both agree.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        port_want[p][b] = i_valid[p] && (i_bank[p] == BANK_W'(b));
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_hit[p] = port_want[p];
      for (int q = 0; q < NUM_PORTS; q++) begin
        if (i_beats[q][p]) begin
          port_hit[p] = port_hit[p] & ~port_want[q];
        end
      end
    end
  end

  // Drive bank inputs
  // The arbiter grants at most one port per bank, so the selects are one-hot
  // and an AND-OR mux replaces a priority chain.
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_en[b]   = 1'b0;
      bank_we[b]   = 1'b0;
      bank_addr[b] = '0;
      bank_wsel[b] = '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        bank_en[b]   = bank_en[b] | port_hit[p][b];
        bank_addr[b] = bank_addr[b] | (port_hit[p][b] ? i_addr[p] : '0);
      end
      for (int w = 0; w < NUM_WRITE_PORTS; w++) begin
        bank_we[b]   = bank_we[b] | port_hit[w][b];
        bank_wsel[b] = bank_wsel[b] | (port_hit[w][b] ? WRITE_SEL_W'(w) : '0);
      end
      bank_wdata[b] = i_wdata[bank_wsel[b]];
    end
  end

  // Data and metadata RAMs, the metadata bank last
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    localparam int unsigned DEPTH = (b == NUM_BANKS - 1) ? META_DEPTH : BANK_DEPTH;
    localparam int unsigned ADDR_W = $clog2(DEPTH);

    bnv_ram_sp #(
        .DEPTH(DEPTH),
        .WIDTH(DATA_W)
    ) u_ram (
        .clk    (clk),
        .i_en   (bank_en[b]),
        .i_we   (bank_we[b]),
        .i_addr (bank_addr[b][ADDR_W-1:0]),
        .i_wdata(bank_wdata[b]),
        .o_rdata(bank_rdata[b])
    );
  end

  // Return read data two cycles after the grant
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_pend_r  <= '0;
      read_valid_r <= '0;
    end else begin
      read_pend_r  <= i_grant[NUM_PORTS-1:NUM_WRITE_PORTS];
      read_valid_r <= read_pend_r;
    end
  end

  // Register the bank select one-hot so that the mux after the RAMs is a
  // flat AND-OR with no decode in front of it.
  always_ff @(posedge clk) begin
    for (int r = 0; r < NUM_READ_PORTS; r++) begin
      read_sel_r[r] <= port_hit[NUM_WRITE_PORTS+r];
    end
  end

  always_comb begin
    for (int r = 0; r < NUM_READ_PORTS; r++) begin
      read_mux[r] = '0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        read_mux[r] = read_mux[r] | (read_sel_r[r][b] ? bank_rdata[b] : '0);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int r = 0; r < NUM_READ_PORTS; r++) begin
      if (read_pend_r[r]) begin
        read_data_r[r] <= read_mux[r];
      end
    end
  end

  // Drop returns in the first cycle of a reset, before the registers clear
  assign o_rvalid = read_valid_r & {NUM_READ_PORTS{rst_n}};
  assign o_rdata  = read_data_r;

`ifndef SYNTHESIS
  logic [NUM_BANKS-1:0] hit_seen;
  logic bank_clash;

  always_comb begin
    hit_seen   = '0;
    bank_clash = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      bank_clash = bank_clash | ((hit_seen & port_hit[p]) != '0);
      hit_seen   = hit_seen | port_hit[p];
    end
  end

  a_one_grant_per_bank :
  assert property (@(posedge clk) disable iff (!rst_n) !bank_clash);
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_assert
    a_hit_is_grant :
    assert property (@(posedge clk) disable iff (!rst_n) (port_hit[p] != '0) == i_grant[p]);
  end
  for (genvar r = 0; r < NUM_READ_PORTS; r++) begin : g_read_assert
    a_read_sel_onehot :
    assert property (@(posedge clk) disable iff (!rst_n) read_pend_r[r] |-> $onehot(read_sel_r[r]));
  end
`endif

endmodule
