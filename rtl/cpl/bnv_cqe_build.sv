// CQE build pipeline

module bnv_cqe_build
  import bnv_pkg::*;
#(
    parameter  int unsigned QUEUES = NUM_QUEUES,
    localparam int unsigned Q_W    = (QUEUES > 1) ? $clog2(QUEUES) : 1,
    localparam int unsigned BASE_W = HOST_ADDR_W - 12
) (
    input logic clk,
    input logic rst_n,
    input logic i_stop,
    input logic i_clear,

    // Completions
    input  logic  i_cpl_valid,
    output logic  o_cpl_ready,
    input  cpl_t  i_cpl,
    input  logic  i_acpl_valid,
    output logic  o_acpl_ready,
    input  acpl_t i_acpl,

    // SQ head reports
    input logic i_sqhead_valid,
    output logic o_sqhead_ready,
    input sq_head_t i_sqhead,
    input logic [QUEUES-1:0] i_sq_enabled,

    // CQ state
    output logic o_map_re,
    output logic [Q_W-1:0] o_map_raddr,
    output logic [QID_W-1:0] o_map_sqid,
    input logic [QID_W-1:0] i_map_cqid,
    input logic i_look_stall,
    output logic o_look_valid,
    output logic [QID_W-1:0] o_look_cqid,
    output logic [QID_W-1:0] o_cur_cqid,
    input logic i_cur_enable,
    input logic [QPTR_W-1:0] i_cur_tail,
    input logic i_cur_phase,
    input logic [VEC_W-1:0] i_cur_iv,
    input logic i_cur_ien,
    input logic [BASE_W-1:0] i_cur_base,
    output logic o_adv_valid,
    input logic i_adv_stall,

    // CQE writes
    output logic o_cqe_valid,
    input logic i_cqe_ready,
    output cpl_wr_t o_cqe,

    // Interrupt events, one per CQE written to a CQ with IEN set
    output logic o_irq_valid,
    output logic [VEC_W-1:0] o_irq_vec,
    output logic [VEC_W-1:0] o_irq_next_vec,

    output logic o_idle
);

  localparam int unsigned NQ = QUEUES;
  localparam int unsigned CQE_W = 128;

  // Take turns between admin and I/O completions
  logic last_admin_r;
  logic take_admin;
  logic a_free;
  logic a_load;
  logic [QID_W-1:0] in_sqid;

  assign take_admin = i_acpl_valid && (!i_cpl_valid || !last_admin_r);
  assign o_acpl_ready = rst_n && (i_stop || (a_free && take_admin));
  assign o_cpl_ready = rst_n && (i_stop || (a_free && !take_admin));
  assign a_load = !i_stop && a_free && (i_acpl_valid || i_cpl_valid);
  assign in_sqid = take_admin ? '0 : i_cpl.sqid;

  // Keep the latest head of each SQ
  logic [QPTR_W-1:0] sqhd_rdata;
  logic sqhd_we;

  assign o_sqhead_ready = rst_n;
  assign sqhd_we = i_sqhead_valid && (32'(i_sqhead.sqid) < NQ);

  bnv_ram_1r1w #(
      .DEPTH(NQ),
      .WIDTH(QPTR_W)
  ) u_sqhead (
      .clk    (clk),
      .i_we   (sqhd_we),
      .i_waddr(Q_W'(i_sqhead.sqid)),
      .i_wdata(i_sqhead.head),
      .i_re   (a_load),
      .i_raddr(o_map_raddr),
      .o_rdata(sqhd_rdata)
  );

  // Mark the SQs whose head has been reported since they were enabled
  // Reset, clear and enable write no RAM word, so an SQ gives head 0 until
  // its first report after the enable, as the arbiter's HEAD does.
  logic [NQ-1:0] sq_enabled_r;
  logic [NQ-1:0] head_set_r;
  logic [NQ-1:0] sq_enable_rise;

  assign sq_enable_rise = i_sq_enabled & ~sq_enabled_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sq_enabled_r <= '0;
      head_set_r   <= '0;
    end else begin
      sq_enabled_r <= i_sq_enabled;
      for (int q = 0; q < NQ; q++) begin
        if (i_clear || sq_enable_rise[q]) begin
          head_set_r[q] <= 1'b0;
        end else if (sqhd_we && (Q_W'(i_sqhead.sqid) == Q_W'(q))) begin
          head_set_r[q] <= 1'b1;
        end
      end
    end
  end

  // Register the completion
  logic a_valid_r;
  logic a_admin_r;
  logic [QID_W-1:0] a_sqid_r;
  logic [CID_W-1:0] a_cid_r;
  status_t a_status_r;
  logic [31:0] a_dw0_r;
  logic [31:0] a_dw1_r;
  logic a_fresh_r;
  logic a_head_set_r;
  logic [QPTR_W-1:0] a_sqhd_hold_r;
  logic [QPTR_W-1:0] a_sqhd_read;
  logic [QPTR_W-1:0] a_sqhd;
  logic a_to_b;
  logic b_free;

  assign a_sqhd_read = a_head_set_r ? sqhd_rdata : '0;
  assign a_sqhd = a_fresh_r ? a_sqhd_read : a_sqhd_hold_r;
  assign a_to_b = a_valid_r && b_free && !i_look_stall;
  assign a_free = !a_valid_r || a_to_b;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_valid_r <= 1'b0;
      a_admin_r <= 1'b0;
      a_sqid_r <= '0;
      a_cid_r <= '0;
      a_status_r <= '0;
      a_dw0_r <= '0;
      a_dw1_r <= '0;
      a_fresh_r <= 1'b0;
      a_head_set_r <= 1'b0;
      a_sqhd_hold_r <= '0;
      last_admin_r <= 1'b0;
    end else begin
      a_fresh_r <= a_load;
      a_head_set_r <= head_set_r[o_map_raddr];
      a_sqhd_hold_r <= a_sqhd;
      if (i_stop) begin
        a_valid_r <= 1'b0;
      end else if (a_load) begin
        a_valid_r <= 1'b1;
        a_admin_r <= take_admin;
        last_admin_r <= take_admin;
        if (take_admin) begin
          a_sqid_r   <= '0;
          a_cid_r    <= i_acpl.cid;
          a_status_r <= i_acpl.status;
          a_dw0_r    <= i_acpl.dw0;
          a_dw1_r    <= i_acpl.dw1;
        end else begin
          a_sqid_r   <= i_cpl.sqid;
          a_cid_r    <= i_cpl.cid;
          a_status_r <= i_cpl.status;
          a_dw0_r    <= i_cpl.dw0;
          a_dw1_r    <= '0;
        end
      end else if (a_to_b) begin
        a_valid_r <= 1'b0;
      end
    end
  end

  // Read the SQ's CQ with its head, and look up the CQ word
  assign o_map_re     = a_load;
  assign o_map_raddr  = (32'(in_sqid) < NQ) ? Q_W'(in_sqid) : '0;
  assign o_map_sqid   = a_sqid_r;
  assign o_look_valid = a_to_b;
  assign o_look_cqid  = a_admin_r ? '0 : i_map_cqid;

  // Hold the entry for its CQ state
  logic b_valid_r;
  logic [QID_W-1:0] b_cqid_r;
  logic [QID_W-1:0] b_sqid_r;
  logic [CID_W-1:0] b_cid_r;
  status_t b_status_r;
  logic [31:0] b_dw0_r;
  logic [31:0] b_dw1_r;
  logic [QPTR_W-1:0] b_sqhd_r;
  logic b_to_c;
  logic c_free;

  // A CQ table write-back takes the RAM write port, so the tail waits a cycle
  assign b_to_c = b_valid_r && c_free && !i_adv_stall;
  assign b_free = !b_valid_r || b_to_c;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_valid_r <= 1'b0;
      b_cqid_r <= '0;
      b_sqid_r <= '0;
      b_cid_r <= '0;
      b_status_r <= '0;
      b_dw0_r <= '0;
      b_dw1_r <= '0;
      b_sqhd_r <= '0;
    end else begin
      if (i_stop) begin
        b_valid_r <= 1'b0;
      end else if (a_to_b) begin
        b_valid_r  <= 1'b1;
        b_cqid_r   <= o_look_cqid;
        b_sqid_r   <= a_sqid_r;
        b_cid_r    <= a_cid_r;
        b_status_r <= a_status_r;
        b_dw0_r    <= a_dw0_r;
        b_dw1_r    <= a_dw1_r;
        b_sqhd_r   <= a_sqhd;
      end else if (b_to_c) begin
        b_valid_r <= 1'b0;
      end
    end
  end

  // Take the tail and phase, and advance the tail as the entry leaves
  assign o_cur_cqid  = b_cqid_r;
  assign o_adv_valid = b_to_c && !i_stop;

  // Build the entry
  logic [CQE_W-1:0] b_entry;

  assign b_entry = {
    b_status_r.dnr,
    b_status_r.more,
    2'b00,
    b_status_r.sct,
    b_status_r.sc,
    i_cur_phase,
    b_cid_r,
    8'd0,
    b_sqid_r,
    b_sqhd_r,
    b_dw1_r,
    b_dw0_r
  };

  // Register the CQE write
  logic c_valid_r;
  logic [BASE_W-1:0] c_base_r;
  logic [QPTR_W-1:0] c_tail_r;
  logic [CQE_W-1:0] c_entry_r;
  logic c_ien_r;
  logic [VEC_W-1:0] c_iv_r;
  logic [QID_W-1:0] c_cqid_r;
  logic c_push;

  assign c_push = c_valid_r && i_cqe_ready && !i_stop;
  assign c_free = !c_valid_r || c_push;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c_valid_r <= 1'b0;
      c_base_r <= '0;
      c_tail_r <= '0;
      c_entry_r <= '0;
      c_ien_r <= 1'b0;
      c_iv_r <= '0;
      c_cqid_r <= '0;
    end else begin
      if (i_stop) begin
        c_valid_r <= 1'b0;
      end else if (b_to_c) begin
        c_valid_r <= i_cur_enable;
        c_base_r  <= i_cur_base;
        c_tail_r  <= i_cur_tail;
        c_entry_r <= b_entry;
        c_ien_r   <= i_cur_ien;
        c_iv_r    <= i_cur_iv;
        c_cqid_r  <= b_cqid_r;
      end else if (c_push) begin
        c_valid_r <= 1'b0;
      end
    end
  end

  // Address the slot at the tail, the base being page aligned
  logic [BASE_W-1:0] c_page;

  assign c_page = c_base_r + BASE_W'(c_tail_r[QPTR_W-1:8]);
  assign o_cqe_valid = c_valid_r && !i_stop;
  assign o_cqe.addr = {c_page, c_tail_r[7:0], 4'd0};
  assign o_cqe.data = c_entry_r;
  assign o_cqe.msix = 1'b0;
  assign o_cqe.index = c_cqid_r;

  assign o_irq_valid = c_push && c_ien_r;
  assign o_irq_vec = c_iv_r;

  // Give the vector of the next cycle, so the coalescing count can be read ahead
  always_comb begin
    if (!rst_n) begin
      o_irq_next_vec = '0;
    end else if (!i_stop && b_to_c) begin
      o_irq_next_vec = i_cur_iv;
    end else begin
      o_irq_next_vec = c_iv_r;
    end
  end

  assign o_idle = !a_valid_r && !b_valid_r && !c_valid_r;

`ifndef SYNTHESIS
  a_cpl_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_cpl_valid && !o_cpl_ready |=> i_cpl_valid && $stable(
      i_cpl
  ));
  a_acpl_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_acpl_valid && !o_acpl_ready |=> i_acpl_valid && $stable(
      i_acpl
  ));
  a_cpl_sqid :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_cpl_valid && o_cpl_ready |-> (32'(i_cpl.sqid) < NQ));
  // A report in the cycle its SQ is enabled would be lost
  a_head_after_enable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sqhd_we |-> !sq_enable_rise[Q_W'(i_sqhead.sqid)]);
  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !((i_cpl_valid && o_cpl_ready && !i_stop) &&
                     (i_acpl_valid && o_acpl_ready && !i_stop)));
`endif

endmodule
