// Slot-to-host segment park

module bnv_dma_park
  import bnv_pkg::*;
#(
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

  localparam int unsigned PTR_W = $clog2(ENTRIES);
  localparam int unsigned CNT_W = $clog2(ENTRIES + 1);
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);

  typedef logic [NUM_SLOTS-1:0] slot_vec_t;

  // Per-slot lists
  logic [PTR_W-1:0] head_r[NUM_SLOTS];
  logic [PTR_W-1:0] tail_r[NUM_SLOTS];
  logic [PTR_W-1:0] next_r[ENTRIES];
  slot_vec_t listed_r;
  slot_vec_t open_r;
  slot_vec_t cancel_r;
  slot_vec_t queued_r;

  // Entry allocation
  logic [CNT_W-1:0] fresh_r;
  logic [CNT_W-1:0] used_r;
  logic recycle_valid;
  logic [PTR_W-1:0] recycle_ptr;
  logic recycle_ready;
  logic [PTR_W-1:0] alloc_ptr;
  logic alloc_ok;
  logic alloc_fresh;

  // Append and events
  logic append;
  logic [SLOT_W-1:0] append_slot;
  logic event_push;
  logic append_push;
  logic event_hit_append;
  logic cancel_push;
  logic cancel_try;
  logic [SLOT_W-1:0] cancel_slot;
  logic cancel_take;
  logic cancel_room;
  logic [SLOT_W:0] cancel_count_unused;
  logic append_same_drain;
  logic append_head;

  // Drain engine
  logic ready_valid;
  logic [SLOT_W-1:0] ready_slot;
  logic ready_pop;
  logic ready_push;
  logic ready_room;
  logic [SLOT_W-1:0] ready_in;
  logic drain_active_r;
  logic [SLOT_W-1:0] drain_slot_r;
  logic drain_read;
  logic [PTR_W-1:0] drain_ptr;
  logic drain_empty;
  logic drain_last_entry;
  logic read_valid_r;
  logic read_cancel_r;
  logic [$bits(seg_t)-1:0] read_data;
  seg_t read_seg;
  logic [OUT_CNT_W-1:0] out_count;
  logic out_room;
  logic out_ready;
  logic [SLOT_W:0] ready_count_unused;
  logic [PTR_W:0] recycle_count_unused;

  // Pick an entry, fresh ones first after reset
  assign alloc_fresh = (fresh_r != CNT_W'(ENTRIES));
  assign alloc_ptr = alloc_fresh ? PTR_W'(fresh_r) : recycle_ptr;
  assign alloc_ok = alloc_fresh || recycle_valid;

  // Queue a listed slot for draining when its data becomes available
  assign event_push = rst_n && !i_clear && i_avail_valid && listed_r[i_avail_slot] &&
      !queued_r[i_avail_slot] && !(drain_active_r && drain_slot_r == i_avail_slot);

  // Queue a cancelled slot the same way in a cycle without an avail push.
  // A cancel still queued when its slot is freed finds the flag cleared and is dropped.
  bnv_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(NUM_SLOTS)
  ) u_cancel (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_clear(i_clear),
      .i_valid(i_cancel_valid),
      .o_ready(cancel_room),
      .i_data (i_cancel_slot),
      .o_valid(cancel_try),
      .i_ready(cancel_take),
      .o_data (cancel_slot),
      .o_count(cancel_count_unused)
  );

  assign cancel_take = cancel_try && !event_push;
  assign cancel_push = rst_n && !i_clear && cancel_take && cancel_r[cancel_slot] &&
      listed_r[cancel_slot] && !queued_r[cancel_slot] &&
      !(drain_active_r && drain_slot_r == cancel_slot);

  // Park a segment, one per cycle, yielding to an event push
  assign o_seg_ready = rst_n && !i_clear && !i_stop && alloc_ok && !event_push && !cancel_push;
  assign append = i_seg_valid && o_seg_ready;
  assign append_slot = i_seg.slot;
  assign event_hit_append = (i_avail_valid && (i_avail_slot == append_slot)) ||
      (i_cancel_valid && (i_cancel_slot == append_slot));
  assign append_push = append && (open_r[append_slot] || event_hit_append) &&
      !queued_r[append_slot] && !(drain_active_r && drain_slot_r == append_slot);

  assign ready_push = event_push || cancel_push || append_push;
  assign ready_in = event_push ? i_avail_slot : (cancel_push ? cancel_slot : append_slot);

  bnv_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(NUM_SLOTS)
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

  // Read one parked entry per cycle while the output has room
  assign drain_ptr = head_r[drain_slot_r];
  assign drain_empty = !listed_r[drain_slot_r];
  assign drain_last_entry = (head_r[drain_slot_r] == tail_r[drain_slot_r]);
  assign out_room = (OUT_CNT_W'(read_valid_r) + out_count) < OUT_CNT_W'(OUT_DEPTH);
  assign drain_read = drain_active_r && !drain_empty && out_room;
  assign ready_pop = ready_valid && (!drain_active_r || (drain_empty && !append_same_drain));

  // An append to the draining slot keeps the engine on that slot
  assign append_same_drain = append && drain_active_r && (append_slot == drain_slot_r);

  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      drain_active_r <= 1'b0;
      drain_slot_r   <= '0;
    end else if (ready_pop) begin
      drain_active_r <= 1'b1;
      drain_slot_r   <= ready_slot;
    end else if (drain_active_r && drain_empty && !append_same_drain) begin
      drain_active_r <= 1'b0;
    end
  end

  // List pointers
  always_ff @(posedge clk) begin
    // Link behind the tail only of a live list, since an empty slot's tail is stale
    if (append && listed_r[append_slot]) begin
      next_r[tail_r[append_slot]] <= alloc_ptr;
    end
    if (append) begin
      tail_r[append_slot] <= alloc_ptr;
    end
  end

  // Restart the head of an empty list, which wins over the drain of its last entry
  assign append_head = append && (!listed_r[append_slot] ||
      (drain_read && drain_slot_r == append_slot && drain_last_entry));

  always_ff @(posedge clk) begin
    if (drain_read) begin
      head_r[drain_slot_r] <= next_r[drain_ptr];
    end
    if (append_head) begin
      head_r[append_slot] <= alloc_ptr;
    end
  end

  // Slot flags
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
      if (append) begin
        listed_r[append_slot] <= 1'b1;
      end

      if (i_avail_valid) begin
        open_r[i_avail_slot] <= 1'b1;
      end
      if (i_cancel_valid) begin
        open_r[i_cancel_slot]   <= 1'b1;
        cancel_r[i_cancel_slot] <= 1'b1;
      end
      if (i_free_valid) begin
        open_r[i_free_slot]   <= 1'b0;
        cancel_r[i_free_slot] <= 1'b0;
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
      .i_we   (append),
      .i_waddr(alloc_ptr),
      .i_wdata(i_seg),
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
      read_cancel_r <= cancel_r[drain_slot_r] || (i_cancel_valid && i_cancel_slot == drain_slot_r);
    end
  end

  // A cancelled unit still passes its segments, so the last one reports the unit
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
      .o_data (o_seg),
      .o_count(out_count)
  );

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
      .i_ready(append && !alloc_fresh),
      .o_data (recycle_ptr),
      .o_count(recycle_count_unused)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      fresh_r <= '0;
      used_r  <= '0;
    end else begin
      if (append && alloc_fresh) begin
        fresh_r <= fresh_r + 1'b1;
      end
      used_r <= used_r + CNT_W'(append) - CNT_W'(drain_read);
    end
  end

  // Parked entries of slots without data do not hold idle low during stop
  assign o_idle = !ready_valid && !drain_active_r && !read_valid_r && !o_seg_valid &&
      ((used_r == '0) || i_stop);

`ifndef SYNTHESIS
  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid_r |-> out_ready);
  a_recycle_room :
  assert property (@(posedge clk) disable iff (!rst_n) drain_read |-> recycle_ready);
  a_used_bound :
  assert property (@(posedge clk) disable iff (!rst_n) used_r <= CNT_W'(ENTRIES));
  a_ready_room :
  assert property (@(posedge clk) disable iff (!rst_n) ready_push |-> ready_room);
  a_cancel_room :
  assert property (@(posedge clk) disable iff (!rst_n) i_cancel_valid |-> cancel_room);
  a_free_drained :
  assert property (@(posedge clk) disable iff (!rst_n || i_stop)
                   i_free_valid |-> !listed_r[i_free_slot]);
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   o_seg_valid && !i_seg_ready |=> o_seg_valid && $stable(
      o_seg
  ));
`endif

endmodule
