// BAR0 slave, controller registers and doorbells

module bnv_regs_bar0
  import bnv_pkg::*;
#(
    parameter bit WRR_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // BAR0 AXI4 slave
    input  logic                  i_bar_awvalid,
    output logic                  o_bar_awready,
    input  logic [  BAR_ID_W-1:0] i_bar_awid,
    input  logic [BAR_ADDR_W-1:0] i_bar_awaddr,
    input  logic [           7:0] i_bar_awlen,
    input  logic [           2:0] i_bar_awsize,
    input  logic [           1:0] i_bar_awburst,
    input  logic                  i_bar_wvalid,
    output logic                  o_bar_wready,
    input  logic [BAR_DATA_W-1:0] i_bar_wdata,
    input  logic [BAR_STRB_W-1:0] i_bar_wstrb,
    input  logic                  i_bar_wlast,
    output logic                  o_bar_bvalid,
    input  logic                  i_bar_bready,
    output logic [  BAR_ID_W-1:0] o_bar_bid,
    output logic [           1:0] o_bar_bresp,
    input  logic                  i_bar_arvalid,
    output logic                  o_bar_arready,
    input  logic [  BAR_ID_W-1:0] i_bar_arid,
    input  logic [BAR_ADDR_W-1:0] i_bar_araddr,
    input  logic [           7:0] i_bar_arlen,
    input  logic [           2:0] i_bar_arsize,
    input  logic [           1:0] i_bar_arburst,
    output logic                  o_bar_rvalid,
    input  logic                  i_bar_rready,
    output logic [  BAR_ID_W-1:0] o_bar_rid,
    output logic [BAR_DATA_W-1:0] o_bar_rdata,
    output logic [           1:0] o_bar_rresp,
    output logic                  o_bar_rlast,

    // Doorbells
    output logic o_sqdb_valid,
    input  logic i_sqdb_ready,
    output db_t  o_sqdb,
    output logic o_cqdb_valid,
    input  logic i_cqdb_ready,
    output db_t  o_cqdb,

    // MSI-X table and PBA
    output logic                       o_msix_valid,
    input  logic                       i_msix_ready,
    output msix_acc_t                  o_msix,
    input  logic                       i_msix_rvalid,
    input  logic      [BAR_DATA_W-1:0] i_msix_rdata,

    // Controller configuration
    output logic         o_cc_en,
    output logic         o_ams_wrr,
    output logic         o_en_changed,
    output logic         o_shn_req,
    output logic [ 11:0] o_asqs,
    output logic [ 11:0] o_acqs,
    output logic [63:12] o_asq,
    output logic [63:12] o_acq,

    // Controller status
    input logic       i_rdy,
    input logic       i_stop,
    input logic       i_clear,
    input logic [1:0] i_shst,
    input logic       i_cfs
);

  localparam int unsigned WORD_IDX_W = BAR_ADDR_W - 3;
  localparam int unsigned DB_PAIR_W = 9;
  localparam int unsigned DB_FIFO_DEPTH = 2;
  localparam logic [QID_W-1:0] QID_INVALID = 8'hFF;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] BURST_FIXED = 2'b00;

  // Register words, in 64-bit units
  localparam logic [8:0] WORD_CAP = 9'd0;
  localparam logic [8:0] WORD_VS_INTMS = 9'd1;
  localparam logic [8:0] WORD_INTMC_CC = 9'd2;
  localparam logic [8:0] WORD_CSTS = 9'd3;
  localparam logic [8:0] WORD_AQA = 9'd4;
  localparam logic [8:0] WORD_ASQ = 9'd5;
  localparam logic [8:0] WORD_ACQ = 9'd6;

  // Fixed register values
  localparam logic [63:0] CAP_VALUE = {
    8'h00,  // 63:56
    4'h0,  // MPSMAX
    4'h0,  // MPSMIN
    3'd0,  // 47:45
    8'h01,  // CSS, NVM command set
    1'b0,  // NSSRS
    4'h0,  // DSTRD
    8'h14,  // TO
    5'd0,  // 23:19
    1'b0,  // AMS vendor specific
    WRR_EN,  // AMS weighted round robin with urgent
    1'b1,  // CQR
    16'hFFFF  // MQES
  };
  localparam logic [31:0] VS_VALUE = 32'h0002_0000;
  localparam logic [31:0] CC_WRITABLE = 32'h00FF_FFF1;
  localparam logic [31:0] AQA_WRITABLE = 32'h0FFF_0FFF;
  localparam logic [63:0] QBASE_WRITABLE = 64'hFFFF_FFFF_FFFF_F000;
  localparam logic [2:0] AMS_RR = 3'b000;
  localparam logic [2:0] AMS_WRR = 3'b001;

  // Regions of BAR0
  typedef enum logic [1:0] {
    REGION_CTRL,
    REGION_DB,
    REGION_MSIX
  } region_e;

  typedef enum logic [1:0] {
    WR_IDLE,
    WR_DATA,
    WR_RESP
  } wr_state_e;

  typedef enum logic [1:0] {
    RD_IDLE,
    RD_BEAT,
    RD_MSIX_WAIT,
    RD_DATA
  } rd_state_e;

  // CC fields
  typedef struct packed {
    logic [7:0] reserved;
    logic [3:0] iocqes;
    logic [3:0] iosqes;
    logic [1:0] shn;
    logic [2:0] ams;
    logic [3:0] mps;
    logic [2:0] css;
    logic [2:0] reserved_low;
    logic       en;
  } cc_t;

  wr_state_e                  wr_state_r;
  logic      [  BAR_ID_W-1:0] wr_id_r;
  logic      [BAR_ADDR_W-1:0] wr_addr_r;
  logic      [           7:0] wr_len_r;
  logic      [           7:0] wr_cnt_r;
  logic      [           2:0] wr_size_r;
  logic      [           1:0] wr_burst_r;
  rd_state_e                  rd_state_r;
  logic      [  BAR_ID_W-1:0] rd_id_r;
  logic      [BAR_ADDR_W-1:0] rd_addr_r;
  logic      [           7:0] rd_len_r;
  logic      [           7:0] rd_cnt_r;
  logic      [           2:0] rd_size_r;
  logic      [           1:0] rd_burst_r;
  logic      [BAR_DATA_W-1:0] rdata_r;
  cc_t                        cc_r;
  logic      [          31:0] intms_r;
  logic      [          31:0] aqa_r;
  logic      [          63:0] asq_r;
  logic      [          63:0] acq_r;
  logic                       msix_valid_r;
  msix_acc_t                  msix_r;
  logic                       aw_take;
  logic                       w_take;
  logic                       ar_take;
  region_e                    wr_region;
  region_e                    rd_region;
  logic      [WORD_IDX_W-1:0] wr_word;
  logic      [ DB_PAIR_W-1:0] db_pair;
  logic                       db_in_range;
  logic                       db_accept;
  logic                       db_sq_hit;
  logic                       db_cq_hit;
  logic                       sq_push;
  db_t                        sq_entry;
  logic                       cq_push;
  db_t                        cq_entry;
  logic                       sq_fifo_ready;
  logic                       cq_fifo_ready;
  logic                       sq_fifo_valid;
  logic                       cq_fifo_valid;
  logic                       beat_room;
  logic      [BAR_DATA_W-1:0] byte_mask;
  logic                       reg_wr;
  logic                       cc_wr;
  cc_t                        cc_merged;
  cc_t                        cc_nxt;
  logic      [BAR_DATA_W-1:0] reg_rdata;
  logic      [          31:0] csts;
  logic                       msix_wr_load;
  logic                       msix_rd_load;
  logic                       msix_write_pending;
  logic                       wr_last_beat;
  logic                       rd_last_beat;
  logic      [BAR_ADDR_W-1:0] wr_addr_next;
  logic      [BAR_ADDR_W-1:0] rd_addr_next;

  // Step the beat address, sizes above the bus width clamp to it
  function automatic logic [BAR_ADDR_W-1:0] next_addr(
      input logic [BAR_ADDR_W-1:0] addr, input logic [2:0] size, input logic [1:0] burst);
    logic [BAR_ADDR_W-1:0] step;
    step = (size > 3'd3) ? BAR_ADDR_W'(8) : BAR_ADDR_W'(1) << size;
    if (burst == BURST_FIXED) begin
      return addr;
    end
    return (addr & ~(step - 1'b1)) + step;
  endfunction

  function automatic region_e region_of(input logic [1:0] top_bits);
    if (top_bits[1]) begin
      return REGION_MSIX;
    end
    if (top_bits[0]) begin
      return REGION_DB;
    end
    return REGION_CTRL;
  endfunction

  // Accept addresses and beats
  assign wr_region = region_of(wr_addr_r[13:12]);
  assign rd_region = region_of(rd_addr_r[13:12]);
  assign wr_word = wr_addr_r[BAR_ADDR_W-1:3];
  assign wr_last_beat = (wr_cnt_r == wr_len_r);
  assign rd_last_beat = (rd_cnt_r == rd_len_r);
  assign wr_addr_next = next_addr(wr_addr_r, wr_size_r, wr_burst_r);
  assign rd_addr_next = next_addr(rd_addr_r, rd_size_r, rd_burst_r);

  always_comb begin
    unique case (wr_region)
      REGION_DB:   beat_room = sq_fifo_ready && cq_fifo_ready;
      REGION_MSIX: beat_room = !msix_valid_r;
      default:     beat_room = 1'b1;
    endcase
  end

  assign o_bar_awready = rst_n && (wr_state_r == WR_IDLE);
  assign o_bar_wready = rst_n && (wr_state_r == WR_DATA) && beat_room;
  assign o_bar_arready = rst_n && (rd_state_r == RD_IDLE);
  assign aw_take = i_bar_awvalid && o_bar_awready;
  assign w_take = i_bar_wvalid && o_bar_wready;
  assign ar_take = i_bar_arvalid && o_bar_arready;

  // Sequence write bursts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_state_r <= WR_IDLE;
      wr_id_r    <= '0;
      wr_addr_r  <= '0;
      wr_len_r   <= '0;
      wr_cnt_r   <= '0;
      wr_size_r  <= '0;
      wr_burst_r <= '0;
    end else begin
      unique case (wr_state_r)
        WR_IDLE: begin
          if (aw_take) begin
            wr_id_r    <= i_bar_awid;
            wr_addr_r  <= i_bar_awaddr;
            wr_len_r   <= i_bar_awlen;
            wr_cnt_r   <= '0;
            wr_size_r  <= i_bar_awsize;
            wr_burst_r <= i_bar_awburst;
            wr_state_r <= WR_DATA;
          end
        end
        WR_DATA: begin
          if (w_take) begin
            wr_addr_r <= wr_addr_next;
            wr_cnt_r  <= wr_cnt_r + 1'b1;
            if (wr_last_beat) begin
              wr_state_r <= WR_RESP;
            end
          end
        end
        WR_RESP: begin
          if (o_bar_bvalid && i_bar_bready) begin
            wr_state_r <= WR_IDLE;
          end
        end
        default: begin
          wr_state_r <= WR_IDLE;
        end
      endcase
    end
  end

  // The response waits until an MSI-X write has left, so that a read issued
  // after the response cannot overtake it.
  assign msix_write_pending = msix_valid_r && msix_r.write;
  assign o_bar_bvalid = rst_n && (wr_state_r == WR_RESP) && !msix_write_pending;
  assign o_bar_bid = wr_id_r;
  assign o_bar_bresp = RESP_OKAY;

  // Decode doorbells, SQ tail in the low dword and CQ head in the high one
  assign db_pair = wr_addr_r[3+:DB_PAIR_W];
  assign db_in_range = (db_pair < DB_PAIR_W'(NUM_QUEUES));
  // Discard doorbells while the controller is not ready or a disable is under way. EN is
  // checked as well, because stop rises a cycle after the CC write that clears it.
  assign db_accept = i_rdy && cc_r.en && !i_stop;
  assign db_sq_hit = |i_bar_wstrb[3:0];
  assign db_cq_hit = |i_bar_wstrb[7:4];

  // An invalid doorbell leaves as queue 0xFF on its own stream, which the
  // arbiter or the completion engine reports as an invalid-doorbell event.
  always_comb begin
    sq_push        = w_take && (wr_region == REGION_DB) && db_sq_hit && db_accept;
    cq_push        = w_take && (wr_region == REGION_DB) && db_cq_hit && db_accept;
    sq_entry.qid   = db_in_range ? QID_W'(db_pair) : QID_INVALID;
    sq_entry.value = db_in_range ? i_bar_wdata[QPTR_W-1:0] : '0;
    cq_entry.qid   = db_in_range ? QID_W'(db_pair) : QID_INVALID;
    cq_entry.value = db_in_range ? i_bar_wdata[32+:QPTR_W] : '0;
  end

  // Doorbell queues need no occupancy count
  /* verilator lint_off PINCONNECTEMPTY */
  bnv_fifo #(
      .WIDTH($bits(db_t)),
      .DEPTH(DB_FIFO_DEPTH)
  ) u_sqdb_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_clear(i_clear),
      .i_valid(sq_push),
      .o_ready(sq_fifo_ready),
      .i_data (sq_entry),
      .o_valid(sq_fifo_valid),
      .i_ready(i_sqdb_ready && rst_n),
      .o_data (o_sqdb),
      .o_count()
  );

  bnv_fifo #(
      .WIDTH($bits(db_t)),
      .DEPTH(DB_FIFO_DEPTH)
  ) u_cqdb_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_clear(i_clear),
      .i_valid(cq_push),
      .o_ready(cq_fifo_ready),
      .i_data (cq_entry),
      .o_valid(cq_fifo_valid),
      .i_ready(i_cqdb_ready && rst_n),
      .o_data (o_cqdb),
      .o_count()
  );

  /* verilator lint_on PINCONNECTEMPTY */

  assign o_sqdb_valid = sq_fifo_valid && rst_n;
  assign o_cqdb_valid = cq_fifo_valid && rst_n;

  // Expand byte strobes
  for (genvar b = 0; b < BAR_STRB_W; b++) begin : g_byte_mask
    assign byte_mask[8*b+:8] = {8{i_bar_wstrb[b]}};
  end

  // Merge a CC write, AMS is fixed while enabled and WRR only when built
  assign reg_wr = w_take && (wr_region == REGION_CTRL);
  assign cc_wr = reg_wr && (wr_word == WORD_IDX_W'(WORD_INTMC_CC)) && (|i_bar_wstrb[7:4]);
  assign cc_merged = cc_t'(((cc_r & ~byte_mask[63:32]) | (i_bar_wdata[63:32] & byte_mask[63:32]))
                           & CC_WRITABLE);

  always_comb begin
    cc_nxt = cc_merged;
    if (cc_r.en) begin
      cc_nxt.css = cc_r.css;
      cc_nxt.mps = cc_r.mps;
      cc_nxt.ams = cc_r.ams;
    end else if (!(WRR_EN && (cc_merged.ams == AMS_WRR))) begin
      cc_nxt.ams = AMS_RR;
    end
  end

  // Update controller registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cc_r    <= '0;
      intms_r <= '0;
      aqa_r   <= '0;
      asq_r   <= '0;
      acq_r   <= '0;
    end else if (reg_wr) begin
      unique case (wr_word)
        WORD_IDX_W'(WORD_VS_INTMS): begin
          intms_r <= intms_r | (i_bar_wdata[63:32] & byte_mask[63:32]);
        end
        WORD_IDX_W'(WORD_INTMC_CC): begin
          intms_r <= intms_r & ~(i_bar_wdata[31:0] & byte_mask[31:0]);
          cc_r    <= cc_nxt;
        end
        WORD_IDX_W'(WORD_AQA): begin
          aqa_r <= ((aqa_r & ~byte_mask[63:32]) | (i_bar_wdata[63:32] & byte_mask[63:32]))
                   & AQA_WRITABLE;
        end
        WORD_IDX_W'(WORD_ASQ): begin
          asq_r <= ((asq_r & ~byte_mask) | (i_bar_wdata & byte_mask)) & QBASE_WRITABLE;
        end
        WORD_IDX_W'(WORD_ACQ): begin
          acq_r <= ((acq_r & ~byte_mask) | (i_bar_wdata & byte_mask)) & QBASE_WRITABLE;
        end
        default: begin
        end
      endcase
    end
  end

  assign o_cc_en = cc_r.en;
  assign o_ams_wrr = WRR_EN && (cc_r.ams == AMS_WRR);
  assign o_en_changed = cc_wr && (cc_nxt.en != cc_r.en);
  assign o_shn_req = cc_wr && cc_nxt.en && (cc_nxt.shn != 2'b00) &&
                     !(cc_r.en && (cc_r.shn != 2'b00));
  assign o_asqs = aqa_r[11:0];
  assign o_acqs = aqa_r[27:16];
  assign o_asq = asq_r[63:12];
  assign o_acq = acq_r[63:12];

  // Select register read data
  assign csts = {28'd0, i_shst, i_cfs, i_rdy};

  always_comb begin
    reg_rdata = '0;
    if (rd_region == REGION_CTRL) begin
      unique case (rd_addr_r[BAR_ADDR_W-1:3])
        WORD_IDX_W'(WORD_CAP):      reg_rdata = CAP_VALUE;
        WORD_IDX_W'(WORD_VS_INTMS): reg_rdata = {intms_r, VS_VALUE};
        WORD_IDX_W'(WORD_INTMC_CC): reg_rdata = {cc_r, intms_r};
        WORD_IDX_W'(WORD_CSTS):     reg_rdata = {csts, 32'd0};
        WORD_IDX_W'(WORD_AQA):      reg_rdata = {aqa_r, 32'd0};
        WORD_IDX_W'(WORD_ASQ):      reg_rdata = asq_r;
        WORD_IDX_W'(WORD_ACQ):      reg_rdata = acq_r;
        default:                    reg_rdata = '0;
      endcase
    end
  end

  // Sequence read bursts
  assign msix_wr_load = w_take && (wr_region == REGION_MSIX);
  assign msix_rd_load = (rd_state_r == RD_BEAT) && (rd_region == REGION_MSIX) &&
                        !msix_valid_r && !msix_wr_load;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_state_r <= RD_IDLE;
      rd_id_r    <= '0;
      rd_addr_r  <= '0;
      rd_len_r   <= '0;
      rd_cnt_r   <= '0;
      rd_size_r  <= '0;
      rd_burst_r <= '0;
      rdata_r    <= '0;
    end else begin
      unique case (rd_state_r)
        RD_IDLE: begin
          if (ar_take) begin
            rd_id_r    <= i_bar_arid;
            rd_addr_r  <= i_bar_araddr;
            rd_len_r   <= i_bar_arlen;
            rd_cnt_r   <= '0;
            rd_size_r  <= i_bar_arsize;
            rd_burst_r <= i_bar_arburst;
            rd_state_r <= RD_BEAT;
          end
        end
        RD_BEAT: begin
          if (rd_region != REGION_MSIX) begin
            rdata_r    <= reg_rdata;
            rd_state_r <= RD_DATA;
          end else if (msix_rd_load) begin
            rd_state_r <= RD_MSIX_WAIT;
          end
        end
        RD_MSIX_WAIT: begin
          if (i_msix_rvalid) begin
            rdata_r    <= i_msix_rdata;
            rd_state_r <= RD_DATA;
          end
        end
        RD_DATA: begin
          if (i_bar_rready) begin
            rd_addr_r <= rd_addr_next;
            rd_cnt_r  <= rd_cnt_r + 1'b1;
            if (rd_last_beat) begin
              rd_state_r <= RD_IDLE;
            end else begin
              rd_state_r <= RD_BEAT;
            end
          end
        end
        default: begin
          rd_state_r <= RD_IDLE;
        end
      endcase
    end
  end

  assign o_bar_rvalid = rst_n && (rd_state_r == RD_DATA);
  assign o_bar_rid = rd_id_r;
  assign o_bar_rdata = rdata_r;
  assign o_bar_rresp = RESP_OKAY;
  assign o_bar_rlast = rd_last_beat;

  // Hold one MSI-X access, shared by both bursts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      msix_valid_r <= 1'b0;
      msix_r       <= '0;
    end else begin
      if (msix_valid_r && i_msix_ready) begin
        msix_valid_r <= 1'b0;
      end
      if (msix_wr_load) begin
        msix_valid_r <= 1'b1;
        msix_r.write <= 1'b1;
        msix_r.addr  <= {wr_addr_r[12:3], 3'b000};
        msix_r.wdata <= i_bar_wdata;
        msix_r.wstrb <= i_bar_wstrb;
      end else if (msix_rd_load) begin
        msix_valid_r <= 1'b1;
        msix_r.write <= 1'b0;
        msix_r.addr  <= {rd_addr_r[12:3], 3'b000};
        msix_r.wdata <= '0;
        msix_r.wstrb <= '0;
      end
    end
  end

  assign o_msix_valid = msix_valid_r && rst_n;
  assign o_msix = msix_r;

`ifndef SYNTHESIS
  a_wlast_matches_len :
  assert property (@(posedge clk) disable iff (!rst_n) w_take |-> (i_bar_wlast == wr_last_beat));
  a_bvalid_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   o_bar_bvalid && !i_bar_bready |=> o_bar_bvalid && $stable(
      o_bar_bid
  ));
  a_rvalid_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   o_bar_rvalid && !i_bar_rready |=> o_bar_rvalid && $stable(
      o_bar_rdata
  ));
  a_msix_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   o_msix_valid && !i_msix_ready |=> o_msix_valid && $stable(
      o_msix
  ));
  a_msix_rdata_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_msix_rvalid |-> (rd_state_r == RD_MSIX_WAIT));
  a_sqdb_hold :
  assert property (@(posedge clk) disable iff (!rst_n || i_clear)
                   o_sqdb_valid && !i_sqdb_ready |=> o_sqdb_valid && $stable(
      o_sqdb
  ));
  a_cqdb_hold :
  assert property (@(posedge clk) disable iff (!rst_n || i_clear)
                   o_cqdb_valid && !i_cqdb_ready |=> o_cqdb_valid && $stable(
      o_cqdb
  ));
  a_sqdb_push_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) sq_push |-> sq_fifo_ready);
  a_cqdb_push_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) cq_push |-> cq_fifo_ready);
  a_sqdb_qid_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   o_sqdb_valid |-> (32'(o_sqdb.qid) < NUM_QUEUES) || (o_sqdb.qid == QID_INVALID));
  a_cqdb_qid_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   o_cqdb_valid |-> (32'(o_cqdb.qid) < NUM_QUEUES) || (o_cqdb.qid == QID_INVALID));
  a_ams_held_while_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) cc_r.en |=> $stable(cc_r.ams));
`endif

endmodule
