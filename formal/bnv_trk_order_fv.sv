// Walker ordering proof harness

module bnv_trk_order_fv
  import bnv_pkg::*;
  import bnv_trk_pkg::*;
#(
    parameter int unsigned ENTRIES = 4
) (
    input logic    clk,
    input logic    i_rst_n,
    input logic    i_op_valid,
    input trk_op_t i_op,
    input logic    i_ins_valid,
    input pop_t    i_ins,
    input logic    i_run,
    input logic    i_reload_req,
    input logic    i_fwflush_req,
    input logic    i_breq_ready,
    input logic    i_cop_ready,

    // Symbolic block, free in the first cycle and constant afterwards
    input logic [GLBA_W-1:0] i_block
);

  localparam int unsigned KEY_W = GLBA_W + 2;

  // Start in reset
  logic started_r = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started_r <= 1'b1;
  end

  assign rst_n = started_r && i_rst_n;

  // Unit under proof
  logic                      op_ready;
  logic                      ins_ready;
  logic                      breq_valid;
  breq_t                     breq;
  logic                      cop_valid;
  cop_t                      cop;
  logic  [$clog2(ENTRIES):0] used;
  logic                      busy;

  bnv_trk_pipe #(
      .ENTRIES(ENTRIES)
  ) u_pipe (
      .clk          (clk),
      .rst_n        (rst_n),
      .i_op_valid   (i_op_valid),
      .o_op_ready   (op_ready),
      .i_op         (i_op),
      .i_ins_valid  (i_ins_valid),
      .o_ins_ready  (ins_ready),
      .i_ins        (i_ins),
      .i_run        (i_run),
      .i_reload_req (i_reload_req),
      .i_fwflush_req(i_fwflush_req),
      .o_breq_valid (breq_valid),
      .i_breq_ready (i_breq_ready),
      .o_breq       (breq),
      .o_cop_valid  (cop_valid),
      .i_cop_ready  (i_cop_ready),
      .o_cop        (cop),
      .o_used       (used),
      .o_busy       (busy)
  );

  // Keep units inside one line and inserts well formed
  always_comb begin
    assume (i_op.nblocks != '0);
    assume (i_op.nblocks <= UNIT_CNT_W'(UNIT_BLOCKS));
    assume ((9'(i_op.glba[LINE_SHIFT-1:0]) + 9'(i_op.nblocks)) <= 9'(LINE_BITS));
    assume (i_ins.kind == POP_INSERT);
    assume (END_W'(i_ins.glba) < i_ins.glba_end);
    assume (!i_ins.glba_end[END_W-1] || (i_ins.glba_end[END_W-2:0] == '0));
    assume (64'(i_ins.len) == 64'(i_ins.glba_end) - 64'(i_ins.glba));
    assume (i_op.uid == '0 && i_op.slot == '0 && i_op.gen == '0 && i_op.ns == '0);
    assume (!i_op.lbads4k && !i_op.meta8 && !i_op.fua && !i_op.deac);
    assume (i_ins.uid == '0 && i_ins.slot == '0 && i_ins.gen == '0 && i_ins.ns == '0);
    assume (!i_ins.lbads4k && !i_ins.meta8 && !i_ins.fua && !i_ins.deac && !i_ins.drain);
    assume (i_ins.nblocks == '0 && i_ins.entry == '0);
  end

  // Hold the symbolic block
  logic [GLBA_W-1:0] block_r;
  logic written_r = 1'b0;

  always_ff @(posedge clk) begin
    block_r <= i_block;
  end

  always_comb begin
    if (started_r) begin
      assume (i_block == block_r);
    end
  end

  // Classify what leaves the table stage
  logic mark_pass;
  logic insert_pass;
  logic step_pass;
  logic mark_covers;
  logic insert_covers;
  logic step_covers;
  logic [KEY_W-1:0] block_key;
  logic [KEY_W-1:0] clear_lo;
  logic [KEY_W-1:0] clear_hi;

  assign mark_pass = rst_n && breq_valid && i_breq_ready && !breq.dealloc && (breq.op == TRK_MARK);
  assign insert_pass = rst_n && breq_valid && i_breq_ready && breq.dealloc;
  assign step_pass = rst_n && cop_valid && i_cop_ready && (cop.kind == POP_STEP);

  assign mark_covers = (i_block >= breq.req.glba) &&
      (KEY_W'(i_block) < KEY_W'(breq.req.glba) + KEY_W'(breq.req.nblocks));
  assign insert_covers = mark_covers;

  // A level-k bit stands for 256^k blocks
  always_comb begin
    case (cop.level)
      2'd0: block_key = KEY_W'(i_block);
      2'd1: block_key = KEY_W'(i_block >> 8);
      2'd2: block_key = KEY_W'(i_block >> 16);
      default: block_key = KEY_W'(i_block >> 24);
    endcase
  end
  assign clear_lo = KEY_W'({cop.line, cop.lo});
  assign clear_hi = KEY_W'({cop.line, 8'b0}) + KEY_W'(cop.hi);
  assign step_covers = (block_key >= clear_lo) && (block_key < clear_hi);

  always_ff @(posedge clk) begin
    if (mark_pass && mark_covers) begin
      written_r <= 1'b1;
    end else if (insert_pass && insert_covers) begin
      written_r <= 1'b0;
    end
  end

  // Entries written by inserts that have not reached the table stage
  localparam int unsigned ENTRY_W = $clog2(ENTRIES);

  logic [ENTRY_W-1:0] young_entry_r[2];
  logic [1:0] young_count_r = '0;
  logic [ENTRIES-1:0] young;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      young_count_r <= '0;
    end else begin
      if (insert_pass) begin
        young_entry_r[0] <= young_entry_r[1];
      end
      if (u_pipe.ins_we) begin
        young_entry_r[insert_pass?young_count_r-1'b1 : young_count_r] <= u_pipe.u_table.free_idx;
      end
      young_count_r <= young_count_r + 2'(u_pipe.ins_we) - 2'(insert_pass);
    end
  end

  always_comb begin
    young = '0;
    for (int i = 0; i < 2; i++) begin
      if (2'(i) < young_count_r) begin
        young[young_entry_r[i]] = 1'b1;
      end
    end
  end

  // Clear range of the step at the table stage against its entry as it stands
  logic [ENTRY_W-1:0] step_entry;
  logic [  KEY_W-1:0] entry_lo;
  logic [  KEY_W-1:0] entry_hi;
  logic [  KEY_W-1:0] clear_first;
  logic [  KEY_W-1:0] clear_end;

  assign step_entry = u_pipe.t_op_r.entry[ENTRY_W-1:0];
  assign entry_lo   = KEY_W'(u_pipe.u_table.start_r[step_entry]);
  assign entry_hi   = KEY_W'(u_pipe.u_table.end_r[step_entry]);

  always_comb begin
    case (cop.level)
      2'd0: begin
        clear_first = clear_lo;
        clear_end   = clear_hi;
      end
      2'd1: begin
        clear_first = clear_lo << 8;
        clear_end   = clear_hi << 8;
      end
      2'd2: begin
        clear_first = clear_lo << 16;
        clear_end   = clear_hi << 16;
      end
      default: begin
        clear_first = clear_lo << 24;
        clear_end   = clear_hi << 24;
      end
    endcase
  end

  // No written block lies in an entry older than the last mark
  logic [ENTRIES-1:0] entry_holds_block;

  always_comb begin
    for (int k = 0; k < ENTRIES; k++) begin
      entry_holds_block[k] = u_pipe.u_table.valid_r[k] &&
          (i_block >= u_pipe.u_table.start_r[k]) &&
          (KEY_W'(i_block) < KEY_W'(u_pipe.u_table.end_r[k]));
    end
  end

  always_comb begin
    if (rst_n) begin
      // No walker clear undoes a mark
      assert (!(step_pass && written_r && step_covers));

      // A clear lies inside its entry as the table holds it now
      assert (!step_pass || (u_pipe.u_table.valid_r[step_entry] && (clear_first >= entry_lo) &&
                             (clear_end <= entry_hi) && (clear_first < clear_end)));

      // A written block lies in no entry older than the mark
      assert (!written_r || ((entry_holds_block & ~young) == '0));
    end
  end

  // Reachability of the events the proof relies on
  always_comb begin
    if (rst_n) begin
      cover (mark_pass && mark_covers);
      cover (step_pass && written_r);
      cover (step_pass && step_covers && !written_r);
      cover (mark_pass && u_pipe.u_table.t_contain_any_r);
    end
  end

endmodule
