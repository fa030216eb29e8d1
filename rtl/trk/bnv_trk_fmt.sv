// Namespace format engine

module bnv_trk_fmt
  import bnv_pkg::*;
  import bnv_trk_pkg::*;
#(
    parameter  int unsigned NAMESPACES = NUM_NS,
    localparam int unsigned NS_INDEX_W = (NAMESPACES > 1) ? $clog2(NAMESPACES) : 1
) (
    input logic clk,
    input logic rst_n,

    // Shutdown in progress
    input logic i_shutdown,

    // Configuration bus
    input logic i_cfg_wr_valid,
    input cfg_wr_t i_cfg_wr,
    input logic [CFG_ADDR_W-1:0] i_rd_addr,
    output logic o_rd_hit,
    output logic [CFG_DATA_W-1:0] o_rd_data,

    // Namespace table, of which only size, base and block format are used, below NAMESPACES
    /* verilator lint_off UNUSEDSIGNAL */
    input ns_info_t i_nsi[NUM_NS],
    input logic [NUM_NS-1:0] i_ns_active,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic o_ns_lock_valid,
    output logic [NS_W-1:0] o_ns_lock_ns,
    input logic i_ns_wr_refused,

    // DSM engine hand-over
    input  logic i_dsm_busy,
    output logic o_hold_dsm,
    output logic o_owns_port,

    // Hints and inserts
    output logic  o_hint_valid,
    input  logic  i_hint_ready,
    output hint_t o_hint,
    output logic  o_ins_valid,
    input  logic  i_ins_ready,
    output pop_t  o_ins,

    // Insert and hint ports of the DSM engine, passed on while this engine does not own them
    input  logic  i_dsm_hint_valid,
    output logic  o_dsm_hint_ready,
    input  hint_t i_dsm_hint,
    input  logic  i_dsm_ins_valid,
    output logic  o_dsm_ins_ready,
    input  pop_t  i_dsm_ins,
    input  logic  i_dealloc_accepted,

    output logic o_busy
);

  localparam logic [CFG_ADDR_W-1:0] A_SLBA_LO = 16'h0224;
  localparam logic [CFG_ADDR_W-1:0] A_SLBA_HI = 16'h0228;
  localparam logic [CFG_ADDR_W-1:0] A_NLB_LO = 16'h022C;
  localparam logic [CFG_ADDR_W-1:0] A_NLB_HI = 16'h0230;
  localparam logic [CFG_ADDR_W-1:0] A_CTRL = 16'h0234;
  localparam logic [CFG_ADDR_W-1:0] A_STATUS = 16'h0238;
  localparam int unsigned NSID_W = 6;
  localparam int unsigned PIECE_SHIFT = 31;
  localparam int unsigned PENDING_W = 6;

  localparam logic [1:0] ERR_NONE = 2'd0;
  localparam logic [1:0] ERR_NAMESPACE = 2'd1;
  localparam logic [1:0] ERR_RANGE = 2'd2;
  localparam logic [1:0] ERR_SHUTDOWN = 2'd3;

  typedef enum logic [3:0] {
    S_IDLE,
    S_LOOKUP,
    S_CHECK,
    S_WAIT_DSM,
    S_PIECE,
    S_HINT,
    S_INSERT,
    S_DRAIN,
    S_END
  } state_e;

  state_e state_r;

  // Format registers
  logic [63:0] slba_r;
  logic [63:0] nlb_r;
  logic [NSID_W-1:0] nsid_r;
  logic hint_r;
  logic busy_r;
  logic done_r;
  logic [1:0] error_r;
  logic ns_write_refused_r;
  logic start;
  logic start_ns_valid;

  assign start = i_cfg_wr_valid && (i_cfg_wr.addr == A_CTRL) && i_cfg_wr.data[31] && !busy_r;
  assign start_ns_valid = (i_cfg_wr.data[NSID_W-1:0] != '0) &&
      (i_cfg_wr.data[NSID_W-1:0] <= NSID_W'(NAMESPACES));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slba_r <= '0;
      nlb_r  <= '0;
      nsid_r <= '0;
      hint_r <= 1'b0;
    end else if (i_cfg_wr_valid) begin
      case (i_cfg_wr.addr)
        A_SLBA_LO: slba_r[31:0] <= i_cfg_wr.data;
        A_SLBA_HI: slba_r[63:32] <= i_cfg_wr.data;
        A_NLB_LO:  nlb_r[31:0] <= i_cfg_wr.data;
        A_NLB_HI:  nlb_r[63:32] <= i_cfg_wr.data;
        A_CTRL: begin
          nsid_r <= i_cfg_wr.data[NSID_W-1:0];
          hint_r <= i_cfg_wr.data[8];
        end
        default:   ;
      endcase
    end
  end

  always_comb begin
    o_rd_hit  = 1'b1;
    o_rd_data = '0;
    case (i_rd_addr)
      A_SLBA_LO: o_rd_data = slba_r[31:0];
      A_SLBA_HI: o_rd_data = slba_r[63:32];
      A_NLB_LO: o_rd_data = nlb_r[31:0];
      A_NLB_HI: o_rd_data = nlb_r[63:32];
      A_CTRL: o_rd_data = {23'd0, hint_r, 2'd0, nsid_r};
      A_STATUS: o_rd_data = {27'd0, ns_write_refused_r, error_r, done_r, busy_r};
      default: o_rd_hit = 1'b0;
    endcase
  end

  // Job taken at START
  logic [NS_W-1:0] job_ns_r;
  logic [NS_W-1:0] job_index;
  logic job_ns_valid_r;
  logic job_hint_r;
  logic [63:0] job_slba_r;
  logic [64:0] job_end_r;
  logic job_to_end_r;
  logic job_shutdown_r;
  logic ns_ok_r;
  logic [NSZE_W-1:0] ns_nsze_r;
  logic [GLBA_W-1:0] ns_base_r;
  logic ns_lbads4k_r;
  logic ns_meta8_r;

  // Piece walk
  logic [NSZE_W-1:0] remain_r;
  logic [63:0] cur_slba_r;
  logic [GLBA_W-1:0] cur_glba_r;
  logic [END_W-1:0] cur_end_r;
  logic [31:0] piece_len_r;
  logic last_piece_r;
  logic [PENDING_W-1:0] pending_r;
  logic [31:0] piece_len;
  logic ins_take;

  // Read the namespace table below NAMESPACES only, which a valid NSID never leaves
  assign job_index = NS_W'(job_ns_r[NS_INDEX_W-1:0]);

  assign piece_len = (remain_r[NSZE_W-1:PIECE_SHIFT] != '0) ? 32'(1) << PIECE_SHIFT :
      32'(remain_r[PIECE_SHIFT-1:0]);
  // Own insert and hint ports, shared with the DSM engine
  logic  own_hint_valid;
  logic  own_hint_ready;
  hint_t own_hint;
  logic  own_ins_valid;
  logic  own_ins_ready;
  pop_t  own_ins;

  assign ins_take = own_ins_valid && own_ins_ready;

  // Checks, first failing one wins
  logic slba_outside;
  logic clip_to_end;

  assign slba_outside = (job_slba_r[63:NSZE_W] != '0) || (job_slba_r[NSZE_W-1:0] >= ns_nsze_r);
  assign clip_to_end  = job_to_end_r || (job_end_r > 65'(ns_nsze_r));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_r <= S_IDLE;
      busy_r <= 1'b0;
      done_r <= 1'b0;
      error_r <= ERR_NONE;
      job_ns_r <= '0;
      job_ns_valid_r <= 1'b0;
      job_hint_r <= 1'b0;
      job_slba_r <= '0;
      job_end_r <= '0;
      job_to_end_r <= 1'b0;
      job_shutdown_r <= 1'b0;
      ns_ok_r <= 1'b0;
      ns_nsze_r <= '0;
      ns_base_r <= '0;
      ns_lbads4k_r <= 1'b0;
      ns_meta8_r <= 1'b0;
      remain_r <= '0;
      cur_slba_r <= '0;
      cur_glba_r <= '0;
      cur_end_r <= '0;
      piece_len_r <= '0;
      last_piece_r <= 1'b0;
    end else begin
      case (state_r)
        S_IDLE: begin
          if (start) begin
            busy_r <= 1'b1;
            done_r <= 1'b0;
            error_r <= ERR_NONE;
            job_ns_r <= NS_W'(i_cfg_wr.data[NSID_W-1:0] - 1'b1);
            job_ns_valid_r <= start_ns_valid;
            job_hint_r <= i_cfg_wr.data[8];
            job_slba_r <= slba_r;
            job_end_r <= {1'b0, slba_r} + {1'b0, nlb_r};
            job_to_end_r <= (nlb_r == '0);
            job_shutdown_r <= i_shutdown;
            ns_ok_r <= start_ns_valid;
            state_r <= S_LOOKUP;
          end
        end

        // Take the namespace entry, locked from here to the end
        S_LOOKUP: begin
          ns_ok_r <= ns_ok_r && i_ns_active[job_index];
          ns_nsze_r <= i_nsi[job_index].nsze;
          ns_base_r <= i_nsi[job_index].base;
          ns_lbads4k_r <= i_nsi[job_index].lbads4k;
          ns_meta8_r <= i_nsi[job_index].meta8;
          state_r <= S_CHECK;
        end

        // Check and clip
        S_CHECK: begin
          cur_slba_r <= job_slba_r;
          cur_glba_r <= ns_base_r + job_slba_r[GLBA_W-1:0];
          remain_r <= clip_to_end ? ns_nsze_r - job_slba_r[NSZE_W-1:0] :
              NSZE_W'(job_end_r) - job_slba_r[NSZE_W-1:0];
          if (!ns_ok_r) begin
            error_r <= ERR_NAMESPACE;
            state_r <= S_END;
          end else if (slba_outside) begin
            error_r <= ERR_RANGE;
            state_r <= S_END;
          end else if (job_shutdown_r) begin
            // Refuse the format, because the drain flush may already be ahead of its deallocates
            error_r <= ERR_SHUTDOWN;
            state_r <= S_END;
          end else begin
            state_r <= S_WAIT_DSM;
          end
        end

        S_WAIT_DSM: begin
          if (!i_dsm_busy) begin
            state_r <= S_PIECE;
          end
        end

        // Size the next piece
        S_PIECE: begin
          piece_len_r <= piece_len;
          cur_end_r <= END_W'(cur_glba_r) + END_W'(piece_len);
          last_piece_r <= (remain_r == NSZE_W'(piece_len));
          state_r <= job_hint_r ? S_HINT : S_INSERT;
        end

        S_HINT: begin
          if (own_hint_ready) begin
            state_r <= S_INSERT;
          end
        end

        // Step past the inserted piece
        S_INSERT: begin
          if (own_ins_ready) begin
            remain_r   <= remain_r - NSZE_W'(piece_len_r);
            cur_slba_r <= cur_slba_r + 64'(piece_len_r);
            cur_glba_r <= GLBA_W'(cur_end_r);
            state_r    <= last_piece_r ? S_DRAIN : S_PIECE;
          end
        end

        S_DRAIN: begin
          if (pending_r == '0) begin
            state_r <= S_END;
          end
        end

        S_END: begin
          busy_r <= 1'b0;
          done_r <= 1'b1;
          job_ns_valid_r <= 1'b0;
          state_r <= S_IDLE;
        end

        default: state_r <= S_IDLE;
      endcase
    end
  end

  // Flag a refused write to the locked entry until the next START
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ns_write_refused_r <= 1'b0;
    end else if (start) begin
      ns_write_refused_r <= 1'b0;
    end else if (i_ns_wr_refused) begin
      ns_write_refused_r <= 1'b1;
    end
  end

  assign o_ns_lock_valid = busy_r && job_ns_valid_r;
  assign o_ns_lock_ns = job_ns_r;

  // Deallocates of this format not yet accepted by the back end
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_r <= '0;
    end else begin
      pending_r <= pending_r + PENDING_W'(ins_take) - PENDING_W'(i_dealloc_accepted);
    end
  end

  // Hint record and insert of the current piece
  assign own_hint_valid = (state_r == S_HINT);
  assign own_ins_valid  = (state_r == S_INSERT);

  always_comb begin
    own_hint = '0;
    own_hint.ns = job_ns_r;
    own_hint.slba = cur_slba_r;
    own_hint.nlb = piece_len_r;
    own_hint.ad = 1'b1;

    own_ins = '0;
    own_ins.kind = POP_INSERT;
    own_ins.ns = job_ns_r;
    own_ins.glba = cur_glba_r;
    own_ins.glba_end = cur_end_r;
    own_ins.len = piece_len_r;
    own_ins.lbads4k = ns_lbads4k_r;
    own_ins.meta8 = ns_meta8_r;
  end

  // DSM jobs are held from the cycle after START, and the ports change hands once the DSM engine is idle
  assign o_hold_dsm = busy_r;
  assign o_owns_port = (state_r == S_PIECE) || (state_r == S_HINT) || (state_r == S_INSERT) ||
      (state_r == S_DRAIN);
  assign o_busy = busy_r || (pending_r != '0);

  // Give the insert and hint ports to this engine while it owns them
  assign o_ins_valid = o_owns_port ? own_ins_valid : i_dsm_ins_valid;
  assign o_ins = o_owns_port ? own_ins : i_dsm_ins;
  assign own_ins_ready = o_owns_port && i_ins_ready;
  assign o_dsm_ins_ready = !o_owns_port && i_ins_ready;
  assign o_hint_valid = o_owns_port ? own_hint_valid : i_dsm_hint_valid;
  assign o_hint = o_owns_port ? own_hint : i_dsm_hint;
  assign own_hint_ready = o_owns_port && i_hint_ready;
  assign o_dsm_hint_ready = !o_owns_port && i_hint_ready;

`ifndef SYNTHESIS
  a_no_dsm_while_owned :
  assert property (@(posedge clk) disable iff (!rst_n) o_owns_port |-> !i_dsm_busy);
  a_accept_own :
  assert property (@(posedge clk) disable iff (!rst_n) i_dealloc_accepted |-> pending_r != '0);
  a_hint_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   own_hint_valid && !own_hint_ready |=> own_hint_valid && $stable(
      own_hint
  ));
  a_ins_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   own_ins_valid && !own_ins_ready |=> own_ins_valid && $stable(
      own_ins
  ));
  a_refused_while_locked :
  assert property (@(posedge clk) disable iff (!rst_n) i_ns_wr_refused |-> o_ns_lock_valid);
  a_lock_only_busy :
  assert property (@(posedge clk) disable iff (!rst_n) o_ns_lock_valid |-> busy_r);
  a_ns_below_size :
  assert property (@(posedge clk) disable iff (!rst_n)
                   job_ns_valid_r |-> (32'(job_ns_r) < NAMESPACES));
  a_piece_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) own_ins_valid |-> piece_len_r != '0);
`endif

endmodule
