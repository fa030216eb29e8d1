// Data buffer manager

module bnv_data_buf
  import bnv_pkg::*;
#(
    parameter int unsigned SLOTS = NUM_SLOTS,
    parameter int unsigned BANKS = 64
) (
    input logic clk,
    input logic rst_n,

    // Control
    input ctrl_t i_ctrl,

    // Slot allocation
    output logic o_alloc_valid,
    input logic i_alloc_ready,
    output slot_t o_alloc,
    input logic i_free_valid,
    input logic [SLOT_W-1:0] i_free_slot,

    // Write ports
    input logic i_hwr_valid,
    output logic o_hwr_ready,
    input buf_wr_t i_hwr,
    input logic i_bwr_valid,
    output logic o_bwr_ready,
    input buf_wr_t i_bwr,

    // Read ports
    input logic i_hrd_valid,
    output logic o_hrd_ready,
    input buf_rd_t i_hrd,
    output logic o_hrd_rvalid,
    output logic [DATA_W-1:0] o_hrd_rdata,
    input logic i_brd_valid,
    output logic o_brd_ready,
    input buf_rd_t i_brd,
    output logic o_brd_rvalid,
    output logic [DATA_W-1:0] o_brd_rdata,
    input logic i_crd_valid,
    output logic o_crd_ready,
    input buf_rd_t i_crd,
    output logic o_crd_rvalid,
    output logic [DATA_W-1:0] o_crd_rdata,
    input logic i_drd_valid,
    output logic o_drd_ready,
    input buf_rd_t i_drd,
    output logic o_drd_rvalid,
    output logic [DATA_W-1:0] o_drd_rdata,

    // Status
    input logic [NUM_SLOTS-1:0] i_kept,
    output logic o_idle
);

  localparam int unsigned NUM_PORTS = 6;
  localparam int unsigned NUM_WRITE_PORTS = 2;
  localparam int unsigned NUM_READ_PORTS = 4;
  localparam int unsigned SLOT_BW = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam int unsigned NUM_DATA_BANKS = BANKS;
  localparam int unsigned NUM_BANKS = NUM_DATA_BANKS + 1;
  localparam int unsigned DATA_BANK_W = $clog2(NUM_DATA_BANKS);
  localparam int unsigned BANK_W = $clog2(NUM_BANKS);
  localparam int unsigned SLOT_ROWS = SLOT_DATA_WORDS / NUM_DATA_BANKS;
  localparam int unsigned ROW_W = $clog2(SLOT_ROWS);
  localparam int unsigned BANK_DEPTH = SLOTS * SLOT_ROWS;
  localparam int unsigned META_DEPTH = SLOTS * SLOT_META_WORDS;
  localparam int unsigned BANK_ADDR_W = SLOT_BW + ROW_W;
  localparam int unsigned STAGGER_W = (SLOT_BW > DATA_BANK_W) ? SLOT_BW : DATA_BANK_W;
  localparam int unsigned META_BANK = NUM_DATA_BANKS;
  localparam int unsigned FILL_W = $clog2(SLOT_DATA_WORDS + 1);
  localparam int unsigned WAIT_W = 3;

  // Port numbering, write ports first
  localparam int unsigned P_HWR = 0;
  localparam int unsigned P_BWR = 1;
  localparam int unsigned P_HRD = 2;
  localparam int unsigned P_BRD = 3;
  localparam int unsigned P_CRD = 4;
  localparam int unsigned P_DRD = 5;

  // Port requests
  logic [NUM_PORTS-1:0] port_valid;
  logic [SLOT_BW-1:0] port_slot[NUM_PORTS];
  logic [WORD_W-1:0] port_word[NUM_PORTS];
  logic [DATA_W-1:0] port_wdata[NUM_WRITE_PORTS];
  logic [BANK_W-1:0] port_bank[NUM_PORTS];
  logic [BANK_ADDR_W-1:0] port_addr[NUM_PORTS];
  logic [DATA_BANK_W-1:0] data_bank;
  logic [NUM_PORTS-1:0] port_grant;
  logic [NUM_PORTS-1:0] port_beats[NUM_PORTS];
  logic [WAIT_W-1:0] wait_r[NUM_PORTS];

  // Cut-through state
  logic [FILL_W-1:0] fill_r[SLOTS];
  logic [SLOTS-1:0] filled_r;
  logic hrd_allowed;
  logic [SLOT_BW-1:0] hrd_slot_r;
  logic [SLOT_BW-1:0] hrd_slot;
  logic [SLOT_BW-1:0] free_slot;
  logic [FILL_W-1:0] hrd_fill_r;
  logic hrd_filled_r;
  logic bwr_seen_r;
  logic bwr_seen_data_r;
  logic bwr_seen_last_r;
  logic [SLOT_BW-1:0] bwr_seen_slot_r;
  logic [SLOT_BW-1:0] alloc_slot;

  // Read returns
  logic [NUM_READ_PORTS-1:0] read_valid;
  logic [DATA_W-1:0] read_data[NUM_READ_PORTS];

  // Reject sizes that the bank map cannot hold
  if (SLOTS < 2 || SLOTS > NUM_SLOTS) begin : g_bad_slots
    $error("bnv_data_buf: SLOTS must be 2 to NUM_SLOTS");
  end
  if (BANKS < 2 || BANKS > SLOT_DATA_WORDS / 2 || (BANKS & (BANKS - 1)) != 0) begin : g_bad_banks
    $error("bnv_data_buf: BANKS must be a power of two from 2 to half the slot words");
  end

  // Gather port requests
  always_comb begin
    port_valid = {i_drd_valid, i_crd_valid, i_brd_valid, i_hrd_valid && hrd_allowed,
                  i_bwr_valid, i_hwr_valid} & {NUM_PORTS{rst_n}};
    port_slot[P_HWR] = SLOT_BW'(i_hwr.slot);
    port_word[P_HWR] = i_hwr.word;
    port_slot[P_BWR] = SLOT_BW'(i_bwr.slot);
    port_word[P_BWR] = i_bwr.word;
    port_slot[P_HRD] = SLOT_BW'(i_hrd.slot);
    port_word[P_HRD] = i_hrd.word;
    port_slot[P_BRD] = SLOT_BW'(i_brd.slot);
    port_word[P_BRD] = i_brd.word;
    port_slot[P_CRD] = SLOT_BW'(i_crd.slot);
    port_word[P_CRD] = i_crd.word;
    port_slot[P_DRD] = SLOT_BW'(i_drd.slot);
    port_word[P_DRD] = i_drd.word;
    port_wdata[P_HWR] = i_hwr.data;
    port_wdata[P_BWR] = i_bwr.data;
  end

  // Map slot words to banks
  // Data word w of slot s sits in bank (w + stagger(s)) mod BANKS, where the
  // stagger is the low bank-number bits of s bit-reversed, so that streams
  // that start units at the same time on nearby slots begin on banks far
  // apart.
  function automatic logic [DATA_BANK_W-1:0] stagger(input logic [SLOT_BW-1:0] slot);
    logic [STAGGER_W-1:0] wide;
    wide = STAGGER_W'(slot);
    for (int i = 0; i < DATA_BANK_W; i++) begin
      stagger[i] = wide[DATA_BANK_W-1-i];
    end
  endfunction

  always_comb begin
    data_bank = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (port_word[p] >= WORD_W'(META_WORD_BASE)) begin
        port_bank[p] = BANK_W'(META_BANK);
        port_addr[p] = BANK_ADDR_W'({port_slot[p], port_word[p][0]});
      end else begin
        data_bank = DATA_BANK_W'(port_word[p]) + stagger(port_slot[p]);
        port_bank[p] = {1'b0, data_bank};
        port_addr[p] = {port_slot[p], port_word[p][DATA_BANK_W+:ROW_W]};
      end
    end
  end

  // Look up the host read's slot a cycle ahead
  // The count lookup is selected by the hrd slot and reaches every slot's
  // counter, so it ends in a register instead of on the ready paths. A
  // request for another slot waits one cycle for its lookup. A free of the
  // slot clears the copy so that a stale count never releases a new unit.
  assign hrd_slot  = SLOT_BW'(i_hrd.slot);
  assign free_slot = SLOT_BW'(i_free_slot);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hrd_slot_r   <= '0;
      hrd_fill_r   <= '0;
      hrd_filled_r <= 1'b0;
    end else begin
      hrd_slot_r <= hrd_slot;
      if ((i_free_valid && free_slot == hrd_slot) ||
          (i_free_valid && free_slot == hrd_slot_r)) begin
        hrd_fill_r   <= '0;
        hrd_filled_r <= 1'b0;
      end else begin
        hrd_fill_r   <= fill_r[hrd_slot];
        hrd_filled_r <= filled_r[hrd_slot];
      end
    end
  end

  // Hold host reads until the back end has written the word
  // A stop releases held reads, because the back-end data they wait for is
  // dropped. The DMA sends what it reads then with no byte strobe set.
  always_comb begin
    if (i_ctrl.stop) begin
      hrd_allowed = 1'b1;
    end else if (hrd_slot != hrd_slot_r) begin
      hrd_allowed = 1'b0;
    end else if (i_hrd.word >= WORD_W'(META_WORD_BASE)) begin
      hrd_allowed = hrd_filled_r;
    end else begin
      hrd_allowed = hrd_filled_r || (FILL_W'(i_hrd.word) < hrd_fill_r);
    end
  end

  // Rank the ports by age
  // The port that has waited longest wins, then the lower port number. The
  // ranking depends only on registers, so it settles before the requests.
  always_comb begin
    for (int q = 0; q < NUM_PORTS; q++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        port_beats[q][p] = (q != p) &&
            ((wait_r[q] > wait_r[p]) || (wait_r[q] == wait_r[p] && q < p));
      end
    end
  end

  // Arbitrate per bank
  // A loser ages every cycle and a winner starts again from zero, so no port
  // waits more than five cycles.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_grant[p] = port_valid[p];
      for (int q = 0; q < NUM_PORTS; q++) begin
        if (port_valid[q] && port_beats[q][p] && port_bank[q] == port_bank[p]) begin
          port_grant[p] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        wait_r[p] <= '0;
      end
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (port_valid[p] && !port_grant[p]) begin
          wait_r[p] <= (wait_r[p] == '1) ? wait_r[p] : wait_r[p] + 1'b1;
        end else begin
          wait_r[p] <= '0;
        end
      end
    end
  end

  assign o_hwr_ready = port_grant[P_HWR];
  assign o_bwr_ready = port_grant[P_BWR];
  assign o_hrd_ready = port_grant[P_HRD];
  assign o_brd_ready = port_grant[P_BRD];
  assign o_crd_ready = port_grant[P_CRD];
  assign o_drd_ready = port_grant[P_DRD];

  // Bank array and read return
  bnv_buf_banks #(
      .NUM_BANKS      (NUM_BANKS),
      .BANK_DEPTH     (BANK_DEPTH),
      .META_DEPTH     (META_DEPTH),
      .NUM_WRITE_PORTS(NUM_WRITE_PORTS),
      .NUM_READ_PORTS (NUM_READ_PORTS)
  ) u_banks (
      .clk     (clk),
      .rst_n   (rst_n),
      .i_valid (port_valid),
      .i_beats (port_beats),
      .i_grant (port_grant),
      .i_bank  (port_bank),
      .i_addr  (port_addr),
      .i_wdata (port_wdata),
      .o_rvalid(read_valid),
      .o_rdata (read_data)
  );

  assign o_hrd_rvalid = read_valid[P_HRD-NUM_WRITE_PORTS];
  assign o_hrd_rdata  = read_data[P_HRD-NUM_WRITE_PORTS];
  assign o_brd_rvalid = read_valid[P_BRD-NUM_WRITE_PORTS];
  assign o_brd_rdata  = read_data[P_BRD-NUM_WRITE_PORTS];
  assign o_crd_rvalid = read_valid[P_CRD-NUM_WRITE_PORTS];
  assign o_crd_rdata  = read_data[P_CRD-NUM_WRITE_PORTS];
  assign o_drd_rvalid = read_valid[P_DRD-NUM_WRITE_PORTS];
  assign o_drd_rdata  = read_data[P_DRD-NUM_WRITE_PORTS];

  // Note back-end writes a cycle late
  // The count is updated from a register so that the bwr grant does not fan
  // out to every slot's counter. A host read then trails its word by two
  // cycles instead of one.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bwr_seen_r <= 1'b0;
    end else begin
      bwr_seen_r <= port_grant[P_BWR];
    end
  end

  always_ff @(posedge clk) begin
    bwr_seen_slot_r <= SLOT_BW'(i_bwr.slot);
    bwr_seen_data_r <= (i_bwr.word < WORD_W'(META_WORD_BASE));
    bwr_seen_last_r <= i_bwr.last;
  end

  // Count back-end writes per slot
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < SLOTS; s++) begin
        fill_r[s] <= '0;
      end
      filled_r <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (i_free_valid && free_slot == SLOT_BW'(s)) begin
          fill_r[s]   <= '0;
          filled_r[s] <= 1'b0;
        end else if (bwr_seen_r && bwr_seen_slot_r == SLOT_BW'(s)) begin
          if (bwr_seen_data_r && fill_r[s] != FILL_W'(SLOT_DATA_WORDS)) begin
            fill_r[s] <= fill_r[s] + 1'b1;
          end
          if (bwr_seen_last_r) begin
            filled_r[s] <= 1'b1;
          end
        end
      end
    end
  end

  // Slot free list
  bnv_buf_alloc #(
      .SLOTS(SLOTS)
  ) u_alloc (
      .clk          (clk),
      .rst_n        (rst_n),
      .o_alloc_valid(o_alloc_valid),
      .i_alloc_ready(i_alloc_ready),
      .o_alloc_slot (alloc_slot),
      .o_alloc_gen  (o_alloc.gen),
      .i_free_valid (i_free_valid),
      .i_free_slot  (free_slot),
      .i_kept       (i_kept[SLOTS-1:0]),
      .o_idle       (o_idle)
  );

  assign o_alloc.slot = SLOT_W'(alloc_slot);

  logic unused_ctrl;
  assign unused_ctrl = ^{i_ctrl.enable, i_ctrl.clear, i_ctrl.shutdown, i_ctrl.flush, i_ctrl.ready};

`ifndef SYNTHESIS
  logic [SLOTS-1:0] allocated;

  assign allocated = ~u_alloc.free_r;

  a_write_to_allocated :
  assert property (@(posedge clk) disable iff (!rst_n)
                   port_grant[P_BWR] |->
                   allocated[SLOT_BW'(i_bwr.slot)] &&
                   !(i_free_valid && i_free_slot == i_bwr.slot));
  a_host_write_to_allocated :
  assert property (@(posedge clk) disable iff (!rst_n)
                   port_grant[P_HWR] |-> allocated[SLOT_BW'(i_hwr.slot)]);
  a_hwr_word_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_hwr_valid |-> i_hwr.word < WORD_W'(SLOT_WORDS));
  a_bwr_word_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_bwr_valid |-> i_bwr.word < WORD_W'(SLOT_WORDS));
  a_hrd_word_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_hrd_valid |-> i_hrd.word < WORD_W'(SLOT_WORDS));
  logic wait_over;
  always_comb begin
    wait_over = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (wait_r[p] > WAIT_W'(NUM_PORTS - 1)) begin
        wait_over = 1'b1;
      end
    end
  end
  a_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !wait_over);
  a_hwr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_hwr_valid && !o_hwr_ready |=> i_hwr_valid && $stable(
      i_hwr
  ));
  a_bwr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_bwr_valid && !o_bwr_ready |=> i_bwr_valid && $stable(
      i_bwr
  ));
  a_hrd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_hrd_valid && !o_hrd_ready |=> i_hrd_valid && $stable(
      i_hrd
  ));

  // No host read of a slot from its free until it is allocated again
  a_host_read_allocated :
  assert property (@(posedge clk) disable iff (!rst_n)
                   port_grant[P_HRD] |->
                   allocated[SLOT_BW'(i_hrd.slot)] &&
                   !(i_free_valid && i_free_slot == i_hrd.slot));

  // Slots below the size only
  a_hwr_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n) i_hwr_valid |-> 32'(i_hwr.slot) < SLOTS);
  a_bwr_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n) i_bwr_valid |-> 32'(i_bwr.slot) < SLOTS);
  a_hrd_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n) i_hrd_valid |-> 32'(i_hrd.slot) < SLOTS);
  a_brd_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n) i_brd_valid |-> 32'(i_brd.slot) < SLOTS);
  a_crd_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n) i_crd_valid |-> 32'(i_crd.slot) < SLOTS);
  a_drd_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n) i_drd_valid |-> 32'(i_drd.slot) < SLOTS);
  a_free_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n) i_free_valid |-> 32'(i_free_slot) < SLOTS);
  if (SLOTS < NUM_SLOTS) begin : g_kept_range
    a_kept_range :
    assert property (@(posedge clk) disable iff (!rst_n) i_kept[NUM_SLOTS-1:SLOTS] == '0);
  end
`endif

endmodule
