// CQ state, reservations and head doorbells

module bnv_cq_state
  import bnv_pkg::*;
#(
    parameter  int unsigned QUEUES = NUM_QUEUES,
    localparam int unsigned Q_W    = (QUEUES > 1) ? $clog2(QUEUES) : 1,
    localparam int unsigned BASE_W = HOST_ADDR_W - 12
) (
    input logic clk,
    input logic rst_n,
    input logic i_clear,

    // Configuration bus
    input logic i_cfg_wr_valid,
    input cfg_wr_t i_cfg_wr,
    input logic i_cfg_rd_valid,
    input logic [CFG_ADDR_W-1:0] i_cfg_rd_addr,
    output logic o_cfg_rd_valid,
    output logic [CFG_DATA_W-1:0] o_cfg_rd_data,

    // Head doorbells
    input  logic i_cqdb_valid,
    output logic o_cqdb_ready,
    input  db_t  i_cqdb,
    input  logic i_db_discard,
    output logic o_inv_cq_db,

    // Reservations
    input logic i_cqres_valid,
    output logic o_cqres_ready,
    input cq_res_t i_cqres,
    output logic o_cqres_rsp_valid,
    output logic [FETCH_CNT_W-1:0] o_cqres_rsp_grant,

    // SQ to CQ map, read as a completion is taken and used the cycle after
    input logic i_map_re,
    input logic [Q_W-1:0] i_map_raddr,
    input logic [QID_W-1:0] i_map_sqid,
    output logic [QID_W-1:0] o_map_cqid,

    // CQ word lookup, issued as an entry moves into the state stage
    output logic o_look_stall,
    input logic i_look_valid,
    input logic [QID_W-1:0] i_look_cqid,

    // State of the entry in the state stage
    input logic [QID_W-1:0] i_cur_cqid,
    output logic o_cur_enable,
    output logic [QPTR_W-1:0] o_cur_tail,
    output logic o_cur_phase,
    output logic [VEC_W-1:0] o_cur_iv,
    output logic o_cur_ien,
    output logic [BASE_W-1:0] o_cur_base,
    input logic i_adv_valid,
    output logic o_adv_stall,

    output logic o_idle
);

  localparam int unsigned NQ = QUEUES;
  localparam int unsigned LO_W = 20;
  localparam int unsigned DIFF_W = QPTR_W + 1;

  typedef enum logic [2:0] {
    DB_IDLE,
    DB_READ,
    DB_CHECK,
    DB_WRAP,
    DB_APPLY
  } db_state_e;

  typedef enum logic [1:0] {
    RD_IDLE,
    RD_ZERO,
    RD_RAM,
    RD_DATA
  } rd_state_e;

  typedef struct packed {
    logic [QPTR_W-1:0] head;
    logic [QPTR_W-1:0] avail;
  } ptr_word_t;

  typedef struct packed {
    logic [BASE_W-1:0] base;
    logic [QPTR_W-1:0] size;
    logic [VEC_W-1:0]  iv;
    logic              ien;
    logic [QPTR_W-1:0] tail;
    logic              phase;
  } cq_word_t;

  typedef struct packed {
    logic [QPTR_W-1:0] size;
    logic [QPTR_W-1:0] tail;
  } view_word_t;

  // Per-CQ flags kept in flops
  // A CQ whose attributes were never written reads SIZE, IV and IEN as 0,
  // and one whose tail was never advanced since it was enabled or cleared
  // reads tail 0 and phase 1, so reset, clear and enable write no RAM.
  logic [NQ-1:0] enable_r;
  logic [NQ-1:0] attr_set_r;
  logic [NQ-1:0] tail_set_r;
  logic [NQ-1:0] map_set_r;

  // Head and free count live in RAM. A newly enabled CQ reads as head 0 and
  // a free count of its size until its first write.
  logic [NQ-1:0] fresh_r;

  // Decode configuration writes
  logic cfg_cq_hit;
  logic cfg_sq_hit;
  logic [QID_W-1:0] cfg_entry;
  logic [Q_W-1:0] cfg_index;
  logic [Q_W-1:0] cur_index;

  assign cfg_entry = i_cfg_wr.addr[11:4];
  assign cfg_index = Q_W'(cfg_entry);
  assign cur_index = Q_W'(i_cur_cqid);
  assign cfg_cq_hit = i_cfg_wr_valid && (i_cfg_wr.addr[15:12] == FW_CQT_BASE[15:12]) &&
      (32'(cfg_entry) < NQ);
  assign cfg_sq_hit = i_cfg_wr_valid && (i_cfg_wr.addr[15:12] == FW_SQT_BASE[15:12]) &&
      (32'(cfg_entry) < NQ) && (i_cfg_wr.addr[3:2] == 2'd2);

  // Register CQ table writes, read the word, then merge and write it back
  logic cw1_valid_r;
  logic [Q_W-1:0] cw1_entry_r;
  logic [1:0] cw1_word_r;
  logic [CFG_DATA_W-1:0] cw1_data_r;
  logic cw2_valid_r;
  logic [Q_W-1:0] cw2_entry_r;
  logic [1:0] cw2_word_r;
  logic [CFG_DATA_W-1:0] cw2_data_r;
  logic cw1_read;
  logic cw2_write;
  logic cw2_ctrl;
  logic enable_set;
  logic enable_clr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cw1_valid_r <= 1'b0;
      cw1_entry_r <= '0;
      cw1_word_r  <= '0;
      cw1_data_r  <= '0;
      cw2_valid_r <= 1'b0;
      cw2_entry_r <= '0;
      cw2_word_r  <= '0;
      cw2_data_r  <= '0;
    end else begin
      cw1_valid_r <= cfg_cq_hit;
      cw1_entry_r <= cfg_index;
      cw1_word_r  <= i_cfg_wr.addr[3:2];
      cw1_data_r  <= i_cfg_wr.data;
      cw2_valid_r <= cw1_valid_r;
      cw2_entry_r <= cw1_entry_r;
      cw2_word_r  <= cw1_word_r;
      cw2_data_r  <= cw1_data_r;
    end
  end

  assign cw1_read   = cw1_valid_r && (cw1_word_r != 2'd3);
  assign cw2_write  = cw2_valid_r && (cw2_word_r != 2'd3);
  assign cw2_ctrl   = cw2_valid_r && (cw2_word_r == 2'd3);
  assign enable_set = cw2_ctrl && cw2_data_r[0] && !enable_r[cw2_entry_r];
  assign enable_clr = cw2_ctrl && !cw2_data_r[0];

  // Keep the SQ to CQ map in RAM
  logic map_fresh_r;
  logic map_last_we_r;
  logic [Q_W-1:0] map_last_waddr_r;
  logic [QID_W-1:0] map_last_wdata_r;
  logic [QID_W-1:0] map_rdata;
  logic [QID_W-1:0] map_hold_r;
  logic [QID_W-1:0] map_stored;
  logic [Q_W-1:0] map_index;

  assign map_index = Q_W'(i_map_sqid);

  bnv_ram_1r1w #(
      .DEPTH(NQ),
      .WIDTH(QID_W)
  ) u_map (
      .clk    (clk),
      .i_we   (cfg_sq_hit),
      .i_waddr(cfg_index),
      .i_wdata(i_cfg_wr.data[23:16]),
      .i_re   (i_map_re),
      .i_raddr(i_map_raddr),
      .o_rdata(map_rdata)
  );

  // Take the map entry, kept current by later writes
  always_comb begin
    if (!map_fresh_r) begin
      map_stored = map_hold_r;
    end else if (map_last_we_r && (map_last_waddr_r == map_index)) begin
      map_stored = map_last_wdata_r;
    end else begin
      map_stored = map_rdata;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      map_fresh_r <= 1'b0;
      map_last_we_r <= 1'b0;
      map_last_waddr_r <= '0;
      map_last_wdata_r <= '0;
      map_hold_r <= '0;
    end else begin
      map_fresh_r <= i_map_re;
      map_last_we_r <= cfg_sq_hit;
      map_last_waddr_r <= cfg_index;
      map_last_wdata_r <= i_cfg_wr.data[23:16];
      map_hold_r <= (cfg_sq_hit && (cfg_index == map_index)) ? i_cfg_wr.data[23:16] : map_stored;
    end
  end

  // A cleared entry maps to CQ 0
  always_comb begin
    if (32'(i_map_sqid) >= NQ) begin
      o_map_cqid = '1;
    end else if (!map_set_r[map_index]) begin
      o_map_cqid = '0;
    end else begin
      o_map_cqid = map_stored;
    end
  end

  // Keep the CQ words in RAM
  // Table writes read the port first, then configuration reads, then the
  // CQE lookup. Table write-backs take the write port before tail advances.
  rd_state_e rd_state_r;
  logic [CFG_ADDR_W-1:0] rd_addr_r;
  logic [Q_W-1:0] rd_entry;
  logic rd_read;
  logic look_ok;
  logic cq_re;
  logic [Q_W-1:0] cq_raddr;
  cq_word_t cq_rdata;
  logic cq_we;
  logic [Q_W-1:0] cq_waddr;
  cq_word_t cq_wdata;
  cq_word_t cw_merged;
  cq_word_t adv_word;
  logic adv_en;
  logic cq_last_we_r;
  logic [Q_W-1:0] cq_last_waddr_r;
  cq_word_t cq_last_wdata_r;

  assign rd_entry = Q_W'(rd_addr_r[11:4]);
  assign rd_read = (rd_state_r == RD_RAM) && !cw1_read;
  assign o_look_stall = cw1_read || (rd_state_r == RD_RAM);
  assign look_ok = (32'(i_look_cqid) < NQ);
  assign cq_re = cw1_read || rd_read || i_look_valid;

  always_comb begin
    if (cw1_read) begin
      cq_raddr = cw1_entry_r;
    end else if (rd_read) begin
      cq_raddr = rd_entry;
    end else begin
      cq_raddr = look_ok ? Q_W'(i_look_cqid) : '0;
    end
  end

  assign o_adv_stall = cw2_write;
  assign cq_we = cw2_write || adv_en;
  assign cq_waddr = cw2_write ? cw2_entry_r : cur_index;
  assign cq_wdata = cw2_write ? cw_merged : adv_word;

  bnv_ram_1r1w #(
      .DEPTH(NQ),
      .WIDTH($bits(cq_word_t))
  ) u_cq (
      .clk    (clk),
      .i_we   (cq_we),
      .i_waddr(cq_waddr),
      .i_wdata(cq_wdata),
      .i_re   (cq_re),
      .i_raddr(cq_raddr),
      .o_rdata(cq_rdata)
  );

  // Remember the last write, which a read in the same cycle does not see
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cq_last_we_r <= 1'b0;
      cq_last_waddr_r <= '0;
      cq_last_wdata_r <= '0;
    end else begin
      cq_last_we_r <= cq_we;
      cq_last_waddr_r <= cq_waddr;
      cq_last_wdata_r <= cq_wdata;
    end
  end

  // Merge a table write into its word
  cq_word_t cw_stored;

  assign cw_stored = (cq_last_we_r && (cq_last_waddr_r == cw2_entry_r)) ?
      cq_last_wdata_r : cq_rdata;

  always_comb begin
    cw_merged = cw_stored;
    unique case (cw2_word_r)
      2'd0: cw_merged.base[LO_W-1:0] = cw2_data_r[31:12];
      2'd1: cw_merged.base[BASE_W-1:LO_W] = cw2_data_r;
      default: begin
        cw_merged.size = cw2_data_r[15:0];
        cw_merged.iv   = cw2_data_r[23:16];
        cw_merged.ien  = cw2_data_r[24];
      end
    endcase
  end

  // Take the word of the current entry, kept current by later writes
  logic look_fresh_r;
  cq_word_t cur_hold_r;
  cq_word_t cur_stored;
  cq_word_t cur_word;
  logic cur_ok;

  always_comb begin
    if (!look_fresh_r) begin
      cur_stored = cur_hold_r;
    end else if (cq_last_we_r && (cq_last_waddr_r == cur_index)) begin
      cur_stored = cq_last_wdata_r;
    end else begin
      cur_stored = cq_rdata;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      look_fresh_r <= 1'b0;
      cur_hold_r   <= '0;
    end else begin
      look_fresh_r <= i_look_valid;
      cur_hold_r   <= (cq_we && (cq_waddr == cur_index)) ? cq_wdata : cur_stored;
    end
  end

  assign cur_ok = (32'(i_cur_cqid) < NQ);

  always_comb begin
    cur_word = cur_stored;
    if (!cur_ok || !attr_set_r[cur_index]) begin
      cur_word.size = '0;
      cur_word.iv   = '0;
      cur_word.ien  = 1'b0;
    end
    if (!cur_ok || !tail_set_r[cur_index]) begin
      cur_word.tail  = '0;
      cur_word.phase = 1'b1;
    end
  end

  assign o_cur_enable = cur_ok && enable_r[cur_index];
  assign o_cur_tail = cur_word.tail;
  assign o_cur_phase = cur_word.phase;
  assign o_cur_iv = cur_word.iv;
  assign o_cur_ien = cur_word.ien;
  assign o_cur_base = cur_word.base;

  // Advance the tail
  logic adv_wrap;

  assign adv_en   = i_adv_valid && o_cur_enable;
  assign adv_wrap = (cur_word.tail == cur_word.size);

  always_comb begin
    adv_word = cur_word;
    adv_word.tail = adv_wrap ? '0 : cur_word.tail + 1'b1;
    adv_word.phase = adv_wrap ? !cur_word.phase : cur_word.phase;
  end

  // Copy SIZE and the tail for the doorbell and reservation port
  view_word_t view_wdata;
  view_word_t view_rdata;
  view_word_t view_last;

  assign view_wdata = '{size: cq_wdata.size, tail: cq_wdata.tail};
  assign view_last  = '{size: cq_last_wdata_r.size, tail: cq_last_wdata_r.tail};

  // Read and write the head and free count, one reservation or doorbell at a time
  db_state_e db_state_r;
  logic [Q_W-1:0] db_qid_r;
  logic res_take;
  logic ptr_re;
  logic [Q_W-1:0] ptr_raddr;
  ptr_word_t ptr_rdata;
  logic ptr_we;
  logic [Q_W-1:0] ptr_waddr;
  ptr_word_t ptr_wdata;
  logic last_we_r;
  logic [Q_W-1:0] last_waddr_r;
  ptr_word_t last_wdata_r;

  assign ptr_re = (db_state_r == DB_READ) || res_take;
  assign ptr_raddr = (db_state_r == DB_READ) ? db_qid_r :
      (32'(i_cqres.cqid) < NQ) ? Q_W'(i_cqres.cqid) : '0;

  bnv_ram_1r1w #(
      .DEPTH(NQ),
      .WIDTH($bits(ptr_word_t))
  ) u_ptr (
      .clk    (clk),
      .i_we   (ptr_we),
      .i_waddr(ptr_waddr),
      .i_wdata(ptr_wdata),
      .i_re   (ptr_re),
      .i_raddr(ptr_raddr),
      .o_rdata(ptr_rdata)
  );

  bnv_ram_1r1w #(
      .DEPTH(NQ),
      .WIDTH($bits(view_word_t))
  ) u_view (
      .clk    (clk),
      .i_we   (cq_we),
      .i_waddr(cq_waddr),
      .i_wdata(view_wdata),
      .i_re   (ptr_re),
      .i_raddr(ptr_raddr),
      .o_rdata(view_rdata)
  );

  // Remember the last write, which a read in the same cycle does not see
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_we_r <= 1'b0;
      last_waddr_r <= '0;
      last_wdata_r <= '0;
    end else begin
      last_we_r <= ptr_we;
      last_waddr_r <= ptr_waddr;
      last_wdata_r <= ptr_wdata;
    end
  end

  // Take the words of a doorbell, kept current by later writes
  logic db_fresh_r;
  ptr_word_t db_hold_r;
  ptr_word_t db_stored;
  ptr_word_t db_word;
  view_word_t db_view_hold_r;
  view_word_t db_view_stored;
  logic [QPTR_W-1:0] db_size;
  logic [QPTR_W-1:0] db_tail;

  always_comb begin
    if (!db_fresh_r) begin
      db_stored = db_hold_r;
      db_view_stored = db_view_hold_r;
    end else begin
      db_stored = (last_we_r && (last_waddr_r == db_qid_r)) ? last_wdata_r : ptr_rdata;
      db_view_stored = (cq_last_we_r && (cq_last_waddr_r == db_qid_r)) ? view_last : view_rdata;
    end
    db_size = attr_set_r[db_qid_r] ? db_view_stored.size : '0;
    db_tail = tail_set_r[db_qid_r] ? db_view_stored.tail : '0;
    db_word = db_stored;
    if (fresh_r[db_qid_r]) begin
      db_word.head  = '0;
      db_word.avail = db_size;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      db_fresh_r <= 1'b0;
      db_hold_r <= '0;
      db_view_hold_r <= '0;
    end else begin
      db_fresh_r <= (db_state_r == DB_READ);
      db_hold_r <= (ptr_we && (ptr_waddr == db_qid_r)) ? ptr_wdata : db_stored;
      db_view_hold_r <= (cq_we && (cq_waddr == db_qid_r)) ? view_wdata : db_view_stored;
    end
  end

  // Check a head doorbell
  logic [QPTR_W-1:0] db_value_r;
  logic db_bad_r;
  logic [QPTR_W-1:0] db_size_r;
  logic [DIFF_W-1:0] db_dhead_r;
  logic [DIFF_W-1:0] db_dtail_r;
  logic [QPTR_W-1:0] db_freed_r;
  logic [QPTR_W-1:0] db_used_r;
  logic db_bad_in_r;
  logic db_q_in_ok;
  logic db_apply;
  logic db_write;

  assign o_cqdb_ready = rst_n && (db_state_r == DB_IDLE);
  assign db_q_in_ok = (32'(i_cqdb.qid) < NQ);
  assign db_apply = (db_state_r == DB_APPLY);
  assign db_write = db_apply && !db_bad_r && (db_freed_r <= db_used_r);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      db_state_r <= DB_IDLE;
      db_qid_r <= '0;
      db_bad_in_r <= 1'b0;
      db_value_r <= '0;
      db_bad_r <= 1'b0;
      db_size_r <= '0;
      db_dhead_r <= '0;
      db_dtail_r <= '0;
      db_freed_r <= '0;
      db_used_r <= '0;
      o_inv_cq_db <= 1'b0;
    end else begin
      o_inv_cq_db <= 1'b0;
      unique case (db_state_r)
        // Doorbells that arrive while the controller is not ready or stopping are dropped
        DB_IDLE: begin
          if (i_cqdb_valid && !i_db_discard) begin
            db_qid_r <= db_q_in_ok ? Q_W'(i_cqdb.qid) : '0;
            db_bad_in_r <= !db_q_in_ok;
            db_value_r <= i_cqdb.value;
            db_state_r <= DB_READ;
          end
        end

        // Read the pointer word while reservations wait
        DB_READ: db_state_r <= i_clear ? DB_IDLE : DB_CHECK;

        // Compare against the size and take distances from the head
        DB_CHECK: begin
          db_bad_r   <= db_bad_in_r || !enable_r[db_qid_r] || (db_value_r > db_size);
          db_size_r  <= db_size;
          db_dhead_r <= {1'b0, db_value_r} - {1'b0, db_word.head};
          db_dtail_r <= {1'b0, db_tail} - {1'b0, db_word.head};
          db_state_r <= i_clear ? DB_IDLE : DB_WRAP;
        end

        // Wrap both distances into the queue
        DB_WRAP: begin
          db_freed_r <= db_dhead_r[DIFF_W-1] ?
              db_dhead_r[QPTR_W-1:0] + db_size_r + 1'b1 : db_dhead_r[QPTR_W-1:0];
          db_used_r <= db_dtail_r[DIFF_W-1] ?
              db_dtail_r[QPTR_W-1:0] + db_size_r + 1'b1 : db_dtail_r[QPTR_W-1:0];
          db_state_r <= i_clear ? DB_IDLE : DB_APPLY;
        end

        // A head that would pass the tail is as invalid as one past the size
        DB_APPLY: begin
          o_inv_cq_db <= !db_write && !i_clear;
          db_state_r  <= DB_IDLE;
        end

        default: db_state_r <= DB_IDLE;
      endcase
    end
  end

  // Take the words of a reservation, kept current by later writes
  logic res_valid_r;
  logic [QID_W-1:0] res_cqid_r;
  logic [Q_W-1:0] res_index;
  logic [FETCH_CNT_W-1:0] res_count_r;
  logic res_fresh_r;
  ptr_word_t res_hold_r;
  ptr_word_t res_stored;
  ptr_word_t res_word;
  view_word_t res_view_hold_r;
  view_word_t res_view_stored;
  logic [QPTR_W-1:0] res_size;
  logic res_go;
  logic res_q_ok;
  logic [QPTR_W-1:0] res_avail;
  logic [FETCH_CNT_W-1:0] res_grant;
  logic res_short;

  // A doorbell read takes the RAM port, so no reservation is taken in that cycle
  assign res_go = res_valid_r && !db_apply;
  assign o_cqres_ready = rst_n && (!res_valid_r || res_go) && (db_state_r != DB_READ);
  assign res_take = i_cqres_valid && o_cqres_ready;
  assign res_q_ok = (32'(res_cqid_r) < NQ);
  assign res_index = Q_W'(res_cqid_r);

  always_comb begin
    if (!res_fresh_r) begin
      res_stored = res_hold_r;
      res_view_stored = res_view_hold_r;
    end else begin
      res_stored = (last_we_r && (last_waddr_r == res_index)) ? last_wdata_r : ptr_rdata;
      res_view_stored = (cq_last_we_r && (cq_last_waddr_r == res_index)) ? view_last : view_rdata;
    end
    res_size = (res_q_ok && attr_set_r[res_index]) ? res_view_stored.size : '0;
    res_word = res_stored;
    if (res_q_ok && fresh_r[res_index]) begin
      res_word.head  = '0;
      res_word.avail = res_size;
    end
  end

  assign res_avail = res_word.avail;
  assign res_short = (res_avail[QPTR_W-1:FETCH_CNT_W] == '0) &&
      (res_avail[FETCH_CNT_W-1:0] < res_count_r);

  always_comb begin
    res_grant = '0;
    if (res_q_ok && enable_r[res_index]) begin
      if (res_short) begin
        res_grant = res_avail[FETCH_CNT_W-1:0];
      end else begin
        res_grant = res_count_r;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      res_valid_r <= 1'b0;
      res_cqid_r <= '0;
      res_count_r <= '0;
      o_cqres_rsp_valid <= 1'b0;
      o_cqres_rsp_grant <= '0;
    end else begin
      if (res_take) begin
        res_valid_r <= 1'b1;
        res_cqid_r  <= i_cqres.cqid;
        res_count_r <= i_cqres.count;
      end else if (res_go) begin
        res_valid_r <= 1'b0;
      end
      o_cqres_rsp_valid <= res_go;
      o_cqres_rsp_grant <= res_go ? res_grant : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      res_fresh_r <= 1'b0;
      res_hold_r <= '0;
      res_view_hold_r <= '0;
    end else begin
      res_fresh_r <= res_take;
      res_hold_r <= (ptr_we && (ptr_waddr == res_index)) ? ptr_wdata : res_stored;
      res_view_hold_r <= (cq_we && (cq_waddr == res_index)) ? view_wdata : res_view_stored;
    end
  end

  // Write back a doorbell or a reservation, which never meet
  logic [QPTR_W-1:0] db_avail;
  logic [QPTR_W-1:0] res_avail_left;
  logic res_write;

  assign db_avail = db_word.avail + db_freed_r;
  assign res_avail_left = res_avail - QPTR_W'(res_grant);
  assign res_write = res_go && res_q_ok && enable_r[res_index];
  assign ptr_we = db_write || res_write;
  assign ptr_waddr = db_write ? db_qid_r : res_index;
  assign ptr_wdata = db_write ?
      '{head: db_value_r, avail: db_avail} :
      '{head: res_word.head, avail: res_avail_left};

  // Update the per-CQ flags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_r <= '0;
      attr_set_r <= '0;
      tail_set_r <= '0;
      map_set_r <= '0;
      fresh_r <= '0;
    end else begin
      for (int q = 0; q < NQ; q++) begin
        if (cw2_write && (cw2_word_r == 2'd2) && (cw2_entry_r == Q_W'(q))) begin
          attr_set_r[q] <= 1'b1;
        end
        if (i_clear) begin
          map_set_r[q] <= 1'b0;
        end else if (cfg_sq_hit && (cfg_index == Q_W'(q))) begin
          map_set_r[q] <= 1'b1;
        end

        if (i_clear) begin
          enable_r[q]   <= 1'b0;
          tail_set_r[q] <= 1'b0;
        end else if (enable_set && (cw2_entry_r == Q_W'(q))) begin
          enable_r[q]   <= 1'b1;
          tail_set_r[q] <= 1'b0;
          fresh_r[q]    <= 1'b1;
        end else begin
          if (enable_clr && (cw2_entry_r == Q_W'(q))) begin
            enable_r[q] <= 1'b0;
          end
          if (adv_en && (cur_index == Q_W'(q))) begin
            tail_set_r[q] <= 1'b1;
          end
          if (ptr_we && (ptr_waddr == Q_W'(q))) begin
            fresh_r[q] <= 1'b0;
          end
        end
      end
    end
  end

  // Answer configuration reads of the CQ table
  logic rd_hit;
  cq_word_t rd_word;

  assign rd_hit = (i_cfg_rd_addr[15:12] == FW_CQT_BASE[15:12]);

  always_comb begin
    rd_word = (cq_last_we_r && (cq_last_waddr_r == rd_entry)) ? cq_last_wdata_r : cq_rdata;
    if (!attr_set_r[rd_entry]) begin
      rd_word.size = '0;
      rd_word.iv   = '0;
      rd_word.ien  = 1'b0;
    end
    if (!tail_set_r[rd_entry]) begin
      rd_word.tail = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_state_r <= RD_IDLE;
      rd_addr_r <= '0;
      o_cfg_rd_valid <= 1'b0;
      o_cfg_rd_data <= '0;
    end else begin
      o_cfg_rd_valid <= 1'b0;
      o_cfg_rd_data  <= '0;
      unique case (rd_state_r)
        RD_IDLE: begin
          if (i_cfg_rd_valid && rd_hit) begin
            rd_addr_r  <= i_cfg_rd_addr;
            rd_state_r <= (32'(i_cfg_rd_addr[11:4]) < NQ) ? RD_RAM : RD_ZERO;
          end
        end
        RD_ZERO: begin
          o_cfg_rd_valid <= 1'b1;
          rd_state_r     <= RD_IDLE;
        end

        // Wait while a table write reads the port
        RD_RAM:  rd_state_r <= rd_read ? RD_DATA : RD_RAM;
        RD_DATA: begin
          o_cfg_rd_valid <= 1'b1;
          unique case (rd_addr_r[3:2])
            2'd0: o_cfg_rd_data <= {rd_word.base[LO_W-1:0], 12'd0};
            2'd1: o_cfg_rd_data <= rd_word.base[BASE_W-1:LO_W];
            2'd2: o_cfg_rd_data <= {7'd0, rd_word.ien, rd_word.iv, rd_word.size};
            default: o_cfg_rd_data <= {rd_word.tail, 15'd0, enable_r[rd_entry]};
          endcase
          rd_state_r <= RD_IDLE;
        end
        default: rd_state_r <= RD_IDLE;
      endcase
    end
  end

  assign o_idle = (db_state_r == DB_IDLE) && !res_valid_r && !o_cqres_rsp_valid;

  logic unused_cfg;
  assign unused_cfg = ^{i_cfg_wr.addr[1:0], rd_addr_r[15:12], rd_addr_r[1:0], rd_word.phase};

`ifndef SYNTHESIS
  // Mirror the CQ fields in flops, updated as the RAM words should be
  logic [QPTR_W-1:0] mirror_head  [NQ];
  logic [QPTR_W-1:0] mirror_avail [NQ];
  logic [QPTR_W-1:0] mirror_size  [NQ];
  logic [QPTR_W-1:0] mirror_tail  [NQ];
  logic [ VEC_W-1:0] mirror_iv    [NQ];
  logic [    NQ-1:0] mirror_ien;
  logic [    NQ-1:0] mirror_phase;
  logic [ QID_W-1:0] mirror_map   [NQ];

  always_ff @(posedge clk) begin
    for (int q = 0; q < NQ; q++) begin
      if (!rst_n || i_clear) begin
        mirror_head[q]  <= '0;
        mirror_avail[q] <= '0;
      end else if (enable_set && (cw2_entry_r == Q_W'(q))) begin
        mirror_head[q]  <= '0;
        mirror_avail[q] <= mirror_size[q];
      end else if (enable_clr && (cw2_entry_r == Q_W'(q))) begin
        mirror_avail[q] <= '0;
      end else if (db_write && (db_qid_r == Q_W'(q))) begin
        mirror_head[q]  <= db_value_r;
        mirror_avail[q] <= mirror_avail[q] + db_freed_r;
      end else if (res_go && (res_index == Q_W'(q))) begin
        mirror_avail[q] <= mirror_avail[q] - QPTR_W'(res_grant);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int q = 0; q < NQ; q++) begin
      if (!rst_n) begin
        mirror_size[q] <= '0;
        mirror_iv[q]   <= '0;
        mirror_ien[q]  <= 1'b0;
      end else if (cw2_write && (cw2_word_r == 2'd2) && (cw2_entry_r == Q_W'(q))) begin
        mirror_size[q] <= cw2_data_r[15:0];
        mirror_iv[q]   <= cw2_data_r[23:16];
        mirror_ien[q]  <= cw2_data_r[24];
      end

      if (!rst_n || i_clear) begin
        mirror_tail[q]  <= '0;
        mirror_phase[q] <= 1'b1;
      end else if (enable_set && (cw2_entry_r == Q_W'(q))) begin
        mirror_tail[q]  <= '0;
        mirror_phase[q] <= 1'b1;
      end else if (adv_en && (cur_index == Q_W'(q))) begin
        mirror_tail[q] <= (mirror_tail[q] == mirror_size[q]) ? '0 : mirror_tail[q] + 1'b1;
        if (mirror_tail[q] == mirror_size[q]) begin
          mirror_phase[q] <= !mirror_phase[q];
        end
      end

      if (!rst_n || i_clear) begin
        mirror_map[q] <= '0;
      end else if (cfg_sq_hit && (cfg_index == Q_W'(q))) begin
        mirror_map[q] <= i_cfg_wr.data[23:16];
      end
    end
  end

  // Rebuild the used and reserved counts
  function automatic int unsigned used_of(input int unsigned tail, input int unsigned head,
                                          input int unsigned size);
    return (tail >= head) ? tail - head : tail + size + 1 - head;
  endfunction

  int unsigned cur_used;
  int unsigned cur_reserved;
  int unsigned res_used;

  assign cur_used = used_of(
      32'(o_cur_tail), 32'(mirror_head[cur_index]), 32'(mirror_size[cur_index])
  );
  assign cur_reserved = 32'(mirror_size[cur_index]) - cur_used - 32'(mirror_avail[cur_index]);
  assign res_used = used_of(
      32'(mirror_tail[res_index]), 32'(res_word.head), 32'(mirror_size[res_index])
  );

  a_cur_word :
  assert property (@(posedge clk) disable iff (!rst_n)
                   adv_en |-> (o_cur_tail == mirror_tail[cur_index]) &&
                   (o_cur_phase == mirror_phase[cur_index]) &&
                   (o_cur_iv == mirror_iv[cur_index]) && (o_cur_ien == mirror_ien[cur_index]) &&
                   (cur_word.size == mirror_size[cur_index]));
  a_map_word :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_look_valid && (32'(i_map_sqid) < NQ) |-> o_map_cqid == mirror_map[map_index]);
  a_db_view :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (db_state_r == DB_CHECK) && !db_bad_in_r |->
                   (db_size == mirror_size[db_qid_r]) && (db_tail == mirror_tail[db_qid_r]));
  a_res_view :
  assert property (@(posedge clk) disable iff (!rst_n)
                   res_write |-> res_size == mirror_size[res_index]);
  a_db_word :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (db_state_r == DB_CHECK) && !db_bad_in_r && enable_r[db_qid_r] |->
                   db_word.head == mirror_head[db_qid_r]);
  a_db_write_word :
  assert property (@(posedge clk) disable iff (!rst_n)
                   db_write |-> (db_word.head == mirror_head[db_qid_r]) &&
                   (db_word.avail == mirror_avail[db_qid_r]));
  a_res_word :
  assert property (@(posedge clk) disable iff (!rst_n)
                   res_write |-> (res_word.head == mirror_head[res_index]) &&
                   (res_word.avail == mirror_avail[res_index]));
  a_cqe_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
                   adv_en |-> (cur_used < 32'(mirror_size[cur_index])) && (cur_reserved != 0) &&
                   (cur_reserved <= 32'(mirror_size[cur_index])));
  a_avail_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
                   res_write |-> 32'(res_avail) + res_used <= 32'(mirror_size[res_index]));
  a_grant_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
                   res_go |-> (res_grant <= res_count_r) && (QPTR_W'(res_grant) <= res_avail));
  a_rsp_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_cqres_valid && o_cqres_ready |-> ##[1:3] o_cqres_rsp_valid);
  a_no_look_on_stall :
  assert property (@(posedge clk) disable iff (!rst_n) o_look_stall |-> !i_look_valid);
  a_no_adv_on_stall :
  assert property (@(posedge clk) disable iff (!rst_n) o_adv_stall |-> !i_adv_valid);
  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(cw2_write && adv_en));
  a_db_hold :
  assert property (@(posedge clk) disable iff (!rst_n || i_clear)
                   i_cqdb_valid && !o_cqdb_ready |=> i_cqdb_valid && $stable(
      i_cqdb
  ));
  a_res_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_cqres_valid && !o_cqres_ready |=> i_cqres_valid && $stable(
      i_cqres
  ));
`endif

endmodule
