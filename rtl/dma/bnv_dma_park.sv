// Slot-to-host segment park

module bnv_dma_park
  import bnv_pkg::*;
#(
    parameter int unsigned SLOTS   = NUM_SLOTS,
    parameter int unsigned ENTRIES = 256
) (
    input logic clk,
    input logic rst_n,

    input logic i_stop,
    input logic i_clear,

    // Segments from the walker
    input  logic i_seg_valid,
    output logic o_seg_ready,
    input  seg_t i_seg,

    // Slot events
    input logic i_avail_valid,
    input logic [SLOT_W-1:0] i_avail_slot,
    input logic i_cancel_valid,
    input logic [SLOT_W-1:0] i_cancel_slot,
    input logic i_free_valid,
    input logic [SLOT_W-1:0] i_free_slot,

    // Released segments to the write queue
    output logic o_seg_valid,
    input  logic i_seg_ready,
    output seg_t o_seg,

    output logic o_idle
);

  localparam int unsigned SLOT_IDX_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam int unsigned PTR_W = $clog2(ENTRIES);
  localparam int unsigned CNT_W = $clog2(ENTRIES + 1);
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);

  typedef logic [SLOTS-1:0] slot_vec_t;

  typedef enum logic [1:0] {
    PTR_HELD = 2'd0,
    PTR_HEAD = 2'd1,
    PTR_NEXT = 2'd2
  } ptr_sel_e;

  typedef struct packed {
    seg_t             seg;
    logic [PTR_W-1:0] ptr;
  } parked_t;

  // Slot flags
  slot_vec_t listed_r;
  slot_vec_t open_r;
  slot_vec_t cancel_r;
  slot_vec_t queued_r;
  logic [ENTRIES-1:0] linked_r;

  // Registered slot events
  logic avail_valid_r;
  logic [SLOT_IDX_W-1:0] avail_slot_r;
  logic cancel_valid_r;
  logic [SLOT_IDX_W-1:0] cancel_slot_r;
  logic free_valid_r;
  logic [SLOT_IDX_W-1:0] free_slot_r;

  // Entry allocation
  logic [CNT_W-1:0] fresh_r;
  logic [CNT_W-1:0] used_r;
  logic recycle_valid;
  logic [PTR_W-1:0] recycle_ptr;
  logic recycle_ready;
  logic [PTR_W-1:0] alloc_ptr;
  logic alloc_ok;
  logic alloc_fresh;
  logic accept;

  // Input queue of two entries and commit stage
  logic in0_valid_r;
  parked_t in0_r;
  logic in1_valid_r;
  parked_t in1_r;
  parked_t in_new;
  logic move;
  logic b_valid_r;
  seg_t b_seg_r;
  logic [PTR_W-1:0] b_ptr_r;
  logic [SLOT_IDX_W-1:0] b_slot;
  logic [PTR_W-1:0] tail_rdata;
  logic tail_bypass_r;
  logic [PTR_W-1:0] tail_bypass_ptr_r;
  logic [PTR_W-1:0] b_tail;
  logic b_listed;
  logic commit;
  logic commit_push;
  logic event_hit_commit;

  // Ready and cancel queues
  logic event_push;
  logic cancel_push;
  logic cancel_try;
  logic [SLOT_IDX_W-1:0] cancel_slot;
  logic cancel_take;
  logic cancel_room;
  logic [SLOT_IDX_W:0] cancel_count_unused;
  logic ready_valid;
  logic [SLOT_IDX_W-1:0] ready_slot;
  logic ready_pop;
  logic ready_push;
  logic ready_room;
  logic [SLOT_IDX_W-1:0] ready_in;
  logic [SLOT_IDX_W:0] ready_count_unused;

  // Drain engine
  logic drain_active_r;
  logic [SLOT_IDX_W-1:0] drain_slot_r;
  ptr_sel_e ptr_sel_r;
  logic [PTR_W-1:0] ptr_r;
  logic [PTR_W-1:0] head_rdata;
  logic [PTR_W-1:0] next_rdata;
  logic [PTR_W-1:0] drain_ptr;
  logic drain_read;
  logic drain_empty;
  logic drain_last_entry;
  logic commit_same_drain;
  logic drain_list_empty;
  logic pop_restart;
  logic drain_restart;
  logic read_valid_r;
  logic read_cancel_r;
  logic [$bits(seg_t)-1:0] read_data;
  seg_t read_seg;
  seg_t out_seg;
  logic [OUT_CNT_W-1:0] out_count;
  logic out_room;
  logic out_ready;
  logic [PTR_W:0] recycle_count_unused;

  // Register the slot events, all by the same cycle so that their order holds
  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      avail_valid_r  <= 1'b0;
      avail_slot_r   <= '0;
      cancel_valid_r <= 1'b0;
      cancel_slot_r  <= '0;
      free_valid_r   <= 1'b0;
      free_slot_r    <= '0;
    end else begin
      avail_valid_r  <= i_avail_valid;
      avail_slot_r   <= SLOT_IDX_W'(i_avail_slot);
      cancel_valid_r <= i_cancel_valid;
      cancel_slot_r  <= SLOT_IDX_W'(i_cancel_slot);
      free_valid_r   <= i_free_valid;
      free_slot_r    <= SLOT_IDX_W'(i_free_slot);
    end
  end

  // Pick an entry at accept, fresh ones first after reset
  assign alloc_fresh = (fresh_r != CNT_W'(ENTRIES));
  assign alloc_ptr = alloc_fresh ? PTR_W'(fresh_r) : recycle_ptr;
  assign alloc_ok = alloc_fresh || recycle_valid;

  // Take a segment with its entry, so that the queue counts against the park
  assign o_seg_ready = rst_n && !i_clear && !i_stop && alloc_ok && !in1_valid_r;
  assign accept = i_seg_valid && o_seg_ready;
  assign in_new = '{seg: i_seg, ptr: alloc_ptr};

  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      in0_valid_r <= 1'b0;
      in1_valid_r <= 1'b0;
    end else if (move) begin
      in0_valid_r <= in1_valid_r || accept;
      in1_valid_r <= 1'b0;
    end else if (accept) begin
      in0_valid_r <= 1'b1;
      in1_valid_r <= in0_valid_r;
    end
  end

  always_ff @(posedge clk) begin
    if (move) begin
      in0_r <= in1_valid_r ? in1_r : in_new;
    end else if (accept && !in0_valid_r) begin
      in0_r <= in_new;
    end
    if (accept && in0_valid_r && !move) begin
      in1_r <= in_new;
    end
  end

  // A segment that is accepted but not yet committed counts as parked
  function automatic logic in_flight(input logic [SLOT_IDX_W-1:0] slot);
    return (in0_valid_r && SLOT_IDX_W'(in0_r.seg.slot) == slot) ||
        (in1_valid_r && SLOT_IDX_W'(in1_r.seg.slot) == slot) || (b_valid_r && b_slot == slot);
  endfunction

  // Queue a parked slot for draining when its data becomes available
  assign event_push = avail_valid_r && (listed_r[avail_slot_r] || in_flight(
      avail_slot_r
  )) && !queued_r[avail_slot_r] && !(drain_active_r && drain_slot_r == avail_slot_r);

  // Queue a cancelled slot the same way in a cycle without an avail push.
  // A cancel still queued when its slot is freed finds the flag cleared and is dropped.
  bnv_fifo #(
      .WIDTH (SLOT_IDX_W),
      .DEPTH (SLOTS),
      .CTRL_W(SLOT_IDX_W)
  ) u_cancel (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_clear(i_clear),
      .i_valid(cancel_valid_r),
      .o_ready(cancel_room),
      .i_data (cancel_slot_r),
      .o_valid(cancel_try),
      .i_ready(cancel_take),
      .o_data (cancel_slot),
      .o_count(cancel_count_unused)
  );

  assign cancel_take = cancel_try && !event_push;
  assign cancel_push = cancel_take && cancel_r[cancel_slot] && (listed_r[cancel_slot] || in_flight(
      cancel_slot
  )) && !queued_r[cancel_slot] && !(drain_active_r && drain_slot_r == cancel_slot);

  // Read the tail of the next segment's slot as it moves into the commit stage
  assign move = in0_valid_r && (!b_valid_r || commit);

  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      b_valid_r <= 1'b0;
    end else if (move) begin
      b_valid_r <= 1'b1;
    end else if (commit) begin
      b_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (move) begin
      b_seg_r <= in0_r.seg;
      b_ptr_r <= in0_r.ptr;
    end
  end

  bnv_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(PTR_W)
  ) u_tail (
      .clk    (clk),
      .i_we   (commit),
      .i_waddr(b_slot),
      .i_wdata(b_ptr_r),
      .i_re   (move),
      .i_raddr(SLOT_IDX_W'(in0_r.seg.slot)),
      .o_rdata(tail_rdata)
  );

  // Take a tail written in the cycle of the read from a register, because the RAM returns the old word.
  // Both are loaded with the segment and held while it waits, when no other commit can happen.
  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      tail_bypass_r <= 1'b0;
    end else if (move) begin
      tail_bypass_r <= commit && (b_slot == SLOT_IDX_W'(in0_r.seg.slot));
    end
  end

  always_ff @(posedge clk) begin
    if (move) begin
      tail_bypass_ptr_r <= b_ptr_r;
    end
  end

  assign b_slot = SLOT_IDX_W'(b_seg_r.slot);
  assign b_tail = tail_bypass_r ? tail_bypass_ptr_r : tail_rdata;
  assign b_listed = listed_r[b_slot];

  // Commit one segment per cycle, yielding to an event push
  assign commit = b_valid_r && !event_push && !cancel_push;
  assign event_hit_commit = (avail_valid_r && (avail_slot_r == b_slot)) ||
      (cancel_valid_r && (cancel_slot_r == b_slot));
  assign commit_push = commit && (open_r[b_slot] || event_hit_commit) && !queued_r[b_slot] &&
      !(drain_active_r && drain_slot_r == b_slot);

  assign ready_push = event_push || cancel_push || commit_push;
  assign ready_in = event_push ? avail_slot_r : (cancel_push ? cancel_slot : b_slot);

  bnv_fifo #(
      .WIDTH (SLOT_IDX_W),
      .DEPTH (SLOTS),
      .CTRL_W(SLOT_IDX_W)
  ) u_ready (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_clear(i_clear),
      .i_valid(ready_push),
      .o_ready(ready_room),
      .i_data (ready_in),
      .o_valid(ready_valid),
      .i_ready(ready_pop),
      .o_data (ready_slot),
      .o_count(ready_count_unused)
  );

  // List pointers
  // A commit links behind the tail of a live list only, since an empty slot's tail is stale.
  bnv_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(PTR_W)
  ) u_head (
      .clk    (clk),
      .i_we   (commit && !b_listed),
      .i_waddr(b_slot),
      .i_wdata(b_ptr_r),
      .i_re   (ready_pop),
      .i_raddr(ready_slot),
      .o_rdata(head_rdata)
  );

  bnv_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(PTR_W)
  ) u_next (
      .clk    (clk),
      .i_we   (commit && b_listed),
      .i_waddr(b_tail),
      .i_wdata(b_ptr_r),
      .i_re   (drain_read),
      .i_raddr(drain_ptr),
      .o_rdata(next_rdata)
  );

  // Mark entries that have a successor
  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      linked_r <= '0;
    end else if (commit) begin
      linked_r[b_ptr_r] <= 1'b0;
      if (b_listed) begin
        linked_r[b_tail] <= 1'b1;
      end
    end
  end

  // Read one parked entry per cycle while the output has room
  always_comb begin
    case (ptr_sel_r)
      PTR_HEAD: drain_ptr = head_rdata;
      PTR_NEXT: drain_ptr = next_rdata;
      default:  drain_ptr = ptr_r;
    endcase
  end

  // The engine waits on its slot while a segment of the slot is still on its way in
  assign drain_list_empty = !listed_r[drain_slot_r];
  assign drain_empty = drain_list_empty && !in_flight(drain_slot_r);
  assign drain_last_entry = !linked_r[drain_ptr];
  assign out_room = (OUT_CNT_W'(read_valid_r) + out_count) < OUT_CNT_W'(OUT_DEPTH);
  assign drain_read = drain_active_r && !drain_list_empty && out_room;

  // A commit to the draining slot keeps the engine on that slot
  assign commit_same_drain = commit && drain_active_r && (b_slot == drain_slot_r);
  assign ready_pop = ready_valid && (!drain_active_r || drain_empty);

  // Restart at a commit to an empty list or to the entry being drained last, whose next word
  // is written only now. A slot taken in the cycle of the commit that starts its list does the same.
  assign drain_restart = commit_same_drain && (drain_list_empty || (drain_read && drain_last_entry));
  assign pop_restart = commit && !b_listed && (b_slot == ready_slot);

  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      drain_active_r <= 1'b0;
      drain_slot_r   <= '0;
    end else if (ready_pop) begin
      drain_active_r <= 1'b1;
      drain_slot_r   <= ready_slot;
    end else if (drain_active_r && drain_empty) begin
      drain_active_r <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      ptr_sel_r <= PTR_HELD;
      ptr_r     <= '0;
    end else if (ready_pop && pop_restart) begin
      ptr_sel_r <= PTR_HELD;
      ptr_r     <= b_ptr_r;
    end else if (ready_pop) begin
      ptr_sel_r <= PTR_HEAD;
    end else if (drain_restart) begin
      ptr_sel_r <= PTR_HELD;
      ptr_r     <= b_ptr_r;
    end else if (drain_read) begin
      ptr_sel_r <= PTR_NEXT;
    end else begin
      ptr_sel_r <= PTR_HELD;
      ptr_r     <= drain_ptr;
    end
  end

  // Update the slot flags
  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      listed_r <= '0;
      open_r   <= '0;
      cancel_r <= '0;
      queued_r <= '0;
    end else begin
      if (drain_read && drain_last_entry) begin
        listed_r[drain_slot_r] <= 1'b0;
      end
      if (commit) begin
        listed_r[b_slot] <= 1'b1;
      end

      if (avail_valid_r) begin
        open_r[avail_slot_r] <= 1'b1;
      end
      if (cancel_valid_r) begin
        open_r[cancel_slot_r]   <= 1'b1;
        cancel_r[cancel_slot_r] <= 1'b1;
      end
      if (free_valid_r) begin
        open_r[free_slot_r]   <= 1'b0;
        cancel_r[free_slot_r] <= 1'b0;
      end

      if (ready_pop) begin
        queued_r[ready_slot] <= 1'b0;
      end
      if (ready_push) begin
        queued_r[ready_in] <= 1'b1;
      end
    end
  end

  // Entry store
  bnv_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH($bits(seg_t))
  ) u_store (
      .clk    (clk),
      .i_we   (commit),
      .i_waddr(b_ptr_r),
      .i_wdata(b_seg_r),
      .i_re   (drain_read),
      .i_raddr(drain_ptr),
      .o_rdata(read_data)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      read_valid_r <= 1'b0;
    end else begin
      read_valid_r <= drain_read;
    end
  end

  always_ff @(posedge clk) begin
    if (drain_read) begin
      read_cancel_r <= cancel_r[drain_slot_r] || (cancel_valid_r && cancel_slot_r == drain_slot_r) ||
          (i_cancel_valid && SLOT_IDX_W'(i_cancel_slot) == drain_slot_r);
    end
  end

  // A cancelled unit still passes its segments, so the last one reports the unit. The cancel
  // pulse itself is compared too, so that every read from its cycle on writes nothing.
  always_comb begin
    read_seg = read_data;
    if (read_cancel_r) begin
      read_seg.bucket = 1'b1;
    end
  end

  bnv_fifo #(
      .WIDTH($bits(seg_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_clear(i_clear),
      .i_valid(read_valid_r),
      .o_ready(out_ready),
      .i_data (read_seg),
      .o_valid(o_seg_valid),
      .i_ready(i_seg_ready),
      .o_data (out_seg),
      .o_count(out_count)
  );

  // Release every segment as a bucket during stop, so that no burst starts for slot data that no
  // host will read. The bucket of a segment already offered rises with stop.
  always_comb begin
    o_seg = out_seg;
    if (i_stop) begin
      o_seg.bucket = 1'b1;
    end
  end

  // Recycle entries as they are read
  bnv_fifo #(
      .WIDTH(PTR_W),
      .DEPTH(ENTRIES)
  ) u_recycle (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_clear(i_clear),
      .i_valid(drain_read),
      .o_ready(recycle_ready),
      .i_data (drain_ptr),
      .o_valid(recycle_valid),
      .i_ready(accept && !alloc_fresh),
      .o_data (recycle_ptr),
      .o_count(recycle_count_unused)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      fresh_r <= '0;
      used_r  <= '0;
    end else begin
      if (accept && alloc_fresh) begin
        fresh_r <= fresh_r + 1'b1;
      end
      used_r <= used_r + CNT_W'(accept) - CNT_W'(drain_read);
    end
  end

  // Parked entries of slots without data do not hold idle low during stop
  assign o_idle = !in0_valid_r && !b_valid_r && !avail_valid_r && !cancel_valid_r && !cancel_try &&
      !ready_valid && !drain_active_r && !read_valid_r && !o_seg_valid && ((used_r == '0) || i_stop);

`ifndef SYNTHESIS
  // Mirror of the list pointers in flops, to check the RAMs and their bypasses
  logic [PTR_W-1:0] mirror_head_r[SLOTS];
  logic [PTR_W-1:0] mirror_tail_r[SLOTS];
  logic [PTR_W-1:0] mirror_next_r[ENTRIES];
  logic mirror_head_restart;

  assign mirror_head_restart = commit && (!b_listed ||
      (drain_read && drain_slot_r == b_slot && drain_last_entry));

  always_ff @(posedge clk) begin
    if (commit && b_listed) begin
      mirror_next_r[mirror_tail_r[b_slot]] <= b_ptr_r;
    end
    if (commit) begin
      mirror_tail_r[b_slot] <= b_ptr_r;
    end
    if (drain_read) begin
      mirror_head_r[drain_slot_r] <= mirror_next_r[drain_ptr];
    end
    if (mirror_head_restart) begin
      mirror_head_r[b_slot] <= b_ptr_r;
    end
  end

  a_tail_word :
  assert property (@(posedge clk) disable iff (!rst_n || i_clear)
                   commit && b_listed |-> b_tail == mirror_tail_r[b_slot]);
  a_drain_word :
  assert property (@(posedge clk) disable iff (!rst_n || i_clear)
                   drain_read |-> drain_ptr == mirror_head_r[drain_slot_r]);
  a_drain_last :
  assert property (@(posedge clk) disable iff (!rst_n || i_clear)
                   drain_read |-> drain_last_entry ==
                   (mirror_head_r[drain_slot_r] == mirror_tail_r[drain_slot_r]));
  a_pop_parked :
  assert property (@(posedge clk) disable iff (!rst_n || i_clear)
                   ready_pop |-> listed_r[ready_slot] || in_flight(
      ready_slot
  ));
  a_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || i_clear) in1_valid_r |-> in0_valid_r);
  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid_r |-> out_ready);
  a_recycle_room :
  assert property (@(posedge clk) disable iff (!rst_n) drain_read |-> recycle_ready);
  a_used_bound :
  assert property (@(posedge clk) disable iff (!rst_n) used_r <= CNT_W'(ENTRIES));
  a_ready_room :
  assert property (@(posedge clk) disable iff (!rst_n) ready_push |-> ready_room);
  a_cancel_room :
  assert property (@(posedge clk) disable iff (!rst_n) cancel_valid_r |-> cancel_room);
  a_free_drained :
  assert property (@(posedge clk) disable iff (!rst_n || i_stop)
                   free_valid_r |-> !listed_r[free_slot_r]);
  a_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n || i_stop || i_clear)
                   i_seg_valid && !o_seg_ready |=> i_seg_valid && $stable(
      i_seg
  ));
  a_avail_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n) i_avail_valid |-> 32'(i_avail_slot) < SLOTS);
  a_cancel_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_cancel_valid |-> 32'(i_cancel_slot) < SLOTS);
  a_free_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n) i_free_valid |-> 32'(i_free_slot) < SLOTS);
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   o_seg_valid && !i_seg_ready |=> o_seg_valid && $stable(
      out_seg
  ) && ($stable(
      o_seg.bucket
  ) || $rose(
      i_stop
  )));
`endif

endmodule
