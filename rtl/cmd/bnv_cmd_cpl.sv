// Command completion and tag release

module bnv_cmd_cpl
  import bnv_pkg::*;
#(
    parameter  int unsigned SET_W = 9,
    parameter  int unsigned WAY_W = 3,
    parameter  int unsigned TAGS  = NUM_TAGS,
    localparam int unsigned T_W   = $clog2(TAGS)
) (
    input logic clk,
    input logic rst_n,
    input logic i_clear,
    input logic i_stop,

    // Per-tag context written at dispatch
    // Only the identity fields of a command are kept
    /* verilator lint_off UNUSEDSIGNAL */
    input logic i_ctx_we,
    input cmd_t i_ctx_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic i_ctx_keyed,
    input logic [SET_W-1:0] i_ctx_set,
    input logic [WAY_W-1:0] i_ctx_way,

    // Commands that failed validation
    input logic i_fail_valid,
    output logic o_fail_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input cmd_t i_fail_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input status_t i_fail_status,
    input logic i_fail_keyed,
    input logic [SET_W-1:0] i_fail_set,
    input logic [WAY_W-1:0] i_fail_way,

    // Command end from the scheduler
    input  logic  i_done_valid,
    output logic  o_done_ready,
    input  done_t i_done,

    // Completions and error records
    output logic o_cpl_valid,
    input logic i_cpl_ready,
    output cpl_t o_cpl,
    output logic o_err_valid,
    input logic i_err_ready,
    output err_rec_t o_err,

    // Released tag
    output logic o_release,
    output logic [T_W-1:0] o_release_tag,
    output logic [QID_W-1:0] o_release_sqid,
    output logic o_release_keyed,
    output logic [SET_W-1:0] o_release_set,
    output logic [WAY_W-1:0] o_release_way,

    // Abort query, answered in the same cycle
    input logic [TAG_W-1:0] i_query_tag,
    output logic o_query_hit,
    output logic o_idle
);

  typedef struct packed {
    logic [QID_W-1:0] sqid;
    logic [CID_W-1:0] cid;
    logic [NS_W-1:0]  ns;
    logic [LBA_W-1:0] slba;
    logic             keyed;
    logic [SET_W-1:0] set;
    logic [WAY_W-1:0] way;
  } context_t;

  localparam int unsigned CTX_W = $bits(context_t);

  context_t             ctx_wdata;
  context_t             ctx_rdata;
  logic                 done_take;

  logic                 e_valid_r;
  done_t                e_done_r;
  logic                 e_move;
  logic                 d_ready;

  logic                 d_valid_r;
  logic                 d_fresh_r;
  context_t             d_ctx_r;
  context_t             d_ctx;
  done_t                d_done_r;
  logic                 d_move;
  logic                 f_move;
  logic                 prefer_fail_r;

  logic                 c_valid_r;
  logic                 c_cpl_pend_r;
  logic                 c_err_pend_r;
  logic     [TAG_W-1:0] c_tag_r;
  context_t             c_ctx_r;
  status_t              c_status_r;
  logic     [     31:0] c_dw0_r;
  logic                 c_done;
  logic                 c_free;
  logic                 cpl_take;
  logic                 err_take;

  // Keep the fields the completion needs, one word per tag
  assign ctx_wdata = '{
          sqid: i_ctx_cmd.sqid,
          cid: i_ctx_cmd.cid,
          ns: i_ctx_cmd.ns,
          slba: i_ctx_cmd.slba,
          keyed: i_ctx_keyed,
          set: i_ctx_set,
          way: i_ctx_way
      };
  assign done_take = i_done_valid && o_done_ready;

  bnv_ram_1r1w #(
      .DEPTH(TAGS),
      .WIDTH(CTX_W)
  ) u_context (
      .clk    (clk),
      .i_we   (i_ctx_we),
      .i_waddr(T_W'(i_ctx_cmd.tag)),
      .i_wdata(ctx_wdata),
      .i_re   (e_move),
      .i_raddr(T_W'(e_done_r.tag)),
      .o_rdata(ctx_rdata)
  );

  // Register a command end before its context is read, because the context RAM's read
  // address reaches every one of its macros
  assign d_ready = !d_valid_r || d_move;
  assign e_move = e_valid_r && d_ready;
  assign o_done_ready = rst_n && (!e_valid_r || e_move);

  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      e_valid_r <= 1'b0;
    end else if (done_take) begin
      e_valid_r <= 1'b1;
    end else if (e_move) begin
      e_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (done_take) begin
      e_done_r <= i_done;
    end
  end

  // Hold a command end while its context is read
  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      d_valid_r <= 1'b0;
      d_fresh_r <= 1'b0;
      d_done_r  <= '0;
    end else begin
      d_fresh_r <= e_move;
      if (d_ready) begin
        d_valid_r <= e_valid_r;
        if (e_valid_r) begin
          d_done_r <= e_done_r;
        end
      end
    end
  end

  // Keep the context read while the command end waits
  always_ff @(posedge clk) begin
    if (d_fresh_r) begin
      d_ctx_r <= ctx_rdata;
    end
  end

  assign d_ctx = d_fresh_r ? ctx_rdata : d_ctx_r;

  // Alternate between command ends and validation failures
  assign c_free = !c_valid_r || c_done;
  assign d_move = c_free && d_valid_r && (!i_fail_valid || !prefer_fail_r);
  assign f_move = c_free && i_fail_valid && (!d_valid_r || prefer_fail_r);
  assign o_fail_ready = f_move;

  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      prefer_fail_r <= 1'b0;
    end else if (d_move || f_move) begin
      prefer_fail_r <= d_move;
    end
  end

  // Complete, or drop without a completion while the controller stops
  assign cpl_take = o_cpl_valid && i_cpl_ready;
  assign err_take = o_err_valid && i_err_ready;
  assign c_done   = c_valid_r && (!c_cpl_pend_r || cpl_take) && (!c_err_pend_r || err_take);

  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      c_valid_r    <= 1'b0;
      c_cpl_pend_r <= 1'b0;
      c_err_pend_r <= 1'b0;
      c_tag_r      <= '0;
      c_ctx_r      <= '0;
      c_status_r   <= '0;
      c_dw0_r      <= '0;
    end else if (d_move) begin
      c_valid_r    <= 1'b1;
      c_cpl_pend_r <= !i_stop;
      c_err_pend_r <= !i_stop && (d_done_r.status != ST_SUCCESS);
      c_tag_r      <= d_done_r.tag;
      c_ctx_r      <= d_ctx;
      c_status_r   <= d_done_r.status;
      c_dw0_r      <= d_done_r.dw0;
    end else if (f_move) begin
      c_valid_r <= 1'b1;
      c_cpl_pend_r <= !i_stop;
      c_err_pend_r <= !i_stop && (i_fail_status != ST_SUCCESS);
      c_tag_r <= i_fail_cmd.tag;
      c_ctx_r <= '{
          sqid: i_fail_cmd.sqid,
          cid: i_fail_cmd.cid,
          ns: i_fail_cmd.ns,
          slba: i_fail_cmd.slba,
          keyed: i_fail_keyed,
          set: i_fail_set,
          way: i_fail_way
      };
      c_status_r <= i_fail_status;
      c_dw0_r <= '0;
    end else begin
      if (c_done) begin
        c_valid_r <= 1'b0;
      end
      if (cpl_take) begin
        c_cpl_pend_r <= 1'b0;
      end
      if (err_take) begin
        c_err_pend_r <= 1'b0;
      end
    end
  end

  assign o_cpl_valid = c_valid_r && c_cpl_pend_r;
  assign o_cpl = '{sqid: c_ctx_r.sqid, cid: c_ctx_r.cid, status: c_status_r, dw0: c_dw0_r};
  assign o_err_valid = c_valid_r && c_err_pend_r;
  assign o_err = '{
          sqid: c_ctx_r.sqid,
          cid: c_ctx_r.cid,
          status: c_status_r,
          ns: c_ctx_r.ns,
          lba: c_ctx_r.slba
      };

  // Release the tag and key once the completion is taken
  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      o_release       <= 1'b0;
      o_release_tag   <= '0;
      o_release_sqid  <= '0;
      o_release_keyed <= 1'b0;
      o_release_set   <= '0;
      o_release_way   <= '0;
    end else begin
      o_release       <= c_done;
      o_release_tag   <= T_W'(c_tag_r);
      o_release_sqid  <= c_ctx_r.sqid;
      o_release_keyed <= c_ctx_r.keyed;
      o_release_set   <= c_ctx_r.set;
      o_release_way   <= c_ctx_r.way;
    end
  end

  // Report a tag whose end has entered the completion stage
  assign o_query_hit = (e_valid_r && (e_done_r.tag == i_query_tag)) ||
                       (d_valid_r && (d_done_r.tag == i_query_tag)) ||
                       (c_valid_r && (c_tag_r == i_query_tag)) ||
                       (o_release && (TAG_W'(o_release_tag) == i_query_tag));

  assign o_idle = !e_valid_r && !d_valid_r && !c_valid_r && !o_release;

`ifndef SYNTHESIS
  a_cpl_hold :
  assert property (@(posedge clk) disable iff (!rst_n || i_clear)
                   o_cpl_valid && !i_cpl_ready |=> o_cpl_valid && $stable(
      o_cpl
  ));
  a_err_hold :
  assert property (@(posedge clk) disable iff (!rst_n || i_clear)
                   o_err_valid && !i_err_ready |=> o_err_valid && $stable(
      o_err
  ));
  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(d_move && f_move));
  a_err_not_success :
  assert property (@(posedge clk) disable iff (!rst_n) o_err_valid |-> o_err.status != ST_SUCCESS);
`endif

endmodule
