// SQ pick, admin first then round robin or weighted round robin

module bnv_sq_pick
  import bnv_pkg::*;
#(
    parameter bit WRR_EN = 1'b1,
    parameter int unsigned QUEUES = NUM_QUEUES
) (
    input logic clk,
    input logic rst_n,
    input logic i_clear,

    // Queues with work
    input logic [QUEUES-1:0] i_work,
    input logic [1:0] i_prio[QUEUES],
    input logic i_io_ok,

    // Arbitration settings
    input logic i_wrr,
    input logic [7:0] i_weight_high,
    input logic [7:0] i_weight_medium,
    input logic [7:0] i_weight_low,

    // Registered pick
    output logic o_valid,
    output logic [QID_W-1:0] o_qid,
    input logic i_take
);

  localparam int unsigned IO_QUEUES = QUEUES - 1;
  localparam int unsigned IO_IDX_W = (IO_QUEUES > 1) ? $clog2(IO_QUEUES) : 1;
  localparam int unsigned NUM_CLASSES = WRR_EN ? 4 : 1;

  typedef enum logic [1:0] {
    CLASS_URGENT = 2'd0,
    CLASS_HIGH   = 2'd1,
    CLASS_MEDIUM = 2'd2,
    CLASS_LOW    = 2'd3
  } class_e;

  logic                     wrr_mode;
  logic   [  IO_QUEUES-1:0] class_req        [NUM_CLASSES];
  logic   [NUM_CLASSES-1:0] class_valid;
  logic   [   IO_IDX_W-1:0] class_idx        [NUM_CLASSES];
  logic   [NUM_CLASSES-1:0] class_advance;

  logic                     pick_valid_r;
  logic   [      QID_W-1:0] pick_qid_r;
  logic                     pick_admin_r;
  class_e                   pick_class_r;

  logic                     pick_valid;
  logic   [      QID_W-1:0] pick_qid;
  logic                     pick_admin;
  class_e                   pick_class;

  class_e                   weighted_class_r;
  logic   [            8:0] weighted_left_r;
  class_e                   weighted_pick;
  logic                     weighted_any;
  logic   [   IO_IDX_W-1:0] weighted_idx;
  logic                     weighted_take;
  logic   [            8:0] weighted_left;

  assign wrr_mode = WRR_EN && i_wrr;

  // Split I/O requests by class
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      for (int i = 0; i < IO_QUEUES; i++) begin
        class_req[c][i] = i_io_ok && i_work[i+1] && (!wrr_mode ? (c == 0) : (i_prio[i+1] == 2'(c)));
      end
    end
  end

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
    bnv_rr_pick #(
        .WIDTH(IO_QUEUES)
    ) u_rr (
        .clk          (clk),
        .rst_n        (rst_n),
        .i_clear      (i_clear),
        .i_req        (class_req[c]),
        .i_advance    (class_advance[c]),
        .i_advance_idx(IO_IDX_W'(pick_qid_r - 1'b1)),
        .o_valid      (class_valid[c]),
        .o_idx        (class_idx[c])
    );

    assign class_advance[c] = i_take && pick_valid_r && !pick_admin_r &&
        (pick_class_r == class_e'(c));
  end

  // Choose the weighted class, starting at the one being served
  function automatic class_e next_class(class_e c);
    case (c)
      CLASS_HIGH: return CLASS_MEDIUM;
      CLASS_MEDIUM: return CLASS_LOW;
      default: return CLASS_HIGH;
    endcase
  endfunction

  function automatic logic [8:0] class_weight(class_e c, logic [7:0] high_weight,
                                              logic [7:0] medium_weight, logic [7:0] low_weight);
    case (c)
      CLASS_HIGH: return {1'b0, high_weight} + 9'd1;
      CLASS_MEDIUM: return {1'b0, medium_weight} + 9'd1;
      default: return {1'b0, low_weight} + 9'd1;
    endcase
  endfunction

  if (WRR_EN) begin : g_weighted
    class_e second;
    class_e third;

    assign second = next_class(weighted_class_r);
    assign third = next_class(second);
    assign weighted_any = class_valid[CLASS_HIGH] || class_valid[CLASS_MEDIUM] ||
        class_valid[CLASS_LOW];

    always_comb begin
      if (class_valid[weighted_class_r]) begin
        weighted_pick = weighted_class_r;
      end else if (class_valid[second]) begin
        weighted_pick = second;
      end else begin
        weighted_pick = third;
      end
    end

    assign weighted_idx = class_idx[weighted_pick];
  end else begin : g_plain
    assign weighted_any  = 1'b0;
    assign weighted_pick = CLASS_HIGH;
    assign weighted_idx  = '0;
  end

  // Select admin, then urgent or plain round robin, then weighted
  always_comb begin
    pick_valid = 1'b0;
    pick_admin = 1'b0;
    pick_class = CLASS_URGENT;
    pick_qid   = '0;
    if (i_work[0]) begin
      pick_valid = 1'b1;
      pick_admin = 1'b1;
    end else if (class_valid[0]) begin
      pick_valid = 1'b1;
      pick_qid   = QID_W'(class_idx[0]) + 1'b1;
    end else if (weighted_any) begin
      pick_valid = 1'b1;
      pick_class = weighted_pick;
      pick_qid   = QID_W'(weighted_idx) + 1'b1;
    end
  end

  // Register the pick, and skip the cycle after a take while the pointers move
  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      pick_valid_r <= 1'b0;
      pick_admin_r <= 1'b0;
      pick_class_r <= CLASS_URGENT;
      pick_qid_r   <= '0;
    end else begin
      pick_valid_r <= pick_valid && !i_take;
      pick_admin_r <= pick_admin;
      pick_class_r <= pick_class;
      pick_qid_r   <= pick_qid;
    end
  end

  assign o_valid = pick_valid_r;
  assign o_qid = pick_qid_r;

  // Count picks against the weight of the class being served
  assign weighted_take = WRR_EN && i_take && pick_valid_r && !pick_admin_r &&
      (pick_class_r != CLASS_URGENT);
  assign weighted_left = (pick_class_r == weighted_class_r && weighted_left_r != '0) ?
      weighted_left_r : class_weight(
      pick_class_r, i_weight_high, i_weight_medium, i_weight_low
  );

  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      weighted_class_r <= CLASS_HIGH;
      weighted_left_r  <= '0;
    end else if (weighted_take) begin
      if (weighted_left == 9'd1) begin
        weighted_class_r <= next_class(pick_class_r);
        weighted_left_r <= class_weight(
            next_class(pick_class_r), i_weight_high, i_weight_medium, i_weight_low
        );
      end else begin
        weighted_class_r <= pick_class_r;
        weighted_left_r  <= weighted_left - 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  a_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) i_take |-> o_valid);
  a_io_pick_range :
  assert property (@(posedge clk) disable iff (!rst_n) o_valid |-> (32'(o_qid) < QUEUES));
  a_weighted_class :
  assert property (@(posedge clk) disable iff (!rst_n) weighted_class_r != CLASS_URGENT);
`endif

endmodule
