// Interrupt coalescing

module bnv_coalesce
  import bnv_pkg::*;
(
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

    // CQE written with interrupts enabled
    input logic i_irq_valid,
    input logic [VEC_W-1:0] i_irq_vec,

    // Vectors due for a message
    output logic [MSIX_VECTORS-1:0] o_fire,
    input  logic [MSIX_VECTORS-1:0] i_fire_clr
);

  localparam int unsigned NV = MSIX_VECTORS;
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
  logic [7:0] count_r[NV];
  logic [STAMP_W-1:0] stamp_r[NV];
  logic [NV-1:0] pend_r;
  logic [NV-1:0] fire_r;
  logic irq_ok;
  logic irq_now;
  logic irq_full;
  logic [7:0] irq_count;

  assign irq_ok = i_irq_valid && (32'(i_irq_vec) < NV);
  assign irq_now = (i_irq_vec == '0) || dis_r[i_irq_vec];
  assign irq_full = (count_r[i_irq_vec] >= thr_r);
  assign irq_count = count_r[i_irq_vec] + 1'b1;

  // Sweep the vectors for expired aggregation time
  logic [VEC_W-1:0] scan_r;
  logic [STAMP_W-1:0] scan_age;
  logic scan_due;
  logic scan_fire;
  logic irq_due;

  assign scan_age  = quarter_r - stamp_r[scan_r];
  assign scan_due  = pend_r[scan_r] && (time_r != '0) && (scan_age >= {1'b0, time_r, 2'b00});
  assign scan_fire = scan_due && !(irq_ok && (i_irq_vec == scan_r));

  // Fire a due vector on its own entry too
  // The entry update wins over the sweep, so without this the vector would
  // wait one more sweep and miss its aggregation time.
  assign irq_due   = scan_due && (i_irq_vec == scan_r);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scan_r <= '0;
    end else begin
      scan_r <= (32'(scan_r) == NV - 1) ? '0 : scan_r + 1'b1;
    end
  end

  // Update aggregation state and request messages
  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      for (int v = 0; v < NV; v++) begin
        count_r[v] <= '0;
        stamp_r[v] <= '0;
      end
      pend_r <= '0;
      fire_r <= '0;
    end else begin
      for (int v = 0; v < NV; v++) begin
        if (i_fire_clr[v]) begin
          fire_r[v] <= 1'b0;
        end

        if (irq_ok && (i_irq_vec == VEC_W'(v))) begin
          if (irq_now || irq_full || irq_due) begin
            fire_r[v]  <= 1'b1;
            count_r[v] <= '0;
            pend_r[v]  <= 1'b0;
          end else begin
            count_r[v] <= irq_count;
            if (!pend_r[v]) begin
              pend_r[v]  <= 1'b1;
              stamp_r[v] <= quarter_r;
            end
          end
        end else if (scan_fire && (scan_r == VEC_W'(v))) begin
          fire_r[v]  <= 1'b1;
          count_r[v] <= '0;
          pend_r[v]  <= 1'b0;
        end
      end
    end
  end

  assign o_fire = fire_r;

  logic unused_cfg;
  assign unused_cfg = ^{i_cfg_wr.data[31:16], i_cfg_wr.addr[1:0], i_cfg_rd_addr[1:0]};

`ifndef SYNTHESIS
  a_now_has_no_count :
  assert property (@(posedge clk) disable iff (!rst_n)
                   irq_ok && (i_irq_vec == '0) |-> !pend_r[0] && (count_r[0] == '0));
  a_pend_has_count :
  assert property (@(posedge clk) disable iff (!rst_n) scan_fire |-> count_r[scan_r] != '0);

  // Remember the vector checked last cycle
  logic [VEC_W-1:0] scan_last_r;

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
