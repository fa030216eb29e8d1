// SQE fetch return path

module bnv_fetch_ret
  import bnv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic i_clear,
    input logic i_stop,

    // Outstanding fetch of the returning beat
    input logic i_desc_valid,
    input logic i_desc_wait,
    output logic o_desc_pop,
    input logic [QID_W-1:0] i_desc_qid,
    input logic i_desc_admin,
    input logic [FETCH_CNT_W-1:0] i_desc_count,
    input logic [QPTR_W-1:0] i_desc_head,

    // Returned beats
    input logic i_beat_valid,
    output logic o_beat_ready,
    input host_rd_beat_t i_beat,
    input logic [FETCH_ENTRY_W-1:0] i_beat_entry,

    // Entries and head reports
    output logic o_sqe_valid,
    input logic i_sqe_ready,
    output sqe_t o_sqe,
    output logic o_asqe_valid,
    input logic i_asqe_ready,
    output sqe_t o_asqe,
    output logic o_sqhead_valid,
    input logic i_sqhead_ready,
    output sq_head_t o_sqhead,

    // Events for the queue state
    output logic o_fetch_err,
    output logic o_io_drop,
    output logic [QID_W-1:0] o_io_drop_qid,
    output logic o_admin_drop,
    output logic o_admin_busy,
    output logic o_idle
);

  localparam int unsigned HALF_W = SQE_W / 2;

  logic                         second_r;
  logic     [  FETCH_CNT_W-1:0] index_r;
  logic                         drop_r;
  logic     [       HALF_W-1:0] low_r;
  logic     [FETCH_ENTRY_W-1:0] entry_r;

  // I/O and admin output registers
  logic                         io_valid_r;
  logic                         io_report_r;
  sqe_t                         io_r;
  logic     [       QPTR_W-1:0] io_head_r;
  logic                         admin_valid_r;
  logic                         admin_report_r;
  sqe_t                         admin_r;
  logic     [       QPTR_W-1:0] admin_head_r;

  // Head reports waiting for the shared report register
  logic                         io_report_valid_r;
  sq_head_t                     io_report_head_r;
  logic                         admin_report_valid_r;
  sq_head_t                     admin_report_head_r;
  logic                         head_valid_r;
  sq_head_t                     head_r;

  logic                         io_take;
  logic                         admin_take;
  logic                         io_free;
  logic                         admin_free;
  logic                         dest_free;
  logic                         beat_take;
  logic                         drop_now;
  logic                         last_entry;
  logic                         entry_done;
  logic                         load;
  logic                         head_free;
  logic                         io_report_move;
  logic                         admin_report_move;

  // Hold an entry that reports the head until its class has no report waiting
  assign o_sqe_valid = io_valid_r && !(io_report_r && io_report_valid_r);
  assign o_asqe_valid = admin_valid_r && !(admin_report_r && admin_report_valid_r);
  assign o_sqe = io_r;
  assign o_asqe = admin_r;
  assign io_take = o_sqe_valid && i_sqe_ready;
  assign admin_take = o_asqe_valid && i_asqe_ready;
  assign io_free = !io_valid_r || io_take;
  assign admin_free = !admin_valid_r || admin_take;
  assign dest_free = i_desc_admin ? admin_free : io_free;

  // Accept beats of one fetch at a time, in any order across fetches
  assign drop_now = i_stop || drop_r || i_beat.err;
  assign o_beat_ready = rst_n && (!second_r || drop_now || dest_free);
  assign beat_take = i_beat_valid && o_beat_ready;
  assign last_entry = (index_r == i_desc_count - 1'b1);
  assign entry_done = beat_take && second_r;
  assign o_desc_pop = entry_done && last_entry;
  assign load = entry_done && !drop_now;

  // Track the position inside the fetch
  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      second_r <= 1'b0;
      index_r  <= '0;
      drop_r   <= 1'b0;
    end else if (beat_take) begin
      second_r <= !second_r;
      if (entry_done) begin
        index_r <= last_entry ? '0 : index_r + 1'b1;
      end
      if (entry_done && last_entry) begin
        drop_r <= 1'b0;
      end else if (i_beat.err) begin
        drop_r <= 1'b1;
      end
    end
  end

  // Keep the first half of the entry
  always_ff @(posedge clk) begin
    if (beat_take && !second_r) begin
      low_r   <= i_beat.data;
      entry_r <= i_beat_entry;
    end
  end

  // Load the output register of the entry's class on the second beat
  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      io_valid_r  <= 1'b0;
      io_report_r <= 1'b0;
      io_head_r   <= '0;
      io_r        <= '0;
    end else if (load && !i_desc_admin) begin
      io_valid_r  <= 1'b1;
      io_report_r <= last_entry;
      io_head_r   <= i_desc_head;
      io_r.sqid   <= i_desc_qid;
      io_r.sqe    <= {i_beat.data, low_r};
    end else if (io_take) begin
      io_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      admin_valid_r  <= 1'b0;
      admin_report_r <= 1'b0;
      admin_head_r   <= '0;
      admin_r        <= '0;
    end else if (load && i_desc_admin) begin
      admin_valid_r  <= 1'b1;
      admin_report_r <= last_entry;
      admin_head_r   <= i_desc_head;
      admin_r.sqid   <= i_desc_qid;
      admin_r.sqe    <= {i_beat.data, low_r};
    end else if (admin_take) begin
      admin_valid_r <= 1'b0;
    end
  end

  // Queue the head report of each class once the last entry of a fetch is taken
  assign head_free = !head_valid_r || i_sqhead_ready;
  assign admin_report_move = admin_report_valid_r && head_free;
  assign io_report_move = io_report_valid_r && head_free && !admin_report_valid_r;

  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      io_report_valid_r    <= 1'b0;
      io_report_head_r     <= '0;
      admin_report_valid_r <= 1'b0;
      admin_report_head_r  <= '0;
    end else begin
      if (io_take && io_report_r) begin
        io_report_valid_r     <= 1'b1;
        io_report_head_r.sqid <= io_r.sqid;
        io_report_head_r.head <= io_head_r;
      end else if (io_report_move) begin
        io_report_valid_r <= 1'b0;
      end
      if (admin_take && admin_report_r) begin
        admin_report_valid_r     <= 1'b1;
        admin_report_head_r.sqid <= admin_r.sqid;
        admin_report_head_r.head <= admin_head_r;
      end else if (admin_report_move) begin
        admin_report_valid_r <= 1'b0;
      end
    end
  end

  // Report the head, admin first
  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      head_valid_r <= 1'b0;
      head_r       <= '0;
    end else if (admin_report_move) begin
      head_valid_r <= 1'b1;
      head_r       <= admin_report_head_r;
    end else if (io_report_move) begin
      head_valid_r <= 1'b1;
      head_r       <= io_report_head_r;
    end else if (i_sqhead_ready) begin
      head_valid_r <= 1'b0;
    end
  end

  assign o_sqhead_valid = head_valid_r;
  assign o_sqhead = head_r;
  assign o_admin_busy = admin_valid_r;

  // Raise queue events
  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      o_fetch_err   <= 1'b0;
      o_io_drop     <= 1'b0;
      o_io_drop_qid <= '0;
      o_admin_drop  <= 1'b0;
    end else begin
      o_fetch_err   <= beat_take && i_beat.err && !drop_r;
      o_io_drop     <= entry_done && drop_now && !i_desc_admin;
      o_io_drop_qid <= i_desc_qid;
      o_admin_drop  <= entry_done && drop_now && i_desc_admin;
    end
  end

  assign o_idle = !io_valid_r && !admin_valid_r && !io_report_valid_r && !admin_report_valid_r &&
      !head_valid_r;

`ifndef SYNTHESIS
  a_beat_has_fetch :
  assert property (@(posedge clk) disable iff (!rst_n || i_clear) i_beat_valid |-> i_desc_valid);
  a_beat_queue_order :
  assert property (@(posedge clk) disable iff (!rst_n || i_clear) i_beat_valid |-> !i_desc_wait);
  a_beat_one_fetch :
  assert property (@(posedge clk) disable iff (!rst_n || i_clear)
                   i_beat_valid && (second_r || index_r != '0) |-> i_beat_entry == entry_r);
  a_last_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
                   beat_take && !i_beat.err |-> (i_beat.last == (second_r && last_entry)));
  a_count_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) i_desc_valid |-> (i_desc_count != '0));
  a_sqe_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   o_sqe_valid && !i_sqe_ready |=> o_sqe_valid && $stable(
      o_sqe
  ));
  a_asqe_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   o_asqe_valid && !i_asqe_ready |=> o_asqe_valid && $stable(
      o_asqe
  ));
  a_head_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   o_sqhead_valid && !i_sqhead_ready |=> o_sqhead_valid && $stable(
      o_sqhead
  ));
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !o_beat_ready);
`endif

endmodule
