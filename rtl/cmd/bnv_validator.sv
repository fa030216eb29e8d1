// Command field checks and dispatch build

module bnv_validator
  import bnv_pkg::*;
#(
    parameter bit PI_EN = 1'b1,
    parameter bit SGL_EN = 1'b1,
    parameter int unsigned SET_W = 9,
    parameter int unsigned WAY_W = 3,
    parameter int unsigned QUEUES = NUM_QUEUES,
    parameter int unsigned NAMESPACES = NUM_NS
) (
    input logic clk,
    input logic rst_n,
    input logic i_clear,

    // Command with its key result
    input logic i_valid,
    output logic o_ready,
    input logic [TAG_W-1:0] i_tag,
    input sqe_t i_sqe,
    input logic i_conflict,
    input logic i_keyed,
    input logic [SET_W-1:0] i_set,
    input logic [WAY_W-1:0] i_way,

    // Namespace table and settings
    input ns_info_t i_nsi[NAMESPACES],
    input epoch_t i_epoch[NAMESPACES],
    input logic [NAMESPACES-1:0] i_written,
    input logic [NAMESPACES-1:0] i_active,
    input logic [3:0] i_mdts,
    input logic [QUEUES-1:0] i_sq_enabled,

    // Abort probe, answered in the same cycle
    input  logic             i_probe_valid,
    input  logic [TAG_W-1:0] i_probe_tag,
    output logic             o_probe_hit,

    // Checked command
    output logic o_valid,
    input logic i_ready,
    output cmd_t o_cmd,
    output logic o_ns_changed,
    output status_t o_status,
    output logic o_success,
    output logic o_keyed,
    output logic [SET_W-1:0] o_set,
    output logic [WAY_W-1:0] o_way,
    output logic o_busy,

    // Good command of a namespace left the range stage in the previous cycle
    output logic o_claim_valid,
    output logic [NS_W-1:0] o_claim_ns
);

  localparam logic [31:0] NSID_ALL = 32'hFFFF_FFFF;
  localparam int unsigned N_W = (NAMESPACES > 1) ? $clog2(NAMESPACES) : 1;
  localparam int unsigned Q_W = (QUEUES > 1) ? $clog2(QUEUES) : 1;

  // Decode stage
  logic                 a_valid_r;
  logic     [TAG_W-1:0] a_tag_r;
  logic     [QID_W-1:0] a_sqid_r;
  logic                 a_conflict_r;
  logic                 a_keyed_r;
  logic     [SET_W-1:0] a_set_r;
  logic     [WAY_W-1:0] a_way_r;
  logic     [CID_W-1:0] a_cid_r;
  logic     [      1:0] a_psdt_r;
  logic     [      1:0] a_fuse_r;
  logic     [      7:0] a_opcode_r;
  logic     [     31:0] a_nsid_r;
  logic     [     63:0] a_mptr_r;
  logic     [     63:0] a_dptr1_r;
  logic     [     63:0] a_dptr2_r;
  logic     [     31:0] a_dw10_r;
  logic     [     31:0] a_dw11_r;
  logic     [NLB_W-1:0] a_nlb_r;
  logic     [      5:0] a_prinfo_r;
  logic     [     31:0] a_dw14_r;
  logic     [     31:0] a_dw15_r;

  // Range stage
  logic                 b_valid_r;
  logic     [TAG_W-1:0] b_tag_r;
  logic     [QID_W-1:0] b_sqid_r;
  logic                 b_conflict_r;
  logic                 b_keyed_r;
  logic     [SET_W-1:0] b_set_r;
  logic     [WAY_W-1:0] b_way_r;
  logic     [      7:0] b_opcode_r;
  logic     [      1:0] b_psdt_r;
  logic     [CID_W-1:0] b_cid_r;
  logic     [     63:0] b_mptr_r;
  logic     [     63:0] b_dptr1_r;
  logic     [     63:0] b_dptr2_r;
  logic     [     31:0] b_dw10_r;
  logic     [     31:0] b_dw11_r;
  logic     [NLB_W-1:0] b_nlb_r;
  logic     [      5:0] b_prinfo_r;
  logic     [     31:0] b_dw14_r;
  logic     [     31:0] b_dw15_r;
  logic                 b_fuse_bad_r;
  logic                 b_opcode_bad_r;
  logic                 b_psdt_bad_r;
  logic                 b_ns_bad_r;
  logic                 b_prp_bad_r;
  logic                 b_sq_gone_r;
  logic                 b_lba_cmd_r;
  logic                 b_mdts_cmd_r;
  logic     [ NS_W-1:0] b_ns_r;
  logic                 b_flush_all_r;
  ns_info_t             b_nsi_r;
  epoch_t               b_epoch_r;
  logic                 b_changed_r;
  logic     [     32:0] b_end_low_r;
  logic     [     31:0] b_slba_high_r;
  logic     [     32:0] b_slba_high_inc_r;

  // Result stage
  logic                 c_valid_r;
  cmd_t                 c_cmd_r;
  logic                 c_changed_r;
  status_t              c_status_r;
  logic                 c_success_r;
  logic                 c_keyed_r;
  logic     [SET_W-1:0] c_set_r;
  logic     [WAY_W-1:0] c_way_r;

  logic                 a_take;
  logic                 b_ready;
  logic                 c_ready;
  logic                 a_opcode_ok;
  logic                 a_lba_cmd;
  logic                 a_mdts_cmd;
  logic                 a_data_cmd;
  logic                 a_flush_all;
  logic     [ NS_W-1:0] a_ns;
  logic     [  N_W-1:0] a_ns_index;
  logic                 a_nsid_range;
  logic     [     32:0] b_end_high;
  logic     [     64:0] b_end;
  logic                 b_lba_bad;
  logic                 b_mdts_bad;
  logic                 a_written;
  logic     [  N_W-1:0] b_ns_index;
  logic                 b_written;
  logic                 b_ns_changed;
  logic     [  N_W-1:0] c_ns_index;
  logic                 c_written;
  logic                 claim_valid_r;
  logic     [ NS_W-1:0] claim_ns_r;
  status_t              b_status;
  cmd_t                 b_cmd;
  logic                 b_move;
  logic                 probe_now;
  logic                 probe_store;
  logic                 kill_r;
  logic     [TAG_W-1:0] kill_tag_r;
  logic                 b_kill;

  // Advance each stage when the next one has room. The input takes a command only into an
  // empty first stage, so the key stage never waits on the dispatch ready.
  assign c_ready = !c_valid_r || i_ready;
  assign b_ready = !b_valid_r || c_ready;
  assign o_ready = rst_n && !a_valid_r;
  assign a_take  = i_valid && !a_valid_r;

  // Register the entry fields. They load in every cycle in which the stage is empty, so the
  // key compare that decides the take drives only the valid flop.
  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      a_valid_r <= 1'b0;
    end else if (a_take) begin
      a_valid_r <= 1'b1;
    end else if (b_ready) begin
      a_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!a_valid_r) begin
      a_tag_r      <= i_tag;
      a_sqid_r     <= i_sqe.sqid;
      a_conflict_r <= i_conflict;
      a_keyed_r    <= i_keyed;
      a_set_r      <= i_set;
      a_way_r      <= i_way;
      a_opcode_r   <= i_sqe.sqe[7:0];
      a_fuse_r     <= i_sqe.sqe[9:8];
      a_psdt_r     <= i_sqe.sqe[15:14];
      a_cid_r      <= i_sqe.sqe[31:16];
      a_nsid_r     <= i_sqe.sqe[32+:32];
      a_mptr_r     <= i_sqe.sqe[128+:64];
      a_dptr1_r    <= i_sqe.sqe[192+:64];
      a_dptr2_r    <= i_sqe.sqe[256+:64];
      a_dw10_r     <= i_sqe.sqe[320+:32];
      a_dw11_r     <= i_sqe.sqe[352+:32];
      a_nlb_r      <= i_sqe.sqe[384+:NLB_W];
      a_prinfo_r   <= i_sqe.sqe[409+:6];
      a_dw14_r     <= i_sqe.sqe[448+:32];
      a_dw15_r     <= i_sqe.sqe[480+:32];
    end
  end

  // Classify the opcode
  always_comb begin
    a_opcode_ok = 1'b1;
    a_lba_cmd   = 1'b0;
    a_mdts_cmd  = 1'b0;
    a_data_cmd  = 1'b0;
    case (a_opcode_r)
      OPC_FLUSH: ;
      OPC_WRITE, OPC_READ, OPC_COMPARE: begin
        a_lba_cmd  = 1'b1;
        a_mdts_cmd = 1'b1;
        a_data_cmd = 1'b1;
      end
      OPC_WRITE_ZEROES, OPC_VERIFY: a_lba_cmd = 1'b1;
      OPC_DSM: a_data_cmd = 1'b1;
      default: a_opcode_ok = 1'b0;
    endcase
  end

  // Look up the namespace
  assign a_flush_all = (a_opcode_r == OPC_FLUSH) && (a_nsid_r == NSID_ALL);
  assign a_nsid_range = (a_nsid_r != '0) && (a_nsid_r <= 32'(NAMESPACES));
  assign a_ns = a_flush_all ? '0 : NS_W'(a_nsid_r - 1'b1);
  assign a_ns_index = N_W'(a_ns);

  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      b_valid_r <= 1'b0;
    end else if (b_ready) begin
      b_valid_r <= a_valid_r;
    end
  end

  // Run the field checks and the low half of the end LBA
  always_ff @(posedge clk) begin
    if (b_ready && a_valid_r) begin
      b_tag_r <= a_tag_r;
      b_sqid_r <= a_sqid_r;
      b_conflict_r <= a_conflict_r;
      b_keyed_r <= a_keyed_r;
      b_set_r <= a_set_r;
      b_way_r <= a_way_r;
      b_opcode_r <= a_opcode_r;
      b_psdt_r <= a_psdt_r;
      b_cid_r <= a_cid_r;
      b_mptr_r <= a_mptr_r;
      b_dptr1_r <= a_dptr1_r;
      b_dptr2_r <= a_dptr2_r;
      b_dw10_r <= a_dw10_r;
      b_dw11_r <= a_dw11_r;
      b_nlb_r <= a_nlb_r;
      b_prinfo_r <= a_prinfo_r;
      b_dw14_r <= a_dw14_r;
      b_dw15_r <= a_dw15_r;
      b_fuse_bad_r <= (a_fuse_r != 2'b00);
      b_opcode_bad_r <= !a_opcode_ok;
      b_psdt_bad_r <= (a_psdt_r == 2'b11) || (a_psdt_r != 2'b00 && !SGL_EN);
      b_ns_bad_r <= !a_flush_all && (!a_nsid_range || !i_active[a_ns_index]);
      b_prp_bad_r <= a_data_cmd && (a_psdt_r == 2'b00) && (a_dptr1_r[1:0] != 2'b00);
      b_sq_gone_r       <= (32'(a_sqid_r) < QUEUES) &&
                           !i_sq_enabled[(32'(a_sqid_r) < QUEUES) ? Q_W'(a_sqid_r) : '0];
      b_lba_cmd_r <= a_lba_cmd;
      b_mdts_cmd_r <= a_mdts_cmd;
      b_ns_r <= a_ns;
      b_flush_all_r <= a_flush_all;
      b_nsi_r <= a_flush_all ? '0 : i_nsi[a_ns_index];
      b_epoch_r <= i_epoch[a_ns_index];
      b_end_low_r <= {1'b0, a_dw10_r} + {17'b0, a_nlb_r} + 33'd1;
      b_slba_high_r <= a_dw11_r;
      b_slba_high_inc_r <= {1'b0, a_dw11_r} + 33'd1;
    end
  end

  // Note a write of the entry from the cycle it is read until the command leaves the range
  // stage. The read takes the old entry in a write's own cycle, so that cycle counts too.
  assign a_written = a_nsid_range && i_written[a_ns_index];
  assign b_ns_index = N_W'(b_ns_r);
  assign b_written = (32'(b_ns_r) < NAMESPACES) && i_written[b_ns_index];
  assign b_ns_changed = !b_flush_all_r && (b_changed_r || b_written);

  always_ff @(posedge clk) begin
    if (b_ready && a_valid_r) begin
      b_changed_r <= a_written;
    end else if (b_valid_r) begin
      b_changed_r <= b_changed_r || b_written;
    end
  end

  // Finish the end LBA and compare it with the namespace size
  assign b_end_high = b_end_low_r[32] ? b_slba_high_inc_r : {1'b0, b_slba_high_r};
  assign b_end = {b_end_high, b_end_low_r[31:0]};
  assign b_lba_bad = b_lba_cmd_r &&
      ((b_end[64:NSZE_W] != '0) || (b_end[NSZE_W-1:0] > b_nsi_r.nsze));

  // Check the transfer size against MDTS
  always_comb begin
    logic [4:0] shift;
    shift = {1'b0, i_mdts} + (b_nsi_r.lbads4k ? 5'd0 : 5'd3);
    b_mdts_bad = b_mdts_cmd_r && (i_mdts != '0) && (shift < 5'(NLB_W)) &&
        ((b_nlb_r >> shift) != '0);
  end

  // Take the first failing check
  always_comb begin
    if (b_kill) begin
      b_status = ST_ABORT_REQ;
    end else if (b_sq_gone_r) begin
      b_status = ST_ABORT_SQ_DEL;
    end else if (b_conflict_r) begin
      b_status = ST_CID_CONFLICT;
    end else if (b_fuse_bad_r) begin
      b_status = ST_INVALID_FIELD;
    end else if (b_opcode_bad_r) begin
      b_status = ST_INVALID_OPCODE;
    end else if (b_psdt_bad_r) begin
      b_status = ST_INVALID_FIELD;
    end else if (b_ns_bad_r) begin
      b_status = ST_INVALID_NS;
    end else if (b_lba_bad) begin
      b_status = ST_LBA_RANGE;
    end else if (b_mdts_bad) begin
      b_status = ST_INVALID_FIELD;
    end else if (b_prp_bad_r) begin
      b_status = ST_INVALID_PRP_OFFSET;
    end else if (b_ns_changed) begin
      b_status = ST_INVALID_NS;
    end else begin
      b_status = ST_SUCCESS;
    end
  end

  // Mark an aborted command, which leaves the range stage with 07h whatever its checks say.
  // Only one mark is held, and a probe that finds it busy misses and is repeated.
  assign b_move = b_valid_r && c_ready;
  assign probe_now = i_probe_valid && b_move && (b_tag_r == i_probe_tag) &&
                     !(kill_r && (kill_tag_r == i_probe_tag));
  assign probe_store = i_probe_valid && !kill_r &&
                       ((a_valid_r && (a_tag_r == i_probe_tag)) ||
                        (b_valid_r && !b_move && (b_tag_r == i_probe_tag)));
  assign o_probe_hit = probe_now || probe_store;
  assign b_kill = probe_now || (kill_r && (kill_tag_r == b_tag_r));

  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      kill_r <= 1'b0;
    end else if (probe_store) begin
      kill_r <= 1'b1;
    end else if (b_move && (kill_tag_r == b_tag_r)) begin
      kill_r <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (probe_store) begin
      kill_tag_r <= i_probe_tag;
    end
  end

  // Build the dispatched command
  always_comb begin
    b_cmd        = '0;
    b_cmd.tag    = b_tag_r;
    b_cmd.sqid   = b_sqid_r;
    b_cmd.cid    = b_cid_r;
    b_cmd.opcode = b_opcode_r;
    b_cmd.ns     = b_ns_r;
    b_cmd.ns_all = b_flush_all_r;
    b_cmd.psdt   = b_psdt_r;
    b_cmd.dptr1  = b_dptr1_r;
    b_cmd.dptr2  = b_dptr2_r;
    b_cmd.mptr   = b_mptr_r;
    b_cmd.nsi    = b_nsi_r;
    if (b_lba_cmd_r) begin
      b_cmd.slba   = {b_dw11_r, b_dw10_r};
      b_cmd.nlb    = b_nlb_r;
      b_cmd.fua    = b_prinfo_r[5];
      // Drop PRINFO in a build without PI, so metadata passes as it is
      b_cmd.pract  = PI_EN && b_prinfo_r[4];
      b_cmd.prchk  = PI_EN ? b_prinfo_r[3:1] : 3'b000;
      b_cmd.deac   = (b_opcode_r == OPC_WRITE_ZEROES) && b_prinfo_r[0];
      b_cmd.eilbrt = b_dw14_r;
      b_cmd.elbat  = b_dw15_r[15:0];
      b_cmd.elbatm = b_dw15_r[31:16];
    end
    if (b_opcode_r == OPC_DSM) begin
      b_cmd.dsm_nr  = b_dw10_r[7:0];
      b_cmd.dsm_ad  = b_dw11_r[2];
      b_cmd.dsm_idw = b_dw11_r[1];
      b_cmd.dsm_idr = b_dw11_r[0];
    end

    b_cmd.ns_epoch = b_epoch_r;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      c_valid_r <= 1'b0;
    end else if (c_ready) begin
      c_valid_r <= b_valid_r;
    end
  end

  always_ff @(posedge clk) begin
    if (c_ready && b_valid_r) begin
      c_cmd_r     <= b_cmd;
      c_status_r  <= b_status;
      c_success_r <= (b_status == ST_SUCCESS);
      c_keyed_r   <= b_keyed_r;
      c_set_r     <= b_set_r;
      c_way_r     <= b_way_r;
    end
  end

  // Note a write of the entry while the command waits in the output register. The dispatch
  // queue takes this flop in place of a count compare in the push cycle, which would drive
  // the queue's output and buffer enables from the namespace mux.
  assign c_ns_index = N_W'(c_cmd_r.ns);
  assign c_written  = !c_cmd_r.ns_all && (32'(c_cmd_r.ns) < NAMESPACES) && i_written[c_ns_index];

  always_ff @(posedge clk) begin
    if (c_ready && b_valid_r) begin
      c_changed_r <= b_ns_changed;
    end else if (c_valid_r) begin
      c_changed_r <= c_changed_r || c_written;
    end
  end

  // Claim the namespace count for a good command, which now holds the entry it was checked with
  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      claim_valid_r <= 1'b0;
    end else begin
      claim_valid_r <= b_move && (b_status == ST_SUCCESS) && !b_flush_all_r;
    end
  end

  always_ff @(posedge clk) begin
    if (b_move) begin
      claim_ns_r <= b_ns_r;
    end
  end

  assign o_claim_valid = claim_valid_r;
  assign o_claim_ns = claim_ns_r;

  assign o_valid  = c_valid_r;
  assign o_cmd    = c_cmd_r;
  assign o_ns_changed = c_changed_r;
  assign o_status = c_status_r;
  assign o_success = c_success_r;
  assign o_keyed  = c_keyed_r;
  assign o_set    = c_set_r;
  assign o_way    = c_way_r;
  assign o_busy   = a_valid_r || b_valid_r || c_valid_r;

`ifndef SYNTHESIS
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n || i_clear)
                   o_valid && !i_ready |=> o_valid && $stable(
      o_cmd
  ) && $stable(
      o_status
  ));
  a_lba_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   o_valid && o_status == ST_SUCCESS &&
                   (o_cmd.opcode inside
                    {OPC_READ, OPC_WRITE, OPC_COMPARE, OPC_VERIFY, OPC_WRITE_ZEROES}) |->
                   (65'(o_cmd.slba) + 65'(o_cmd.nlb) + 65'd1) <= 65'(o_cmd.nsi.nsze));
  a_kill_reaches_range :
  assert property (@(posedge clk) disable iff (!rst_n || i_clear)
                   kill_r |-> (a_valid_r && a_tag_r == kill_tag_r) ||
                              (b_valid_r && b_tag_r == kill_tag_r));
  a_flush_all_ns :
  assert property (@(posedge clk) disable iff (!rst_n)
                   o_valid && o_status == ST_SUCCESS && o_cmd.opcode == OPC_FLUSH |->
                   o_cmd.nlb == '0 && o_cmd.slba == '0);
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !o_ready);
  a_good_stamp_current :
  assert property (@(posedge clk) disable iff (!rst_n || i_clear)
                   b_move && (b_status == ST_SUCCESS) && !b_flush_all_r |->
                   (32'(b_ns_r) < NAMESPACES) && (b_epoch_r == i_epoch[b_ns_index]));
`endif

endmodule
