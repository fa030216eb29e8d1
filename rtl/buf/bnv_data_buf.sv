// Data buffer manager

module bnv_data_buf
  import bnv_pkg::*;
(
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
    output logic o_idle
);

  localparam int unsigned NUM_PORTS = 6;
  localparam int unsigned NUM_READ_PORTS = 4;
  localparam int unsigned NUM_DATA_BANKS = NUM_SLOTS / 2;
  localparam int unsigned NUM_BANKS = NUM_DATA_BANKS + 1;
  localparam int unsigned BANK_W = $clog2(NUM_BANKS);
  localparam int unsigned BANK_DEPTH = 256;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int unsigned META_BANK = NUM_DATA_BANKS;
  localparam int unsigned FILL_W = $clog2(SLOT_DATA_WORDS + 1);
  localparam int unsigned WAIT_W = 3;

  // Port numbering
  localparam int unsigned P_HWR = 0;
  localparam int unsigned P_BWR = 1;
  localparam int unsigned P_HRD = 2;
  localparam int unsigned P_BRD = 3;
  localparam int unsigned P_CRD = 4;
  localparam int unsigned P_DRD = 5;

  // Port requests
  logic [NUM_PORTS-1:0] port_valid;
  logic [NUM_PORTS-1:0] port_write;
  logic [SLOT_W-1:0] port_slot[NUM_PORTS];
  logic [WORD_W-1:0] port_word[NUM_PORTS];
  logic [DATA_W-1:0] port_wdata[NUM_PORTS];
  logic [BANK_W-1:0] port_bank[NUM_PORTS];
  logic [BANK_ADDR_W-1:0] port_addr[NUM_PORTS];
  logic [NUM_PORTS-1:0] port_grant;
  logic [WAIT_W-1:0] wait_r[NUM_PORTS];

  // Cut-through state
  logic [FILL_W-1:0] fill_r[NUM_SLOTS];
  logic [NUM_SLOTS-1:0] filled_r;
  logic hrd_allowed;

  // Free list
  logic [NUM_SLOTS-1:0] free_r;
  logic [GEN_W-1:0] gen_r[NUM_SLOTS];
  logic offer_valid_r;
  logic [SLOT_W-1:0] offer_slot_r;
  logic [NUM_SLOTS-1:0] candidates;
  logic candidate_found;
  logic [SLOT_W-1:0] candidate_slot;
  logic alloc_fire;

  // Banks
  logic [NUM_BANKS-1:0] bank_en;
  logic [NUM_BANKS-1:0] bank_we;
  logic [BANK_ADDR_W-1:0] bank_addr[NUM_BANKS];
  logic [DATA_W-1:0] bank_wdata[NUM_BANKS];
  logic [DATA_W-1:0] bank_rdata[NUM_BANKS];

  // Read returns
  logic [NUM_READ_PORTS-1:0] read_pend_r;
  logic [BANK_W-1:0] read_bank_r[NUM_READ_PORTS];
  logic [NUM_READ_PORTS-1:0] read_valid_r;
  logic [DATA_W-1:0] read_data_r[NUM_READ_PORTS];
  logic [DATA_W-1:0] read_mux[NUM_READ_PORTS];

  // Gather port requests
  always_comb begin
    port_valid = {i_drd_valid, i_crd_valid, i_brd_valid, i_hrd_valid && hrd_allowed,
                  i_bwr_valid, i_hwr_valid} & {NUM_PORTS{rst_n}};
    port_write = 6'b000011;
    port_slot[P_HWR] = i_hwr.slot;
    port_word[P_HWR] = i_hwr.word;
    port_slot[P_BWR] = i_bwr.slot;
    port_word[P_BWR] = i_bwr.word;
    port_slot[P_HRD] = i_hrd.slot;
    port_word[P_HRD] = i_hrd.word;
    port_slot[P_BRD] = i_brd.slot;
    port_word[P_BRD] = i_brd.word;
    port_slot[P_CRD] = i_crd.slot;
    port_word[P_CRD] = i_crd.word;
    port_slot[P_DRD] = i_drd.slot;
    port_word[P_DRD] = i_drd.word;
    port_wdata[P_HWR] = i_hwr.data;
    port_wdata[P_BWR] = i_bwr.data;
    for (int p = P_HRD; p < NUM_PORTS; p++) begin
      port_wdata[p] = '0;
    end
  end

  // Map slot words to banks
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (port_word[p] >= WORD_W'(META_WORD_BASE)) begin
        port_bank[p] = BANK_W'(META_BANK);
        port_addr[p] = {port_slot[p], port_word[p][0]};
      end else begin
        port_bank[p] = BANK_W'(port_slot[p] >> 1);
        port_addr[p] = {port_slot[p][0], port_word[p][6:0]};
      end
    end
  end

  // Hold host reads until the back end has written the word
  // A stop releases held reads, because the back-end data they wait for is
  // dropped. The DMA sends what it reads then with no byte strobe set.
  always_comb begin
    if (i_ctrl.stop) begin
      hrd_allowed = 1'b1;
    end else if (i_hrd.word >= WORD_W'(META_WORD_BASE)) begin
      hrd_allowed = filled_r[i_hrd.slot];
    end else begin
      hrd_allowed = filled_r[i_hrd.slot] || (FILL_W'(i_hrd.word) < fill_r[i_hrd.slot]);
    end
  end

  // Arbitrate per bank
  // The port that has waited longest wins, then the lower port number. A
  // loser ages every cycle and a winner starts again from zero, so no port
  // waits more than five cycles.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_grant[p] = port_valid[p];
      for (int q = 0; q < NUM_PORTS; q++) begin
        if (q != p && port_valid[q] && port_bank[q] == port_bank[p]) begin
          if ((wait_r[q] > wait_r[p]) || (wait_r[q] == wait_r[p] && q < p)) begin
            port_grant[p] = 1'b0;
          end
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

  // Drive bank inputs
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_en[b] = 1'b0;
      bank_we[b] = 1'b0;
      bank_addr[b] = '0;
      bank_wdata[b] = '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (port_grant[p] && port_bank[p] == BANK_W'(b)) begin
          bank_en[b] = 1'b1;
          bank_we[b] = port_write[p];
          bank_addr[b] = port_addr[p];
          bank_wdata[b] = port_wdata[p];
        end
      end
    end
  end

  // Data and metadata RAMs
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    bnv_ram_sp #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(DATA_W)
    ) u_ram (
        .clk    (clk),
        .i_en   (bank_en[b]),
        .i_we   (bank_we[b]),
        .i_addr (bank_addr[b]),
        .i_wdata(bank_wdata[b]),
        .o_rdata(bank_rdata[b])
    );
  end

  // Return read data two cycles after the grant
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_pend_r  <= '0;
      read_valid_r <= '0;
    end else begin
      read_pend_r  <= port_grant[NUM_PORTS-1:P_HRD];
      read_valid_r <= read_pend_r;
    end
  end

  always_comb begin
    for (int r = 0; r < NUM_READ_PORTS; r++) begin
      read_mux[r] = '0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (read_bank_r[r] == BANK_W'(b)) begin
          read_mux[r] = bank_rdata[b];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int r = 0; r < NUM_READ_PORTS; r++) begin
      read_bank_r[r] <= port_bank[P_HRD+r];
      if (read_pend_r[r]) begin
        read_data_r[r] <= read_mux[r];
      end
    end
  end

  assign o_hrd_rvalid = read_valid_r[0];
  assign o_hrd_rdata  = read_data_r[0];
  assign o_brd_rvalid = read_valid_r[1];
  assign o_brd_rdata  = read_data_r[1];
  assign o_crd_rvalid = read_valid_r[2];
  assign o_crd_rdata  = read_data_r[2];
  assign o_drd_rvalid = read_valid_r[3];
  assign o_drd_rdata  = read_data_r[3];

  // Count back-end writes per slot
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        fill_r[s] <= '0;
      end
      filled_r <= '0;
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (i_free_valid && i_free_slot == SLOT_W'(s)) begin
          fill_r[s]   <= '0;
          filled_r[s] <= 1'b0;
        end else if (port_grant[P_BWR] && i_bwr.slot == SLOT_W'(s)) begin
          if (i_bwr.word < WORD_W'(META_WORD_BASE) && fill_r[s] != FILL_W'(SLOT_DATA_WORDS)) begin
            fill_r[s] <= fill_r[s] + 1'b1;
          end
          if (i_bwr.last) begin
            filled_r[s] <= 1'b1;
          end
        end
      end
    end
  end

  // Pick the next slot to offer, skipping the one on offer
  always_comb begin
    candidates = free_r;
    if (offer_valid_r) begin
      candidates[offer_slot_r] = 1'b0;
    end
    candidate_found = 1'b0;
    candidate_slot  = '0;
    for (int s = NUM_SLOTS - 1; s >= 0; s--) begin
      if (candidates[s]) begin
        candidate_found = 1'b1;
        candidate_slot  = SLOT_W'(s);
      end
    end
  end

  assign alloc_fire = offer_valid_r && i_alloc_ready;

  // Offer and return slots
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_r <= '1;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        gen_r[s] <= '0;
      end
      offer_valid_r <= 1'b0;
      offer_slot_r  <= '0;
    end else begin
      if (!offer_valid_r || alloc_fire) begin
        offer_valid_r <= candidate_found;
        offer_slot_r  <= candidate_slot;
      end
      if (alloc_fire) begin
        free_r[offer_slot_r] <= 1'b0;
      end
      if (i_free_valid) begin
        free_r[i_free_slot] <= 1'b1;
        gen_r[i_free_slot]  <= gen_r[i_free_slot] + 1'b1;
      end
    end
  end

  assign o_alloc_valid = offer_valid_r;
  assign o_alloc.slot = offer_slot_r;
  assign o_alloc.gen = gen_r[offer_slot_r];
  assign o_idle = &free_r;

  logic unused_ctrl;
  assign unused_ctrl = ^{i_ctrl.enable, i_ctrl.clear, i_ctrl.shutdown, i_ctrl.flush, i_ctrl.ready};

`ifndef SYNTHESIS
  a_no_double_free :
  assert property (@(posedge clk) disable iff (!rst_n) i_free_valid |-> !free_r[i_free_slot]);
  a_offer_is_free :
  assert property (@(posedge clk) disable iff (!rst_n) offer_valid_r |-> free_r[offer_slot_r]);
  a_offer_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   offer_valid_r && !i_alloc_ready |=> offer_valid_r && $stable(
      offer_slot_r
  ));
  a_write_to_allocated :
  assert property (@(posedge clk) disable iff (!rst_n)
                   port_grant[P_BWR] |->
                   !free_r[i_bwr.slot] && !(i_free_valid && i_free_slot == i_bwr.slot));
  a_host_write_to_allocated :
  assert property (@(posedge clk) disable iff (!rst_n) port_grant[P_HWR] |-> !free_r[i_hwr.slot]);
  a_hwr_word_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_hwr_valid |-> i_hwr.word < WORD_W'(SLOT_WORDS));
  a_bwr_word_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_bwr_valid |-> i_bwr.word < WORD_W'(SLOT_WORDS));
  a_hrd_word_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_hrd_valid |-> i_hrd.word < WORD_W'(SLOT_WORDS));
  logic bank_clash;
  always_comb begin
    bank_clash = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int q = p + 1; q < NUM_PORTS; q++) begin
        if (port_grant[p] && port_grant[q] && port_bank[p] == port_bank[q]) begin
          bank_clash = 1'b1;
        end
      end
    end
  end
  a_one_grant_per_bank :
  assert property (@(posedge clk) disable iff (!rst_n) !bank_clash);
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
`endif

endmodule
