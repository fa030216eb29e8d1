// Back-end timeout watchdog

module bnv_exc_wdog
  import bnv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic i_clear,

    // Timeout in cycles, zero disables
    input logic [31:0] i_timeout,

    // Arm and disarm per slot
    input logic              i_arm_valid,
    input logic [SLOT_W-1:0] i_arm_slot,
    input logic              i_disarm_valid,
    input logic [SLOT_W-1:0] i_disarm_slot,

    // Expired slot
    output logic              o_timeout_valid,
    input  logic              i_timeout_ready,
    output logic [SLOT_W-1:0] o_timeout_slot
);

  localparam int unsigned TIME_W = 32;

  logic [   TIME_W-1:0] now_r;
  logic [NUM_SLOTS-1:0] armed_r;
  logic [   SLOT_W-1:0] scan_r;
  logic                 s1_valid_r;
  logic [   SLOT_W-1:0] s1_slot_r;
  logic                 s2_valid_r;
  logic [   SLOT_W-1:0] s2_slot_r;
  logic [   TIME_W-1:0] s2_elapsed_r;
  logic [   TIME_W-1:0] timeout_r;
  logic                 out_valid_r;
  logic [   SLOT_W-1:0] out_slot_r;
  logic                 out_live_r;
  logic [   TIME_W-1:0] start_time;
  logic                 report;
  logic                 s0_touched;
  logic                 s1_touched;
  logic                 s2_touched;
  logic                 expired;

  assign report = out_valid_r && i_timeout_ready;

  // A slot is touched by an arm, a disarm or its own report
  function automatic logic touches(input logic [SLOT_W-1:0] slot, input logic arm_valid,
                                   input logic [SLOT_W-1:0] arm_slot, input logic disarm_valid,
                                   input logic [SLOT_W-1:0] disarm_slot, input logic report_valid,
                                   input logic [SLOT_W-1:0] report_slot);
    return (arm_valid && (arm_slot == slot)) || (disarm_valid && (disarm_slot == slot)) ||
        (report_valid && (report_slot == slot));
  endfunction

  assign s0_touched = touches(
      scan_r, i_arm_valid, i_arm_slot, i_disarm_valid, i_disarm_slot, report, out_slot_r
  );
  assign s1_touched = touches(
      s1_slot_r, i_arm_valid, i_arm_slot, i_disarm_valid, i_disarm_slot, report, out_slot_r
  );
  assign s2_touched = touches(
      s2_slot_r, i_arm_valid, i_arm_slot, i_disarm_valid, i_disarm_slot, report, out_slot_r
  );

  // Keep start times, written at arm and read by the scanner
  bnv_ram_1r1w #(
      .DEPTH(NUM_SLOTS),
      .WIDTH(TIME_W)
  ) u_start_ram (
      .clk    (clk),
      .i_we   (i_arm_valid),
      .i_waddr(i_arm_slot),
      .i_wdata(now_r),
      .i_re   (1'b1),
      .i_raddr(scan_r),
      .o_rdata(start_time)
  );

  // Scanner, one slot a cycle. A slot touched while it is in the pipeline is
  // dropped and seen again on the next pass, so a stale start time is never
  // compared.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now_r        <= '0;
      scan_r       <= '0;
      s1_valid_r   <= 1'b0;
      s1_slot_r    <= '0;
      s2_valid_r   <= 1'b0;
      s2_slot_r    <= '0;
      s2_elapsed_r <= '0;
      timeout_r    <= '0;
    end else begin
      now_r        <= now_r + 1'b1;
      scan_r       <= scan_r + 1'b1;
      timeout_r    <= i_timeout;

      s1_valid_r   <= armed_r[scan_r] && !s0_touched && !i_clear;
      s1_slot_r    <= scan_r;

      s2_valid_r   <= s1_valid_r && !s1_touched && !i_clear;
      s2_slot_r    <= s1_slot_r;
      s2_elapsed_r <= now_r - start_time;
    end
  end

  assign expired = s2_valid_r && !s2_touched && !i_clear && (timeout_r != '0) &&
                   (s2_elapsed_r > timeout_r);

  // Track armed slots, an arm wins over a disarm of the same slot
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed_r <= '0;
    end else if (i_clear) begin
      armed_r <= '0;
    end else begin
      if (report && out_live_r) begin
        armed_r[out_slot_r] <= 1'b0;
      end
      if (i_disarm_valid) begin
        armed_r[i_disarm_slot] <= 1'b0;
      end
      if (i_arm_valid) begin
        armed_r[i_arm_slot] <= 1'b1;
      end
    end
  end

  // Hold one report
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_r <= 1'b0;
      out_slot_r  <= '0;
      out_live_r  <= 1'b0;
    end else begin
      if (report) begin
        out_valid_r <= 1'b0;
      end else if (!out_valid_r && expired) begin
        out_valid_r <= 1'b1;
        out_slot_r  <= s2_slot_r;
        out_live_r  <= 1'b1;
      end else if (out_valid_r && i_arm_valid && (i_arm_slot == out_slot_r)) begin
        // A new arm of the reported slot must survive the report
        out_live_r <= 1'b0;
      end
    end
  end

  assign o_timeout_valid = out_valid_r && rst_n;
  assign o_timeout_slot  = out_slot_r;

`ifndef SYNTHESIS
  a_timeout_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   o_timeout_valid && !i_timeout_ready |=> o_timeout_valid && $stable(
      o_timeout_slot
  ));
  a_expired_is_armed :
  assert property (@(posedge clk) disable iff (!rst_n) expired |-> armed_r[s2_slot_r]);
  a_report_disarms :
  assert property (@(posedge clk) disable iff (!rst_n)
                   report && out_live_r && !i_arm_valid && !i_clear |=> !armed_r[$past(
      out_slot_r
  )]);
`endif

endmodule
