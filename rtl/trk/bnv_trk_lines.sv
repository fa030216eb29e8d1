// Bitmap line banks and the read, update and write stages

module bnv_trk_lines
  import bnv_pkg::*;
  import bnv_trk_pkg::*;
#(
    parameter  int unsigned SETS     = CACHE_SETS,
    localparam int unsigned SET_BITS = $clog2(SETS),
    localparam int unsigned LINES    = CACHE_WAYS * SETS,
    localparam int unsigned LINE_W   = SET_BITS + WAY_W
) (
    input logic clk,
    input logic rst_n,

    input logic [DRAM_ADDR_W-1:0] i_base,

    // Operation into the read stage
    input  logic                   i_op_valid,
    output logic                   o_op_ready,
    input  cop_t                   i_op,
    input  logic [2:0]             i_op_use,
    input  logic [2:0][LINE_W-1:0] i_op_cline,

    // Lines and level 3 lines that operations in flight use or write
    output logic [   LINES-1:0]             o_busy_lines,
    output logic [        14:0]             o_flight_valid,
    output logic [        14:0][LINE_W-1:0] o_flight,
    output logic [L3_LINES-1:0]             o_busy_top,
    output logic [   LINES-1:0]             o_write_lines,
    output logic                            o_empty,

    // Lines written in flight that the decide stage uses
    input  logic [2:0][LINE_W-1:0] i_held_cline,
    output logic [2:0]             o_write_match,

    // Lines written in flight that the replayed operation uses
    input  logic [2:0]             i_rp_use,
    input  logic [2:0][LINE_W-1:0] i_rp_cline,
    output logic                   o_rp_write,

    // Level 3, written in pipeline order at the update stage
    output logic [          2:0]                o_top_rd_line,
    input  logic [          1:0][LINE_BITS-1:0] i_top_rd_data,
    output logic [         10:0]                o_top_rd_bit,
    input  logic [          1:0]                i_top_bit,
    output logic                                o_top_we,
    output logic [          3:0]                o_top_line,
    output logic [LINE_BITS-1:0]                o_top_data,

    // Line written by the write stage, for its dirty flag
    output logic              o_line_written,
    output logic [LINE_W-1:0] o_line_cline,
    output logic              o_line_through,
    output logic              o_line_dirty,

    // Fills and zero fills
    input  logic                 i_fill_valid,
    output logic                 o_fill_ready,
    input  logic [   LINE_W-1:0] i_fill_cline,
    input  logic [LINE_BITS-1:0] i_fill_data,
    input  logic                 i_pend_valid,
    input  logic [   LINE_W-1:0] i_pend_cline,

    // Write-back reads and DRAM writes
    input  logic [     LINE_W-1:0] i_wb_cline,
    output logic                   o_wb_bank_free,
    input  logic                   i_wb_read,
    output logic [  LINE_BITS-1:0] o_wb_rdata,
    input  logic                   i_wb_wr_valid,
    input  logic [DRAM_ADDR_W-1:0] i_wb_wr_addr,
    input  logic [  LINE_BITS-1:0] i_wb_wr_data,
    output logic                   o_wr_free,

    // Lines read in this cycle
    output logic                   o_read,
    output logic [2:0]             o_read_use,
    output logic [2:0][LINE_W-1:0] o_read_cline,

    // Lookup answers
    output logic     o_lrsp_valid,
    input  logic     i_lrsp_ready,
    output trk_rsp_t o_lrsp,

    // Mark and flush answers after their writes are acknowledged
    output logic     o_arsp_valid,
    input  logic     i_arsp_ready,
    output trk_rsp_t o_arsp,
    output logic     o_fwflush_done,
    output logic     o_answers_empty,

    // DRAM writes
    output logic                   o_wr_valid,
    input  logic                   i_wr_ready,
    output logic [DRAM_ADDR_W-1:0] o_wr_addr,
    output logic [  LINE_BITS-1:0] o_wr_data,
    input  logic [           15:0] i_wr_count,
    input  logic [           15:0] i_b_count
);

  localparam int unsigned BANKS = 4;
  localparam int unsigned BANK_W = 2;
  localparam int unsigned BANK_DEPTH = LINES / BANKS;
  localparam int unsigned BANK_ADDR_W = LINE_W - BANK_W;

  // Helpers read only some fields of their arguments
  /* verilator lint_off UNUSEDSIGNAL */

  // Cache line number {set, way}, and the bank that holds it
  function automatic logic [BANK_W-1:0] bank_of(input logic [LINE_W-1:0] cline);
    return cline[LINE_W-1-:BANK_W];
  endfunction

  function automatic logic [BANK_ADDR_W-1:0] bank_addr(input logic [LINE_W-1:0] cline);
    return cline[BANK_ADDR_W-1:0];
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Line banks
  logic [BANKS-1:0] bank_en;
  logic [BANKS-1:0] bank_we;
  logic [BANKS-1:0][BANK_ADDR_W-1:0] bank_addr_w;
  logic [BANKS-1:0][LINE_BITS-1:0] bank_wdata;
  logic [BANKS-1:0][LINE_BITS-1:0] bank_rdata;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    bnv_ram_sp #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(LINE_BITS)
    ) u_lines (
        .clk    (clk),
        .i_en   (bank_en[b]),
        .i_we   (bank_we[b]),
        .i_addr (bank_addr_w[b]),
        .i_wdata(bank_wdata[b]),
        .o_rdata(bank_rdata[b])
    );
  end

  // Answer queues
  logic lrsp_push;
  trk_rsp_t lrsp_in;
  logic lrsp_room;
  logic ackq_push;
  ack_t ackq_in;
  logic ackq_room;

  // Stage registers. Two intake entries wait in front of the read stage, so that the decide and
  // replay stages hand over an operation on a registered ready, whatever the banks do in that
  // cycle.
  logic [1:0] n_valid;
  cop_t [1:0] n_op;
  logic [1:0][2:0] n_use;
  logic [1:0][2:0][LINE_W-1:0] n_cline;
  logic [1:0][2:0] n_hold;
  logic [1:0][2:0] n_wr;
  logic [1:0] n_top_wr;
  logic [1:0][3:0] n_top_line;

  logic r_valid_r;
  cop_t r_op_r;
  logic [2:0] r_use_r;
  logic [2:0][LINE_W-1:0] r_cline_r;

  logic u_valid_r;
  logic u_first_r;
  cop_t u_op_r;
  logic [2:0] u_use_r;
  logic [2:0][LINE_W-1:0] u_cline_r;
  logic [2:0][LINE_BITS-1:0] u_line_r;

  logic w_valid_r;
  cop_t w_op_r;
  logic [2:0][LINE_W-1:0] w_cline_r;
  logic [2:0][LINE_BITS-1:0] w_line_r;
  logic [2:0] w_ram_r;
  logic [2:0] w_dram_r;
  logic [2:0] w_dirty_r;
  logic w_top_r;
  logic [LINE_BITS-1:0] w_top_data_r;
  logic w_answer_r;
  logic [UNIT_MASK_W-1:0] w_mask_r;
  logic [3:0][DRAM_ADDR_W-1:0] w_addr_r;

  // Control copies of each stage, so that the operation registers drive only their datapath.
  // Each copy is clear while its stage is empty.
  logic [2:0] r_hold_r;
  logic [2:0] r_wr_r;
  logic r_top_wr_r;
  logic [3:0] r_top_line_r;
  logic [2:0] u_hold_r;
  logic [2:0] u_wr_r;
  logic u_top_wr_r;
  logic [3:0] u_top_line_r;
  // Bits that a walker step clears, decoded a stage early to keep them off the level 3 write
  logic [LINE_BITS-1:0] u_clear_r;
  logic u_mark_r;
  logic u_top_step_r;

  assign o_empty = (n_valid == '0) && !r_valid_r && !u_valid_r && !w_valid_r;

  // Lines and level 3 lines in flight
  bnv_trk_flight #(
      .SETS(SETS)
  ) u_flight (
      .clk           (clk),
      .rst_n         (rst_n),
      .i_n_cline     (n_cline),
      .i_n_hold      (n_hold),
      .i_n_wr        (n_wr),
      .i_n_top_wr    (n_top_wr),
      .i_n_top_line  (n_top_line),
      .i_r_cline     (r_cline_r),
      .i_r_hold      (r_hold_r),
      .i_r_wr        (r_wr_r),
      .i_r_top_wr    (r_top_wr_r),
      .i_r_top_line  (r_top_line_r),
      .i_u_cline     (u_cline_r),
      .i_u_hold      (u_hold_r),
      .i_u_wr        (u_wr_r),
      .i_u_top_wr    (u_top_wr_r),
      .i_u_top_line  (u_top_line_r),
      .i_w_cline     (w_cline_r),
      .i_w_ram       (w_ram_r),
      .i_w_dram      (w_dram_r),
      .i_w_top_wr    (w_valid_r && w_top_r),
      .i_w_top_line  (op_top_line(w_op_r)),
      .i_held_cline  (i_held_cline),
      .i_rp_use      (i_rp_use),
      .i_rp_cline    (i_rp_cline),
      .o_busy_lines  (o_busy_lines),
      .o_busy_top    (o_busy_top),
      .o_write_lines (o_write_lines),
      .o_flight_valid(o_flight_valid),
      .o_flight      (o_flight),
      .o_write_match (o_write_match),
      .o_rp_write    (o_rp_write)
  );

  //--------------------------------------------------------------------------------------------
  // Read stage
  //--------------------------------------------------------------------------------------------

  // Bank use by the write stage, fills and the write-back engine
  logic w_move;
  logic u_move;
  logic [1:0] w_level;
  logic w_level_ram;
  logic w_level_dram;
  logic w_level_go;
  logic w_on_top;
  logic w_on_answer;
  logic w_answer_ok;
  logic [BANKS-1:0] bank_taken;
  logic fill_write;
  logic r_issue;

  // Write stage order: levels 0 to 2, then level 3, then the answer
  always_comb begin
    w_level = 2'd0;
    w_level_ram = 1'b0;
    w_level_dram = 1'b0;
    for (int l = 2; l >= 0; l--) begin
      if (w_ram_r[l] || w_dram_r[l]) begin
        w_level = 2'(l);
        w_level_ram = w_ram_r[l];
        w_level_dram = w_dram_r[l];
      end
    end
  end

  assign w_on_top = w_valid_r && !(w_ram_r != '0 || w_dram_r != '0) && w_top_r;
  assign w_on_answer = w_valid_r && (w_ram_r == '0) && (w_dram_r == '0) && !w_top_r;
  assign w_level_go = w_valid_r && (w_level_ram || w_level_dram) && (!w_level_dram || i_wr_ready);

  always_comb begin
    if (!w_answer_r) begin
      w_answer_ok = 1'b1;
    end else if (w_op_r.kind == POP_LOOKUP) begin
      w_answer_ok = lrsp_room;
    end else begin
      w_answer_ok = ackq_room;
    end
  end

  assign w_move = w_on_answer && w_answer_ok;
  assign u_move = u_valid_r && (!w_valid_r || w_move);

  always_comb begin
    // The write stage keeps its bank while it waits for the DRAM write port, so that the bank
    // choice never waits for the DRAM master's ready
    bank_taken = '0;
    if (w_valid_r && w_level_ram) begin
      bank_taken[bank_of(w_cline_r[w_level])] = 1'b1;
    end
  end

  // Fills go after the write stage. A fill waits while the write stage has a bank write to make.
  assign o_fill_ready = (bank_taken == '0);
  assign fill_write   = i_fill_valid && o_fill_ready;

  // Write-back read
  logic [BANKS-1:0] bank_taken2;

  always_comb begin
    bank_taken2 = bank_taken;
    if (fill_write) begin
      bank_taken2[bank_of(i_fill_cline)] = 1'b1;
    end
  end

  assign o_wb_bank_free = !bank_taken2[bank_of(i_wb_cline)];
  assign o_wb_rdata = bank_rdata[bank_of(i_wb_cline)];

  // The read stage issues all its reads in one cycle, and only when the update stage moves
  logic [BANKS-1:0] bank_taken3;
  logic r_banks_free;

  always_comb begin
    bank_taken3 = bank_taken2;
    if (i_wb_read) begin
      bank_taken3[bank_of(i_wb_cline)] = 1'b1;
    end
    r_banks_free = 1'b1;
    for (int l = 0; l < 3; l++) begin
      if (r_use_r[l] && bank_taken3[bank_of(r_cline_r[l])]) begin
        r_banks_free = 1'b0;
      end
    end
    // A line filled from DRAM is read only once its register has written the bank
    for (int l = 0; l < 3; l++) begin
      if (r_use_r[l] && i_pend_valid && (r_cline_r[l] == i_pend_cline)) begin
        r_banks_free = 1'b0;
      end
    end
  end

  assign r_issue = r_valid_r && r_banks_free && (!u_valid_r || u_move);

  // Take a new operation while the second entry is free
  assign o_op_ready = !n_valid[1];

  assign o_read = r_issue;
  assign o_read_use = r_use_r;
  assign o_read_cline = r_cline_r;

  // Bank ports
  always_comb begin
    bank_en = '0;
    bank_we = '0;
    bank_addr_w = '0;
    bank_wdata = '0;
    for (int l = 0; l < 3; l++) begin
      if (r_issue && r_use_r[l]) begin
        bank_en[bank_of(r_cline_r[l])] = 1'b1;
        bank_addr_w[bank_of(r_cline_r[l])] = bank_addr(r_cline_r[l]);
      end
    end
    if (i_wb_read) begin
      bank_en[bank_of(i_wb_cline)] = 1'b1;
      bank_we[bank_of(i_wb_cline)] = 1'b0;
      bank_addr_w[bank_of(i_wb_cline)] = bank_addr(i_wb_cline);
    end
    if (fill_write) begin
      bank_en[bank_of(i_fill_cline)] = 1'b1;
      bank_we[bank_of(i_fill_cline)] = 1'b1;
      bank_addr_w[bank_of(i_fill_cline)] = bank_addr(i_fill_cline);
      bank_wdata[bank_of(i_fill_cline)] = i_fill_data;
    end
    if (w_level_go && w_level_ram) begin
      bank_en[bank_of(w_cline_r[w_level])] = 1'b1;
      bank_we[bank_of(w_cline_r[w_level])] = 1'b1;
      bank_addr_w[bank_of(w_cline_r[w_level])] = bank_addr(w_cline_r[w_level]);
      bank_wdata[bank_of(w_cline_r[w_level])] = w_line_r[w_level];
    end
  end

  //--------------------------------------------------------------------------------------------
  // Update stage
  //--------------------------------------------------------------------------------------------

  logic [2:0][LINE_BITS-1:0] u_lines;
  logic [11:0] u_top_bit;
  logic u_top_set;
  logic [2:0][LINE_BITS-1:0] upd;
  logic [UNIT_MASK_W-1:0] written_mask;
  logic [2:0] parent_set;
  logic [2:0] changed;

  // Read data is used in the cycle after the read and held while the stage waits
  always_comb begin
    for (int l = 0; l < 3; l++) begin
      u_lines[l] = u_first_r ? bank_rdata[bank_of(u_cline_r[l])] : u_line_r[l];
    end
  end

  assign u_top_bit = u_op_r.glba[35:24];
  assign o_top_rd_bit = u_top_bit[10:0];
  assign u_top_set = i_top_bit[u_top_bit[11]];

  bnv_trk_path u_path (
      .i_kind        (u_op_r.kind),
      .i_glba        (u_op_r.glba[23:0]),
      .i_nblocks     (u_op_r.nblocks),
      .i_clear       (u_clear_r),
      .i_lines       (u_lines),
      .i_use         (u_use_r),
      .i_top_set     (u_top_set),
      .o_upd         (upd),
      .o_changed     (changed),
      .o_parent_set  (parent_set),
      .o_written_mask(written_mask)
  );

  // Level 3 after this operation
  logic [LINE_BITS-1:0] u_top_new;
  assign o_top_rd_line = u_top_line_r[2:0];

  always_comb begin
    u_top_new = i_top_rd_data[u_top_line_r[3]];
    if (u_op_r.kind == POP_MARK) begin
      u_top_new[u_top_bit[7:0]] = 1'b1;
    end else if ((u_op_r.kind == POP_STEP) && (u_op_r.level == 2'd3)) begin
      u_top_new = u_top_new & ~u_clear_r;
    end
  end

  assign o_top_we = u_move && u_top_wr_r;
  assign o_top_line = u_top_line_r;
  assign o_top_data = u_top_new;

  //--------------------------------------------------------------------------------------------
  // Write stage
  //--------------------------------------------------------------------------------------------

  assign o_line_written = w_level_go;
  assign o_line_cline = w_cline_r[w_level];
  assign o_line_through = w_level_dram;
  assign o_line_dirty = w_dirty_r[w_level];

  bnv_trk_answer u_answer (
      .clk           (clk),
      .rst_n         (rst_n),
      .i_lrsp_push   (lrsp_push),
      .i_lrsp        (lrsp_in),
      .o_lrsp_room   (lrsp_room),
      .o_lrsp_valid  (o_lrsp_valid),
      .i_lrsp_ready  (i_lrsp_ready),
      .o_lrsp        (o_lrsp),
      .i_ack_push    (ackq_push),
      .i_ack         (ackq_in),
      .o_ack_room    (ackq_room),
      .i_b_count     (i_b_count),
      .o_arsp_valid  (o_arsp_valid),
      .i_arsp_ready  (i_arsp_ready),
      .o_arsp        (o_arsp),
      .o_fwflush_done(o_fwflush_done),
      .o_empty       (o_answers_empty)
  );

  always_comb begin
    lrsp_push = w_move && w_answer_r && (w_op_r.kind == POP_LOOKUP);
    lrsp_in = '0;
    lrsp_in.op = TRK_LOOKUP;
    lrsp_in.uid = w_op_r.uid;
    lrsp_in.slot = w_op_r.slot;
    lrsp_in.dealloc = w_mask_r;
    ackq_push = w_move && w_answer_r && (w_op_r.kind != POP_LOOKUP);
    ackq_in = '0;
    ackq_in.uid = w_op_r.uid;
    ackq_in.slot = w_op_r.slot;
    ackq_in.respond = w_op_r.respond;
    ackq_in.mark = (w_op_r.kind == POP_MARK);
    ackq_in.seq = i_wr_count;
  end

  // Marks write through ahead of write-backs
  always_comb begin
    o_wr_valid = 1'b0;
    o_wr_addr  = '0;
    o_wr_data  = '0;
    if (w_valid_r && w_level_dram) begin
      o_wr_valid = 1'b1;
      o_wr_addr  = w_addr_r[w_level];
      o_wr_data  = w_line_r[w_level];
    end else if (w_on_top) begin
      o_wr_valid = 1'b1;
      o_wr_addr  = w_addr_r[3];
      o_wr_data  = w_top_data_r;
    end else if (i_wb_wr_valid) begin
      o_wr_valid = 1'b1;
      o_wr_addr  = i_wb_wr_addr;
      o_wr_data  = i_wb_wr_data;
    end
  end

  assign o_wr_free = !(w_valid_r && w_level_dram) && !w_on_top;

  //--------------------------------------------------------------------------------------------
  // State
  //--------------------------------------------------------------------------------------------

  // Intake entries and the read stage
  logic r_load;
  logic [2:0] in_wr;
  logic in_top_wr;
  logic [3:0] in_top_line;

  assign r_load = !r_valid_r || r_issue;

  always_comb begin
    for (int l = 0; l < 3; l++) begin
      in_wr[l] = i_op_use[l] && op_writes_lines(i_op);
    end
    in_top_wr   = op_writes_top(i_op);
    in_top_line = op_top_line(i_op);
  end

  // Operations wait in the intake unless the read stage takes them at once
  logic n_push;
  logic n_pop;

  assign n_pop  = r_load && n_valid[0];
  assign n_push = i_op_valid && !(r_load && !n_valid[0]);

  bnv_trk_intake #(
      .SETS(SETS)
  ) u_intake (
      .clk       (clk),
      .rst_n     (rst_n),
      .i_push    (n_push),
      .i_op      (i_op),
      .i_use     (i_op_use),
      .i_cline   (i_op_cline),
      .i_wr      (in_wr),
      .i_top_wr  (in_top_wr),
      .i_top_line(in_top_line),
      .i_pop     (n_pop),
      .o_valid   (n_valid),
      .o_op      (n_op),
      .o_use     (n_use),
      .o_cline   (n_cline),
      .o_hold    (n_hold),
      .o_wr      (n_wr),
      .o_top_wr  (n_top_wr),
      .o_top_line(n_top_line)
  );

  // The read stage takes the older entry, or the new operation when none waits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_valid_r <= 1'b0;
      r_hold_r <= '0;
      r_wr_r <= '0;
      r_top_wr_r <= 1'b0;
    end else if (r_load) begin
      r_valid_r <= n_valid[0] || i_op_valid;
      if (n_valid[0]) begin
        r_hold_r <= n_hold[0];
        r_wr_r <= n_wr[0];
        r_top_wr_r <= n_top_wr[0];
      end else begin
        r_hold_r <= i_op_valid ? i_op_use : 3'b000;
        r_wr_r <= i_op_valid ? in_wr : 3'b000;
        r_top_wr_r <= i_op_valid && in_top_wr;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (r_load) begin
      if (n_valid[0]) begin
        r_op_r <= n_op[0];
        r_use_r <= n_use[0];
        r_cline_r <= n_cline[0];
        r_top_line_r <= n_top_line[0];
      end else begin
        r_op_r <= i_op;
        r_use_r <= i_op_use;
        r_cline_r <= i_op_cline;
        r_top_line_r <= in_top_line;
      end
    end
  end

  // Update and write stages
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      u_valid_r <= 1'b0;
      u_first_r <= 1'b0;
      u_hold_r <= '0;
      u_wr_r <= '0;
      u_top_wr_r <= 1'b0;
      w_valid_r <= 1'b0;
      w_ram_r <= '0;
      w_dram_r <= '0;
      w_top_r <= 1'b0;
    end else begin
      u_first_r <= r_issue;
      if (r_issue) begin
        u_valid_r <= 1'b1;
        u_hold_r <= r_hold_r;
        u_wr_r <= r_wr_r;
        u_top_wr_r <= r_top_wr_r;
      end else if (u_move) begin
        u_valid_r <= 1'b0;
        u_hold_r <= '0;
        u_wr_r <= '0;
        u_top_wr_r <= 1'b0;
      end

      if (u_move) begin
        w_valid_r <= 1'b1;
        for (int l = 0; l < 3; l++) begin
          w_ram_r[l]  <= u_wr_r[l] && changed[l];
          w_dram_r[l] <= u_mark_r && u_use_r[l] && (changed[l] || !parent_set[l]);
        end
        w_top_r <= (u_mark_r && !u_top_set) || u_top_step_r;
      end else begin
        if (w_move) begin
          w_valid_r <= 1'b0;
        end
        if (w_level_go) begin
          w_ram_r[w_level]  <= 1'b0;
          w_dram_r[w_level] <= 1'b0;
        end
        if (w_on_top && i_wr_ready) begin
          w_top_r <= 1'b0;
        end
      end
    end
  end

  // Stage payloads
  always_ff @(posedge clk) begin
    if (r_issue) begin
      u_op_r <= r_op_r;
      u_use_r <= r_use_r;
      u_cline_r <= r_cline_r;
      u_top_line_r <= r_top_line_r;
      u_clear_r <= range_bits(r_op_r.lo, r_op_r.hi);
      u_mark_r <= (r_op_r.kind == POP_MARK);
      u_top_step_r <= (r_op_r.kind == POP_STEP) && (r_op_r.level == 2'd3);
    end
    if (u_valid_r) begin
      u_line_r <= u_lines;
    end
    if (u_move) begin
      w_op_r <= u_op_r;
      w_cline_r <= u_cline_r;
      w_line_r <= upd;
      w_dirty_r <= changed & u_use_r & {3{u_op_r.kind == POP_STEP}};
      w_top_data_r <= u_top_new;
      w_answer_r <= (u_op_r.kind == POP_LOOKUP) || (u_op_r.kind == POP_MARK) ||
          (u_op_r.kind == POP_FLUSH) || (u_op_r.kind == POP_FWFLUSH);
      w_mask_r <= u_op_r.tmask | (~written_mask & UNIT_MASK_W'((9'd1 << u_op_r.nblocks) - 9'd1));
      for (int l = 0; l < 3; l++) begin
        w_addr_r[l] <= line_addr(i_base, 2'(l), op_line(u_op_r, 2'(l)));
      end
      w_addr_r[3] <= line_addr(i_base, 2'd3, LINE_IDX_W'(u_top_line_r));
    end
  end

`ifndef SYNTHESIS
  a_top_line_early :
  assert property (@(posedge clk) disable iff (!rst_n) u_valid_r |-> (u_top_line_r == op_top_line(
      u_op_r
  )) && (u_clear_r == range_bits(
      u_op_r.lo, u_op_r.hi
  )));
  a_op_ready :
  assert property (@(posedge clk) disable iff (!rst_n) i_op_valid |-> o_op_ready);
  a_next_behind :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (!n_valid[0] || r_valid_r) && (!n_valid[1] || n_valid[0]));
  // The control copies follow the operation registers, and are clear in an empty stage
  logic [3:0][2:0] expect_wr;
  logic [3:0][2:0] expect_hold;
  logic [3:0] expect_top_wr;
  logic [3:0][2:0] copy_wr;
  logic [3:0][2:0] copy_hold;
  logic [3:0] copy_top_wr;

  always_comb begin
    for (int n = 0; n < 2; n++) begin
      expect_wr[n] = n_use[n] & {3{n_valid[n] && op_writes_lines(n_op[n])}};
      expect_hold[n] = n_use[n] & {3{n_valid[n]}};
      expect_top_wr[n] = n_valid[n] && op_writes_top(n_op[n]);
      copy_wr[n] = n_wr[n];
      copy_hold[n] = n_hold[n];
      copy_top_wr[n] = n_top_wr[n];
    end
    expect_wr[2] = r_use_r & {3{r_valid_r && op_writes_lines(r_op_r)}};
    expect_hold[2] = r_use_r & {3{r_valid_r}};
    expect_top_wr[2] = r_valid_r && op_writes_top(r_op_r);
    copy_wr[2] = r_wr_r;
    copy_hold[2] = r_hold_r;
    copy_top_wr[2] = r_top_wr_r;
    expect_wr[3] = u_use_r & {3{u_valid_r && op_writes_lines(u_op_r)}};
    expect_hold[3] = u_use_r & {3{u_valid_r}};
    expect_top_wr[3] = u_valid_r && op_writes_top(u_op_r);
    copy_wr[3] = u_wr_r;
    copy_hold[3] = u_hold_r;
    copy_top_wr[3] = u_top_wr_r;
  end

  a_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (copy_wr == expect_wr) && (copy_hold == expect_hold) &&
                   (copy_top_wr == expect_top_wr));
  a_lrsp_room :
  assert property (@(posedge clk) disable iff (!rst_n) lrsp_push |-> lrsp_room);
  a_ackq_room :
  assert property (@(posedge clk) disable iff (!rst_n) ackq_push |-> ackq_room);
  // The write stage and the write-back engine never drive a DRAM write together
  a_one_writer :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_wb_wr_valid |-> !(w_valid_r && w_level_dram) && !w_on_top);
`endif

endmodule
