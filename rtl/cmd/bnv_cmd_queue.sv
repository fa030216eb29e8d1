// Dispatch queue

module bnv_cmd_queue
  import bnv_pkg::*;
#(
    parameter int unsigned DEPTH = NUM_TAGS,
    parameter int unsigned TAGS = NUM_TAGS,
    parameter int unsigned QUEUES = NUM_QUEUES,
    parameter int unsigned NAMESPACES = NUM_NS,
    localparam int unsigned PTR_W = $clog2(DEPTH),
    localparam int unsigned CNT_W = PTR_W + 1
) (
    input logic clk,
    input logic rst_n,
    input logic i_clear,
    input logic i_stop,

    // Validated commands
    input  logic      i_push_valid,
    output logic      o_push_ready,
    input  disp_cmd_t i_push,
    input  logic      i_ns_changed,

    // Namespace table
    input ns_info_t i_nsi[NAMESPACES],
    input epoch_t i_epoch[NAMESPACES],
    input logic [NAMESPACES-1:0] i_active,

    // Dispatch to the scheduler
    output logic  o_disp_valid,
    input  logic  i_disp_ready,
    output disp_t o_disp,

    // Commands ended in the queue
    output logic  o_fail_valid,
    input  logic  i_fail_ready,
    output done_t o_fail,

    // SQ state
    input logic [QUEUES-1:0] i_sq_enabled,

    // Abort probe, answered in the same cycle once the tag's flags are loaded
    input  logic             i_probe_arm,
    output logic             o_probe_ready,
    input  logic             i_probe_valid,
    input  logic [TAG_W-1:0] i_probe_tag,
    output logic             o_probe_hit,
    output logic             o_probe_marked,

    // Status
    output logic o_idle
);

  // The prefetch buffer holds every entry read from the RAM, so a read is issued only while
  // it has room for that read and the two in flight. Four entries keep one read a cycle
  // with registered counts while the head leaves every cycle.
  localparam int unsigned PREFETCH_DEPTH = 4;
  localparam int unsigned PREFETCH_PTR_W = $clog2(PREFETCH_DEPTH);
  localparam int unsigned PREFETCH_CNT_W = $clog2(PREFETCH_DEPTH + 1);

  // Flag RAM shapes, 64 tags a push flag row and 32 tags of two bits a pop flag row
  localparam int unsigned T_W = $clog2(TAGS);
  localparam int unsigned N_W = (NAMESPACES > 1) ? $clog2(NAMESPACES) : 1;
  localparam int unsigned Q_W = (QUEUES > 1) ? $clog2(QUEUES) : 1;
  localparam int unsigned FLAG_W = 64;
  localparam int unsigned PUSH_LANE_W = 6;
  localparam int unsigned PUSH_ROWS = TAGS >> PUSH_LANE_W;
  localparam int unsigned PUSH_ROW_W = T_W - PUSH_LANE_W;
  localparam int unsigned POP_LANE_W = 5;
  localparam int unsigned POP_ROWS = TAGS >> POP_LANE_W;
  localparam int unsigned POP_ROW_W = T_W - POP_LANE_W;

  typedef logic [PUSH_ROW_W-1:0] push_row_t;
  typedef logic [POP_ROW_W-1:0] pop_row_t;
  typedef logic [FLAG_W-1:0] flag_word_t;

  // Queue RAM
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [CNT_W-1:0] count_r;
  logic push;
  logic direct;
  logic prefetch_push;
  logic may_ram;
  logic ram_push;
  logic read_issue;
  logic read_pend_r;
  disp_cmd_t ram_rdata;

  // Flag stage, where an entry read from the RAM waits for its pop flags
  logic flag_pend_r;
  disp_cmd_t flag_entry_r;
  logic flag_probe_mark_r;
  logic flag_mark;

  // Prefetch buffer and head check
  disp_cmd_t buf_data_r[PREFETCH_DEPTH];
  logic [PREFETCH_DEPTH-1:0] buf_mark_r;
  logic [PREFETCH_PTR_W-1:0] buf_wr_ptr_r;
  logic [PREFETCH_PTR_W-1:0] buf_rd_ptr_r;
  logic [PREFETCH_CNT_W-1:0] buf_count_r;
  logic [PREFETCH_DEPTH-1:0] buf_valid;
  logic buf_ready;
  logic fill_valid;
  disp_cmd_t fill_data;
  logic fill_mark;
  logic head_valid;
  disp_cmd_t head;
  logic head_pop;
  logic head_aborted;
  logic head_sq_gone;
  logic head_ns_changed;
  logic [N_W-1:0] head_ns;
  logic [N_W-1:0] push_ns;
  logic head_fail;
  status_t head_status;
  logic fail_valid_r;
  done_t fail_r;

  // Output to the scheduler
  logic out_valid_r;
  disp_t out_r;
  logic out_free;
  logic out_load;
  disp_cmd_t out_cmd;
  ns_info_t push_nsi;
  ns_info_t head_nsi;

  // Push flags, one read-modify-write a cycle
  logic push_flag_read;
  push_row_t push_flag_raddr;
  logic push_flag_write_r;
  logic [TAG_W-1:0] push_flag_tag_r;
  push_row_t push_flag_waddr;
  flag_word_t push_flag_rdata;
  flag_word_t push_flag_word;
  flag_word_t push_flag_wdata;
  logic [PUSH_ROWS-1:0] push_fresh_r;
  logic push_fresh_read_r;
  logic push_bypass_r;
  flag_word_t push_bypass_data_r;

  // Pop flags, one read-modify-write a cycle
  logic pop_flag_read;
  logic mark_read;
  logic watch_pop_read;
  pop_row_t pop_flag_raddr;
  logic mark_write_r;
  logic pop_flag_write;
  pop_row_t pop_flag_waddr;
  flag_word_t pop_flag_rdata;
  flag_word_t pop_flag_word;
  flag_word_t pop_flag_wdata;
  logic [POP_ROWS-1:0] pop_fresh_r;
  logic pop_fresh_read_r;
  logic pop_bypass_r;
  flag_word_t pop_bypass_data_r;
  logic [POP_LANE_W-1:0] flag_lane;
  logic [POP_LANE_W-1:0] mark_lane;
  logic [POP_LANE_W-1:0] watch_lane;
  logic flag_o;
  logic flag_m;
  logic mark_o;

  // Mark of a command found in the RAM, waiting for its pop flag write
  logic mark_pend_r;
  logic [TAG_W-1:0] mark_tag_r;
  logic mark_o_r;

  // Watch of the Abort tag
  logic [TAG_W-1:0] watch_tag_r;
  logic watch_push_req_r;
  logic watch_push_read;
  logic watch_pop_req_r;
  logic watch_push_read_r;
  logic watch_pop_read_r;
  logic watch_push_ok_r;
  logic watch_pop_ok_r;
  logic watch_p_r;
  logic watch_o_r;
  logic watch_m_r;
  logic watch_p;
  logic watch_ready;

  // Probe
  logic in_ram;
  logic in_pend;
  logic in_flag;
  logic [PREFETCH_DEPTH-1:0] in_buf;
  logic probe_queued;
  logic mark_waiting;
  logic ram_marked;
  logic probe_marked;
  logic probe_hit;

  // Route a push. A push goes into the RAM exactly when the RAM holds entries, a read is in
  // flight or the buffer is full, which registered state alone decides.
  assign push = i_push_valid && o_push_ready;
  assign out_free = !out_valid_r || i_disp_ready;
  assign may_ram = (count_r != '0) || read_pend_r || flag_pend_r || !buf_ready;
  assign direct = push && !may_ram && !head_valid && out_free && !i_stop && !i_ns_changed;
  assign prefetch_push = push && !may_ram && !direct;
  assign ram_push = push && may_ram;

  // Keep push ready free of the flag RAMs, because the walker takes a data command's context
  // in the cycle the push is offered
  assign o_push_ready = rst_n && (count_r != CNT_W'(DEPTH));

  // Read the next entry while the buffer has room. Reads stop while the controller stops,
  // and the entries left in the RAM are discarded by the controller reset. They also stop
  // for a cycle so that a mark or the watch can use the pop flags.
  assign read_issue = (count_r != '0) && !i_stop && !mark_pend_r && !watch_pop_req_r &&
                      ((PREFETCH_CNT_W + 1)'(buf_count_r) + (PREFETCH_CNT_W + 1)'(read_pend_r) +
                       (PREFETCH_CNT_W + 1)'(flag_pend_r) < (PREFETCH_CNT_W + 1)'(PREFETCH_DEPTH));

  bnv_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH($bits(disp_cmd_t))
  ) u_ram (
      .clk    (clk),
      .i_we   (ram_push),
      .i_waddr(wr_ptr_r),
      .i_wdata(i_push),
      .i_re   (read_issue),
      .i_raddr(rd_ptr_r),
      .o_rdata(ram_rdata)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      wr_ptr_r    <= '0;
      rd_ptr_r    <= '0;
      count_r     <= '0;
      read_pend_r <= 1'b0;
      flag_pend_r <= 1'b0;
    end else begin
      if (ram_push) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      if (read_issue) begin
        rd_ptr_r <= rd_ptr_r + 1'b1;
      end
      count_r     <= count_r + CNT_W'(ram_push) - CNT_W'(read_issue);
      read_pend_r <= read_issue;
      flag_pend_r <= read_pend_r;
    end
  end

  // Hold the entry while its pop flags are read
  always_ff @(posedge clk) begin
    if (read_pend_r) begin
      flag_entry_r      <= ram_rdata;
      flag_probe_mark_r <= probe_hit && in_pend;
    end
  end

  // Invert the push flag of every tag pushed into the RAM, read in the push cycle and
  // written in the next. The watch reads in the first cycle without such a push, which
  // comes within a few cycles because the validator takes a command every two.
  assign watch_push_read = watch_push_req_r && !ram_push;
  assign push_flag_read = ram_push || watch_push_read;
  assign push_flag_raddr = ram_push ? i_push.tag[T_W-1:PUSH_LANE_W] :
                           watch_tag_r[T_W-1:PUSH_LANE_W];
  assign push_flag_waddr = push_flag_tag_r[T_W-1:PUSH_LANE_W];

  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      push_flag_write_r <= 1'b0;
    end else begin
      push_flag_write_r <= ram_push;
    end
  end

  always_ff @(posedge clk) begin
    if (ram_push) begin
      push_flag_tag_r <= i_push.tag;
    end
  end

  bnv_ram_1r1w #(
      .DEPTH(PUSH_ROWS),
      .WIDTH(FLAG_W),
      .MACRO(1'b1)
  ) u_push_flags (
      .clk    (clk),
      .i_we   (push_flag_write_r),
      .i_waddr(push_flag_waddr),
      .i_wdata(push_flag_wdata),
      .i_re   (push_flag_read),
      .i_raddr(push_flag_raddr),
      .o_rdata(push_flag_rdata)
  );

  // Take the row written in the read cycle from the bypass, because the RAM returns the old
  // row then. A row not written since reset or clear reads as zero.
  assign push_flag_word = push_bypass_r ? push_bypass_data_r :
                          (push_fresh_read_r ? push_flag_rdata : '0);
  assign push_flag_wdata = push_flag_word ^ (FLAG_W'(1) << push_flag_tag_r[PUSH_LANE_W-1:0]);

  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      push_fresh_r <= '0;
    end else if (push_flag_write_r) begin
      push_fresh_r[push_flag_waddr] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (push_flag_read) begin
      push_fresh_read_r  <= push_fresh_r[push_flag_raddr];
      push_bypass_r      <= push_flag_write_r && (push_flag_waddr == push_flag_raddr);
      push_bypass_data_r <= push_flag_wdata;
    end
  end

  // Use the pop flags for the entry read from the RAM first, then a waiting mark, then the
  // watch. The mark and the watch hold the RAM reads, so they wait at most two cycles.
  assign mark_read = mark_pend_r && !read_pend_r;
  assign watch_pop_read = watch_pop_req_r && !read_pend_r && !mark_pend_r;
  assign pop_flag_read = read_pend_r || mark_read || watch_pop_read;

  always_comb begin
    if (read_pend_r) begin
      pop_flag_raddr = ram_rdata.tag[T_W-1:POP_LANE_W];
    end else if (mark_pend_r) begin
      pop_flag_raddr = mark_tag_r[T_W-1:POP_LANE_W];
    end else begin
      pop_flag_raddr = watch_tag_r[T_W-1:POP_LANE_W];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      mark_write_r <= 1'b0;
    end else begin
      mark_write_r <= mark_read;
    end
  end

  assign pop_flag_write = flag_pend_r || mark_write_r;
  assign pop_flag_waddr = flag_pend_r ? flag_entry_r.tag[T_W-1:POP_LANE_W] :
                          mark_tag_r[T_W-1:POP_LANE_W];

  bnv_ram_1r1w #(
      .DEPTH(POP_ROWS),
      .WIDTH(FLAG_W),
      .MACRO(1'b1)
  ) u_pop_flags (
      .clk    (clk),
      .i_we   (pop_flag_write),
      .i_waddr(pop_flag_waddr),
      .i_wdata(pop_flag_wdata),
      .i_re   (pop_flag_read),
      .i_raddr(pop_flag_raddr),
      .o_rdata(pop_flag_rdata)
  );

  assign pop_flag_word = pop_bypass_r ? pop_bypass_data_r :
                         (pop_fresh_read_r ? pop_flag_rdata : '0);
  assign flag_lane = flag_entry_r.tag[POP_LANE_W-1:0];
  assign mark_lane = mark_tag_r[POP_LANE_W-1:0];
  assign watch_lane = watch_tag_r[POP_LANE_W-1:0];
  assign flag_o = pop_flag_word[{flag_lane, 1'b0}];
  assign flag_m = pop_flag_word[{flag_lane, 1'b1}];
  assign mark_o = pop_flag_word[{mark_lane, 1'b0}];

  // Invert the pop flag of an entry leaving the RAM and clear its mark. A waiting mark is
  // written only while its command is still in the RAM, so a command that left first leaves
  // no mark behind for the next use of the tag.
  always_comb begin
    pop_flag_wdata = pop_flag_word;
    if (flag_pend_r) begin
      pop_flag_wdata[{flag_lane, 1'b0}] = !flag_o;
      pop_flag_wdata[{flag_lane, 1'b1}] = 1'b0;
    end else if (mark_o == mark_o_r) begin
      pop_flag_wdata[{mark_lane, 1'b1}] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      pop_fresh_r <= '0;
    end else if (pop_flag_write) begin
      pop_fresh_r[pop_flag_waddr] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (pop_flag_read) begin
      pop_fresh_read_r  <= pop_fresh_r[pop_flag_raddr];
      pop_bypass_r      <= pop_flag_write && (pop_flag_waddr == pop_flag_raddr);
      pop_bypass_data_r <= pop_flag_wdata;
    end
  end

  // Mark the entry leaving the flag stage if its RAM mark, a probe of its read cycle, a
  // probe now or a mark still waiting for the RAM names it
  assign flag_mark = flag_m || flag_probe_mark_r || (probe_hit && in_flag) ||
                     (mark_pend_r && (mark_tag_r == flag_entry_r.tag));

  // Fill the buffer from the flag stage or from an entry that found the RAM empty
  assign buf_ready = (buf_count_r != PREFETCH_CNT_W'(PREFETCH_DEPTH));
  assign fill_valid = flag_pend_r || prefetch_push;
  assign fill_data = flag_pend_r ? flag_entry_r : i_push;
  assign fill_mark = flag_pend_r && flag_mark;

  always_comb begin
    for (int entry = 0; entry < PREFETCH_DEPTH; entry++) begin
      buf_valid[entry] = (PREFETCH_PTR_W'(PREFETCH_PTR_W'(entry) - buf_rd_ptr_r) <
                          PREFETCH_PTR_W'(buf_count_r)) || (buf_count_r ==
                          PREFETCH_CNT_W'(PREFETCH_DEPTH));
    end
  end

  always_ff @(posedge clk) begin
    if (fill_valid) begin
      buf_data_r[buf_wr_ptr_r] <= fill_data;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      buf_wr_ptr_r <= '0;
      buf_rd_ptr_r <= '0;
      buf_count_r  <= '0;
      buf_mark_r   <= '0;
    end else begin
      if (fill_valid) begin
        buf_wr_ptr_r <= buf_wr_ptr_r + 1'b1;
      end
      if (head_pop) begin
        buf_rd_ptr_r <= buf_rd_ptr_r + 1'b1;
      end
      buf_count_r <= buf_count_r + PREFETCH_CNT_W'(fill_valid) - PREFETCH_CNT_W'(head_pop);
      for (int entry = 0; entry < PREFETCH_DEPTH; entry++) begin
        if (fill_valid && (buf_wr_ptr_r == PREFETCH_PTR_W'(entry))) begin
          buf_mark_r[entry] <= fill_mark;
        end else if (probe_hit && in_buf[entry]) begin
          buf_mark_r[entry] <= 1'b1;
        end
      end
    end
  end

  assign head_valid = (buf_count_r != '0);
  assign head = buf_data_r[buf_rd_ptr_r];

  // Check the head for an Abort mark, a deleted SQ or a namespace entry written since the
  // command was validated. The namespace entry is read again below, so a command whose entry
  // changed would see two different formats in the walker and the scheduler.
  assign head_aborted = buf_mark_r[buf_rd_ptr_r];
  assign head_sq_gone = (32'(head.sqid) < QUEUES) ? !i_sq_enabled[Q_W'(head.sqid)] : 1'b0;
  assign head_ns = N_W'(head.ns);
  assign push_ns = N_W'(i_push.ns);
  assign head_ns_changed = !head.ns_all &&
                           ((i_epoch[head_ns] != head.ns_epoch) || !i_active[head_ns]);
  assign head_fail = head_aborted || head_sq_gone || head_ns_changed || i_stop;
  assign head_pop = head_valid && (head_fail ? (!fail_valid_r || i_fail_ready) : out_free);

  // An aborted command keeps 07h even if its SQ is deleted later, because Abort has answered
  always_comb begin
    if (head_aborted) begin
      head_status = ST_ABORT_REQ;
    end else if (head_sq_gone) begin
      head_status = ST_ABORT_SQ_DEL;
    end else if (head_ns_changed) begin
      head_status = ST_INVALID_NS;
    end else begin
      head_status = ST_SUCCESS;
    end
  end

  // Hand ended commands to the completion stage from a register, so that the head check
  // does not reach the completion context RAM
  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      fail_valid_r <= 1'b0;
    end else if (head_pop && head_fail) begin
      fail_valid_r <= 1'b1;
    end else if (i_fail_ready) begin
      fail_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (head_pop && head_fail) begin
      fail_r.tag    <= head.tag;
      fail_r.status <= head_status;
      fail_r.dw0    <= '0;
    end
  end

  assign o_fail_valid = fail_valid_r;
  assign o_fail = fail_r;

  // Present the command to the scheduler with its namespace entry
  assign out_load = direct || (head_pop && !head_fail);
  assign out_cmd = direct ? i_push : head;

  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      out_valid_r <= 1'b0;
    end else if (out_load) begin
      out_valid_r <= 1'b1;
    end else if (i_disp_ready) begin
      out_valid_r <= 1'b0;
    end
  end

  // Read the namespace entry for both sources, so that the choice comes last
  assign push_nsi = i_push.ns_all ? '0 : i_nsi[push_ns];
  assign head_nsi = head.ns_all ? '0 : i_nsi[head_ns];

  always_ff @(posedge clk) begin
    if (out_load) begin
      out_r.cmd <= out_cmd;
      out_r.nsi <= direct ? push_nsi : head_nsi;
    end
  end

  assign o_disp_valid = out_valid_r;
  assign o_disp = out_r;

  // Load the flags of the Abort tag once it is known, and follow every write of them after
  // that, so that a probe is answered from flops
  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      watch_push_req_r  <= 1'b0;
      watch_pop_req_r   <= 1'b0;
      watch_push_read_r <= 1'b0;
      watch_pop_read_r  <= 1'b0;
      watch_push_ok_r   <= 1'b0;
      watch_pop_ok_r    <= 1'b0;
    end else begin
      watch_push_read_r <= watch_push_read && !i_probe_arm;
      watch_pop_read_r  <= watch_pop_read && !i_probe_arm;
      if (i_probe_arm) begin
        watch_push_req_r <= 1'b1;
        watch_pop_req_r  <= 1'b1;
        watch_push_ok_r  <= 1'b0;
        watch_pop_ok_r   <= 1'b0;
      end else begin
        if (watch_push_read) begin
          watch_push_req_r <= 1'b0;
        end
        if (watch_pop_read) begin
          watch_pop_req_r <= 1'b0;
        end
        if (watch_push_read_r) begin
          watch_push_ok_r <= 1'b1;
        end
        if (watch_pop_read_r) begin
          watch_pop_ok_r <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (i_probe_arm) begin
      watch_tag_r <= i_probe_tag;
    end
  end

  always_ff @(posedge clk) begin
    if (push_flag_write_r && (push_flag_waddr == watch_tag_r[T_W-1:PUSH_LANE_W])) begin
      watch_p_r <= push_flag_wdata[watch_tag_r[PUSH_LANE_W-1:0]];
    end else if (watch_push_read_r) begin
      watch_p_r <= push_flag_word[watch_tag_r[PUSH_LANE_W-1:0]];
    end
  end

  always_ff @(posedge clk) begin
    if (pop_flag_write && (pop_flag_waddr == watch_tag_r[T_W-1:POP_LANE_W])) begin
      watch_o_r <= pop_flag_wdata[{watch_lane, 1'b0}];
      watch_m_r <= pop_flag_wdata[{watch_lane, 1'b1}];
    end else if (watch_pop_read_r) begin
      watch_o_r <= pop_flag_word[{watch_lane, 1'b0}];
      watch_m_r <= pop_flag_word[{watch_lane, 1'b1}];
    end
  end

  // A push flag written in this cycle for the tag is already part of the answer, as the
  // queued flag was set in the cycle after the push
  assign watch_p = watch_p_r ^ (push_flag_write_r && (push_flag_tag_r == watch_tag_r));
  assign watch_ready = watch_push_ok_r && watch_pop_ok_r;
  assign o_probe_ready = watch_ready;

  // Find the tag in the RAM, the read pipeline or the buffer. A command leaving the head in
  // this cycle is missed here and found by the scheduler's own probe.
  assign in_ram = watch_p ^ watch_o_r;
  assign in_pend = read_pend_r && (ram_rdata.tag == i_probe_tag);
  assign in_flag = flag_pend_r && (flag_entry_r.tag == i_probe_tag);

  always_comb begin
    for (int entry = 0; entry < PREFETCH_DEPTH; entry++) begin
      in_buf[entry] = buf_valid[entry] && (buf_data_r[entry].tag == i_probe_tag);
    end
  end

  assign probe_queued = in_ram || in_pend || in_flag || (in_buf != '0);

  // Find an Abort mark already set for the tag. A command that an earlier Abort has marked is
  // answered as not aborted and keeps its mark, so only its first Abort reports success.
  assign mark_waiting = (mark_pend_r || mark_write_r) && (mark_tag_r == watch_tag_r);
  assign ram_marked = watch_m_r || mark_waiting || (in_flag && flag_probe_mark_r);
  assign probe_marked = (in_ram && ram_marked) || ((in_buf & buf_mark_r) != '0);

  assign probe_hit = i_probe_valid && watch_ready && probe_queued && !probe_marked &&
                     !(head_pop && (head.tag == i_probe_tag));
  assign o_probe_hit = probe_hit;
  assign o_probe_marked = i_probe_valid && watch_ready && probe_marked;

  // Keep a mark for a command found only in the RAM until its pop flags are written
  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      mark_pend_r <= 1'b0;
    end else if (probe_hit && !in_pend && !in_flag && (in_buf == '0)) begin
      mark_pend_r <= 1'b1;
    end else if (mark_read) begin
      mark_pend_r <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (probe_hit && !in_pend && !in_flag && (in_buf == '0)) begin
      mark_tag_r <= i_probe_tag;
      mark_o_r   <= watch_o_r;
    end
  end

  assign o_idle = !read_pend_r && !flag_pend_r && !mark_pend_r && !mark_write_r && !head_valid &&
                  !fail_valid_r &&
                  !out_valid_r &&
                  ((count_r == '0) || i_stop);

`ifndef SYNTHESIS
  // Flops of the earlier queue, kept in simulation to check every answer of the flag RAMs
  logic [NUM_TAGS-1:0] queued_mirror_r;
  logic [NUM_TAGS-1:0] aborted_mirror_r;
  logic [NUM_TAGS-1:0] in_ram_mirror_r;

  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      queued_mirror_r  <= '0;
      aborted_mirror_r <= '0;
      in_ram_mirror_r  <= '0;
    end else begin
      if (ram_push) begin
        in_ram_mirror_r[i_push.tag] <= 1'b1;
      end
      if (flag_pend_r) begin
        in_ram_mirror_r[flag_entry_r.tag] <= 1'b0;
      end
      if (push && !direct) begin
        queued_mirror_r[i_push.tag] <= 1'b1;
      end
      if (head_pop) begin
        queued_mirror_r[head.tag]  <= 1'b0;
        aborted_mirror_r[head.tag] <= 1'b0;
      end
      if (probe_hit) begin
        aborted_mirror_r[i_probe_tag] <= 1'b1;
      end
    end
  end

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count_r <= CNT_W'(DEPTH));
  a_ptr_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
                   PTR_W'(wr_ptr_r - rd_ptr_r) == PTR_W'(count_r));
  a_push_new_tag :
  assert property (@(posedge clk) disable iff (!rst_n || i_clear)
                   push |-> !queued_mirror_r[i_push.tag]);
  a_buf_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
                   buf_count_r <= PREFETCH_CNT_W'(PREFETCH_DEPTH));
  a_fill_has_room :
  assert property (@(posedge clk) disable iff (!rst_n || i_clear) fill_valid |-> buf_ready);
  a_fill_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(flag_pend_r && prefetch_push));
  a_direct_alone :
  assert property (@(posedge clk) disable iff (!rst_n) direct |-> !head_valid);
  a_head_queued :
  assert property (@(posedge clk) disable iff (!rst_n || i_clear)
                   head_valid |-> queued_mirror_r[head.tag]);
  a_head_mark :
  assert property (@(posedge clk) disable iff (!rst_n || i_clear)
                   head_valid |-> head_aborted == aborted_mirror_r[head.tag]);
  a_probe_answer :
  assert property (@(posedge clk) disable iff (!rst_n || i_clear)
                   i_probe_valid |-> o_probe_hit == (queued_mirror_r[i_probe_tag] &&
                                                     !aborted_mirror_r[i_probe_tag] &&
                                                     !(head_pop && (head.tag == i_probe_tag))));
  a_probe_marked :
  assert property (@(posedge clk) disable iff (!rst_n || i_clear)
                   i_probe_valid |-> o_probe_marked == (queued_mirror_r[i_probe_tag] &&
                                                        aborted_mirror_r[i_probe_tag]));
  a_probe_ready :
  assert property (@(posedge clk) disable iff (!rst_n || i_clear) i_probe_valid |-> watch_ready);
  a_watch_flags :
  assert property (@(posedge clk) disable iff (!rst_n || i_clear)
                   watch_ready && (i_probe_tag == watch_tag_r) |->
                   probe_queued == queued_mirror_r[i_probe_tag]);
  a_probe_watched :
  assert property (@(posedge clk) disable iff (!rst_n || i_clear)
                   i_probe_valid |-> i_probe_tag == watch_tag_r);
  a_read_flags :
  assert property (@(posedge clk) disable iff (!rst_n || i_clear)
                   flag_pend_r |-> queued_mirror_r[flag_entry_r.tag] &&
                   (flag_mark == (aborted_mirror_r[flag_entry_r.tag] || (probe_hit && in_flag))));
  a_ram_flags :
  assert property (@(posedge clk) disable iff (!rst_n || i_clear)
                   watch_ready |-> in_ram == in_ram_mirror_r[watch_tag_r]);
  a_mark_one :
  assert property (@(posedge clk) disable iff (!rst_n || i_clear)
                   mark_pend_r |-> !(probe_hit && !in_pend && !in_flag && (in_buf == '0)));
  a_pop_one_writer :
  assert property (@(posedge clk) disable iff (!rst_n) !(flag_pend_r && mark_write_r));
  a_watch_push_wait :
  assert property (@(posedge clk) disable iff (!rst_n || i_clear)
                   watch_push_req_r |-> ##[0:7] !watch_push_req_r);
  a_disp_hold :
  assert property (@(posedge clk) disable iff (!rst_n || i_clear)
                   o_disp_valid && !i_disp_ready |=> o_disp_valid && $stable(
      o_disp
  ));
  a_fail_hold :
  assert property (@(posedge clk) disable iff (!rst_n || i_clear)
                   o_fail_valid && !i_fail_ready |=> o_fail_valid && $stable(
      o_fail
  ));
  a_push_ns_changed :
  assert property (@(posedge clk) disable iff (!rst_n || i_clear)
                   i_push_valid |-> i_ns_changed == (!i_push.ns_all &&
                   ((i_epoch[push_ns] != i_push.ns_epoch) || !i_active[push_ns])));
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !o_push_ready);
`endif

endmodule
