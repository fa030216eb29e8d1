// Interrupt coalescing

module bnv_coalesce
  import bnv_pkg::*;
#(
    parameter int unsigned VECTORS = MSIX_VECTORS
) (
    input logic clk,
    input logic rst_n,
    input logic i_clear,

    // Configuration bus
    input logic i_cfg_wr_valid,
    input cfg_wr_t i_cfg_wr,
    input logic i_cfg_rd_valid,
    input logic [CFG_ADDR_W-1:0] i_cfg_rd_addr,
    output logic o_cfg_rd_valid,
    output logic [CFG_DATA_W-1:0] o_cfg_rd_data,

    // CQE written with interrupts enabled, and the vector of the next one
    input logic i_irq_valid,
    input logic [VEC_W-1:0] i_irq_vec,
    input logic [VEC_W-1:0] i_irq_next_vec,

    // Vectors due for a message
    output logic [VECTORS-1:0] o_fire,
    input  logic [VECTORS-1:0] i_fire_clr
);

  localparam int unsigned NV = VECTORS;
  localparam int unsigned V_W = (NV > 1) ? $clog2(NV) : 1;
  localparam int unsigned QUARTER = CYCLES_PER_100US / 4;
  localparam int unsigned PRESC_W = $clog2(QUARTER);
  localparam int unsigned STAMP_W = 11;
  localparam int unsigned DIS_WORDS = (NV + 31) / 32;
  localparam logic [CFG_ADDR_W-1:0] COAL_ADDR = FW_CPL_BASE;

  // Hold the coalescing settings
  logic [7:0] thr_r;
  logic [7:0] time_r;
  logic [NV-1:0] dis_r;
  logic [DIS_WORDS*32-1:0] dis_words;
  logic cfg_hit;
  logic [3:0] cfg_word;

  assign cfg_hit  = i_cfg_wr_valid && (i_cfg_wr.addr[15:6] == COAL_ADDR[15:6]);
  assign cfg_word = i_cfg_wr.addr[5:2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      thr_r  <= '0;
      time_r <= '0;
      dis_r  <= '0;
    end else if (cfg_hit) begin
      if (cfg_word == 4'd0) begin
        thr_r  <= i_cfg_wr.data[7:0];
        time_r <= i_cfg_wr.data[15:8];
      end
      for (int v = 1; v < NV; v++) begin
        if (cfg_word == 4'(v / 32 + 1)) begin
          dis_r[v] <= i_cfg_wr.data[v%32];
        end
      end
    end
  end

  // Vector 0 is never coalesced, so its disable bit reads as set
  always_comb begin
    dis_words = '0;
    dis_words[NV-1:0] = dis_r;
    dis_words[0] = 1'b1;
  end

  // Answer configuration reads
  logic rd_hit;
  logic [3:0] rd_word;

  assign rd_hit  = (i_cfg_rd_addr[15:6] == COAL_ADDR[15:6]);
  assign rd_word = i_cfg_rd_addr[5:2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      o_cfg_rd_valid <= 1'b0;
      o_cfg_rd_data  <= '0;
    end else begin
      o_cfg_rd_valid <= i_cfg_rd_valid && rd_hit;
      o_cfg_rd_data  <= '0;
      if (i_cfg_rd_valid && rd_hit) begin
        if (rd_word == 4'd0) begin
          o_cfg_rd_data <= {16'd0, time_r, thr_r};
        end
        for (int w = 0; w < DIS_WORDS; w++) begin
          if (rd_word == 4'(w + 1)) begin
            o_cfg_rd_data <= dis_words[w*32+:32];
          end
        end
      end
    end
  end

  // Count quarters of the time step
  logic [PRESC_W-1:0] presc_r;
  logic [STAMP_W-1:0] quarter_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      presc_r   <= '0;
      quarter_r <= '0;
    end else if (presc_r == PRESC_W'(QUARTER - 1)) begin
      presc_r   <= '0;
      quarter_r <= quarter_r + 1'b1;
    end else begin
      presc_r <= presc_r + 1'b1;
    end
  end

  // Count entries per vector
  // Counts and stamps are kept in RAM and hold a value only while the
  // vector is pending, so firing and clear need no RAM write. The count is
  // read a cycle ahead on the vector of the entry about to be offered, and
  // the stamp on the vector that the sweep checks next.
  logic [NV-1:0] pend_r;
  logic [NV-1:0] fire_r;
  logic irq_ok;
  logic irq_now;
  logic irq_full;
  logic irq_fire;
  logic [7:0] irq_count;
  logic [7:0] count_rdata;
  logic [7:0] count_now;
  logic count_we;
  logic count_last_we_r;
  logic [V_W-1:0] count_last_waddr_r;
  logic [7:0] count_last_wdata_r;
  logic [V_W-1:0] count_raddr;
  logic [V_W-1:0] irq_index;

  assign irq_ok = i_irq_valid && (32'(i_irq_vec) < NV);
  assign irq_index = V_W'(i_irq_vec);
  assign count_raddr = (32'(i_irq_next_vec) < NV) ? V_W'(i_irq_next_vec) : '0;

  bnv_ram_1r1w #(
      .DEPTH(NV),
      .WIDTH(8)
  ) u_count (
      .clk    (clk),
      .i_we   (count_we),
      .i_waddr(irq_index),
      .i_wdata(irq_count),
      .i_re   (1'b1),
      .i_raddr(count_raddr),
      .o_rdata(count_rdata)
  );

  // Take the count, including a write made as it was read
  always_comb begin
    if (!irq_ok || !pend_r[irq_index]) begin
      count_now = '0;
    end else if (count_last_we_r && (count_last_waddr_r == irq_index)) begin
      count_now = count_last_wdata_r;
    end else begin
      count_now = count_rdata;
    end
  end

  assign irq_now   = (i_irq_vec == '0) || dis_r[irq_index];
  assign irq_full  = (count_now >= thr_r);
  assign irq_count = count_now + 1'b1;

  // Sweep the vectors for expired aggregation time
  logic [V_W-1:0] scan_r;
  logic [V_W-1:0] scan_next;
  logic [V_W-1:0] scan_load;
  logic [STAMP_W-1:0] stamp_rdata;
  logic [STAMP_W-1:0] stamp_now;
  logic stamp_we;
  logic stamp_last_we_r;
  logic [V_W-1:0] stamp_last_waddr_r;
  logic [STAMP_W-1:0] stamp_last_wdata_r;
  logic [STAMP_W-1:0] scan_age;
  logic scan_due;
  logic scan_fire;
  logic irq_due;

  // Read the stamp that the sweep checks in the next cycle, vector 0 after reset
  assign scan_next = (32'(scan_r) == NV - 1) ? '0 : scan_r + 1'b1;
  assign scan_load = rst_n ? scan_next : '0;

  bnv_ram_1r1w #(
      .DEPTH(NV),
      .WIDTH(STAMP_W)
  ) u_stamp (
      .clk    (clk),
      .i_we   (stamp_we),
      .i_waddr(irq_index),
      .i_wdata(quarter_r),
      .i_re   (1'b1),
      .i_raddr(scan_load),
      .o_rdata(stamp_rdata)
  );

  assign stamp_now = (stamp_last_we_r && (stamp_last_waddr_r == scan_r)) ?
      stamp_last_wdata_r : stamp_rdata;
  assign scan_age = quarter_r - stamp_now;
  assign scan_due = pend_r[scan_r] && (time_r != '0) && (scan_age >= {1'b0, time_r, 2'b00});
  assign scan_fire = scan_due && !(irq_ok && (irq_index == scan_r));

  // Fire a due vector on its own entry too
  // The entry update wins over the sweep, so without this the vector would
  // wait one more sweep and miss its aggregation time.
  assign irq_due = scan_due && (irq_index == scan_r);

  // Write the count of an entry that does not fire, and the stamp of the first
  assign irq_fire = irq_now || irq_full || irq_due;
  assign count_we = irq_ok && !irq_fire;
  assign stamp_we = count_we && !pend_r[irq_index];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scan_r <= '0;
      count_last_we_r <= 1'b0;
      count_last_waddr_r <= '0;
      count_last_wdata_r <= '0;
      stamp_last_we_r <= 1'b0;
      stamp_last_waddr_r <= '0;
      stamp_last_wdata_r <= '0;
    end else begin
      scan_r <= scan_next;
      count_last_we_r <= count_we;
      count_last_waddr_r <= irq_index;
      count_last_wdata_r <= irq_count;
      stamp_last_we_r <= stamp_we;
      stamp_last_waddr_r <= irq_index;
      stamp_last_wdata_r <= quarter_r;
    end
  end

  // Update aggregation state and request messages
  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      pend_r <= '0;
      fire_r <= '0;
    end else begin
      for (int v = 0; v < NV; v++) begin
        if (i_fire_clr[v]) begin
          fire_r[v] <= 1'b0;
        end

        if (irq_ok && (irq_index == V_W'(v))) begin
          if (irq_fire) begin
            fire_r[v] <= 1'b1;
            pend_r[v] <= 1'b0;
          end else begin
            pend_r[v] <= 1'b1;
          end
        end else if (scan_fire && (scan_r == V_W'(v))) begin
          fire_r[v] <= 1'b1;
          pend_r[v] <= 1'b0;
        end
      end
    end
  end

  assign o_fire = fire_r;

  logic unused_cfg;
  assign unused_cfg = ^{i_cfg_wr.data[31:16], i_cfg_wr.addr[1:0], i_cfg_rd_addr[1:0]};

`ifndef SYNTHESIS
  // Mirror the counts and stamps in flops, updated as the RAMs should be
  logic [7:0] mirror_count[NV];
  logic [STAMP_W-1:0] mirror_stamp[NV];

  always_ff @(posedge clk) begin
    for (int v = 0; v < NV; v++) begin
      if (!rst_n || i_clear) begin
        mirror_count[v] <= '0;
        mirror_stamp[v] <= '0;
      end else if (irq_ok && (irq_index == V_W'(v))) begin
        mirror_count[v] <= irq_fire ? '0 : mirror_count[v] + 1'b1;
        if (!irq_fire && !pend_r[v]) begin
          mirror_stamp[v] <= quarter_r;
        end
      end else if (scan_fire && (scan_r == V_W'(v))) begin
        mirror_count[v] <= '0;
      end
    end
  end

  a_count_word :
  assert property (@(posedge clk) disable iff (!rst_n)
                   irq_ok |-> count_now == mirror_count[irq_index]);
  a_stamp_word :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pend_r[scan_r] |-> stamp_now == mirror_stamp[scan_r]);
  a_now_has_no_count :
  assert property (@(posedge clk) disable iff (!rst_n)
                   irq_ok && (i_irq_vec == '0) |-> !pend_r[0] && (mirror_count[0] == '0));
  a_pend_has_count :
  assert property (@(posedge clk) disable iff (!rst_n) scan_fire |-> mirror_count[scan_r] != '0);
  a_next_vec :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> i_irq_vec == $past(i_irq_next_vec));

  // Remember the vector checked last cycle
  logic [V_W-1:0] scan_last_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scan_last_r <= '0;
    end else begin
      scan_last_r <= scan_r;
    end
  end

  a_due_fires :
  assert property (@(posedge clk) disable iff (!rst_n || i_clear)
                   scan_due |=> fire_r[scan_last_r] && !pend_r[scan_last_r]);
`endif

endmodule
