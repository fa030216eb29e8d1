// CQ state, reservations and head doorbells

module bnv_cq_state
  import bnv_pkg::*;
#(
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

    // SQ to CQ map
    input  logic [QID_W-1:0] i_map_sqid,
    output logic [QID_W-1:0] o_map_cqid,

    // Base lookup, issued as an entry moves into the state stage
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

    output logic o_idle
);

  localparam int unsigned NQ = NUM_QUEUES;
  localparam int unsigned LO_W = 20;
  localparam int unsigned HI_W = 32;
  localparam int unsigned DIFF_W = QPTR_W + 1;

  typedef enum logic [2:0] {
    DB_IDLE,
    DB_READ,
    DB_CHECK,
    DB_WRAP,
    DB_APPLY
  } db_state_e;

  typedef struct packed {
    logic [QPTR_W-1:0] head;
    logic [QPTR_W-1:0] avail;
  } ptr_word_t;

  typedef enum logic [1:0] {
    RD_IDLE,
    RD_FLOPS,
    RD_RAM,
    RD_DATA
  } rd_state_e;

  // Hold the CQE-side state in flops, because the CQE build, doorbells and
  // configuration reads take it in the same cycle
  logic [QPTR_W-1:0] size_r[NQ];
  logic [QPTR_W-1:0] tail_r[NQ];
  logic [VEC_W-1:0] iv_r[NQ];
  logic [NQ-1:0] ien_r;
  logic [NQ-1:0] enable_r;
  logic [NQ-1:0] phase_r;
  logic [QID_W-1:0] map_r[NQ];

  // Head and free count live in RAM. A newly enabled CQ reads as head 0 and
  // a free count of its size until its first write.
  logic [NQ-1:0] fresh_r;

  // Decode configuration writes
  logic cfg_cq_hit;
  logic cfg_sq_hit;
  logic [QID_W-1:0] cfg_entry;
  logic [1:0] cfg_word;
  logic cfg_base_lo_we;
  logic cfg_base_hi_we;
  logic cfg_attr_we;
  logic cfg_ctrl_we;
  logic cfg_enable_set;
  logic cfg_enable_clr;

  assign cfg_entry = i_cfg_wr.addr[11:4];
  assign cfg_word = i_cfg_wr.addr[3:2];
  assign cfg_cq_hit = i_cfg_wr_valid && (i_cfg_wr.addr[15:12] == FW_CQT_BASE[15:12]) &&
      (32'(cfg_entry) < NQ);
  assign cfg_sq_hit = i_cfg_wr_valid && (i_cfg_wr.addr[15:12] == FW_SQT_BASE[15:12]) &&
      (32'(cfg_entry) < NQ) && (cfg_word == 2'd2);
  assign cfg_base_lo_we = cfg_cq_hit && (cfg_word == 2'd0);
  assign cfg_base_hi_we = cfg_cq_hit && (cfg_word == 2'd1);
  assign cfg_attr_we = cfg_cq_hit && (cfg_word == 2'd2);
  assign cfg_ctrl_we = cfg_cq_hit && (cfg_word == 2'd3);
  assign cfg_enable_set = cfg_ctrl_we && i_cfg_wr.data[0] && !enable_r[cfg_entry];
  assign cfg_enable_clr = cfg_ctrl_we && !i_cfg_wr.data[0];

  // Keep base addresses in RAM
  logic base_re;
  logic [QID_W-1:0] base_raddr;
  logic look_ok;
  logic [LO_W-1:0] base_lo_rdata;
  logic [HI_W-1:0] base_hi_rdata;
  logic base_fresh_r;
  logic [BASE_W-1:0] base_hold_r;
  logic [BASE_W-1:0] base_now;
  rd_state_e rd_state_r;
  logic [CFG_ADDR_W-1:0] rd_addr_r;

  assign o_look_stall = (rd_state_r == RD_RAM);
  assign base_re = i_look_valid || (rd_state_r == RD_RAM);
  assign look_ok = (32'(i_look_cqid) < NQ);
  assign base_raddr = !i_look_valid ? rd_addr_r[11:4] : look_ok ? i_look_cqid : '0;

  bnv_ram_1r1w #(
      .DEPTH(NQ),
      .WIDTH(LO_W)
  ) u_base_lo (
      .clk    (clk),
      .i_we   (cfg_base_lo_we),
      .i_waddr(cfg_entry),
      .i_wdata(i_cfg_wr.data[31:12]),
      .i_re   (base_re),
      .i_raddr(base_raddr),
      .o_rdata(base_lo_rdata)
  );

  bnv_ram_1r1w #(
      .DEPTH(NQ),
      .WIDTH(HI_W)
  ) u_base_hi (
      .clk    (clk),
      .i_we   (cfg_base_hi_we),
      .i_waddr(cfg_entry),
      .i_wdata(i_cfg_wr.data),
      .i_re   (base_re),
      .i_raddr(base_raddr),
      .o_rdata(base_hi_rdata)
  );

  // Hold the base after its first cycle, so a configuration read can reuse the port
  assign base_now = base_fresh_r ? {base_hi_rdata, base_lo_rdata} : base_hold_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      base_fresh_r <= 1'b0;
      base_hold_r  <= '0;
    end else begin
      base_fresh_r <= i_look_valid;
      base_hold_r  <= base_now;
    end
  end

  // Read the current entry
  logic cur_ok;

  assign cur_ok = (32'(i_cur_cqid) < NQ);
  assign o_cur_enable = cur_ok && enable_r[i_cur_cqid];
  assign o_cur_tail = tail_r[i_cur_cqid];
  assign o_cur_phase = phase_r[i_cur_cqid];
  assign o_cur_iv = iv_r[i_cur_cqid];
  assign o_cur_ien = ien_r[i_cur_cqid];
  assign o_cur_base = base_now;
  assign o_map_cqid = (32'(i_map_sqid) < NQ) ? map_r[i_map_sqid] : '1;

  // Read and write the head and free count, one reservation or doorbell at a time
  db_state_e db_state_r;
  logic [QID_W-1:0] db_qid_r;
  logic res_take;
  logic ptr_re;
  logic [QID_W-1:0] ptr_raddr;
  ptr_word_t ptr_rdata;
  logic ptr_we;
  logic [QID_W-1:0] ptr_waddr;
  ptr_word_t ptr_wdata;
  logic last_we_r;
  logic [QID_W-1:0] last_waddr_r;
  ptr_word_t last_wdata_r;

  assign ptr_re = (db_state_r == DB_READ) || res_take;
  assign ptr_raddr = (db_state_r == DB_READ) ? db_qid_r :
      (32'(i_cqres.cqid) < NQ) ? i_cqres.cqid : '0;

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

  // Advance the tail
  logic adv_en;
  logic adv_wrap;
  logic [QPTR_W-1:0] adv_tail;

  assign adv_en   = i_adv_valid && o_cur_enable;
  assign adv_wrap = (o_cur_tail == size_r[i_cur_cqid]);
  assign adv_tail = adv_wrap ? '0 : o_cur_tail + 1'b1;

  // Take the pointer word of a doorbell, kept current by later writes
  logic db_fresh_r;
  ptr_word_t db_hold_r;
  ptr_word_t db_stored;
  ptr_word_t db_word;

  always_comb begin
    if (!db_fresh_r) begin
      db_stored = db_hold_r;
    end else if (last_we_r && (last_waddr_r == db_qid_r)) begin
      db_stored = last_wdata_r;
    end else begin
      db_stored = ptr_rdata;
    end
    db_word = db_stored;
    if (fresh_r[db_qid_r]) begin
      db_word.head  = '0;
      db_word.avail = size_r[db_qid_r];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      db_fresh_r <= 1'b0;
      db_hold_r  <= '0;
    end else begin
      db_fresh_r <= (db_state_r == DB_READ);
      db_hold_r  <= (ptr_we && (ptr_waddr == db_qid_r)) ? ptr_wdata : db_stored;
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
            db_qid_r <= db_q_in_ok ? i_cqdb.qid : '0;
            db_bad_in_r <= !db_q_in_ok;
            db_value_r <= i_cqdb.value;
            db_state_r <= DB_READ;
          end
        end

        // Read the pointer word while reservations wait
        DB_READ: db_state_r <= i_clear ? DB_IDLE : DB_CHECK;

        // Compare against the size and take distances from the head
        DB_CHECK: begin
          db_bad_r   <= db_bad_in_r || !enable_r[db_qid_r] || (db_value_r > size_r[db_qid_r]);
          db_size_r  <= size_r[db_qid_r];
          db_dhead_r <= {1'b0, db_value_r} - {1'b0, db_word.head};
          db_dtail_r <= {1'b0, tail_r[db_qid_r]} - {1'b0, db_word.head};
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

  // Take the pointer word of a reservation, kept current by later writes
  logic res_valid_r;
  logic [QID_W-1:0] res_cqid_r;
  logic [FETCH_CNT_W-1:0] res_count_r;
  logic res_fresh_r;
  ptr_word_t res_hold_r;
  ptr_word_t res_stored;
  ptr_word_t res_word;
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

  always_comb begin
    if (!res_fresh_r) begin
      res_stored = res_hold_r;
    end else if (last_we_r && (last_waddr_r == res_cqid_r)) begin
      res_stored = last_wdata_r;
    end else begin
      res_stored = ptr_rdata;
    end
    res_word = res_stored;
    if (fresh_r[res_cqid_r]) begin
      res_word.head  = '0;
      res_word.avail = size_r[res_cqid_r];
    end
  end

  assign res_avail = res_word.avail;
  assign res_short = (res_avail[QPTR_W-1:FETCH_CNT_W] == '0) &&
      (res_avail[FETCH_CNT_W-1:0] < res_count_r);

  always_comb begin
    res_grant = '0;
    if (res_q_ok && enable_r[res_cqid_r]) begin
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
      res_hold_r  <= '0;
    end else begin
      res_fresh_r <= res_take;
      res_hold_r  <= (ptr_we && (ptr_waddr == res_cqid_r)) ? ptr_wdata : res_stored;
    end
  end

  // Write back a doorbell or a reservation, which never meet
  logic [QPTR_W-1:0] db_avail;
  logic [QPTR_W-1:0] res_avail_left;
  logic res_write;

  assign db_avail = db_word.avail + db_freed_r;
  assign res_avail_left = res_avail - QPTR_W'(res_grant);
  assign res_write = res_go && res_q_ok && enable_r[res_cqid_r];
  assign ptr_we = db_write || res_write;
  assign ptr_waddr = db_write ? db_qid_r : res_cqid_r;
  assign ptr_wdata = db_write ?
      '{head: db_value_r, avail: db_avail} :
      '{head: res_word.head, avail: res_avail_left};

  // Update the per-CQ state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int q = 0; q < NQ; q++) begin
        size_r[q] <= '0;
        tail_r[q] <= '0;
        iv_r[q]   <= '0;
        map_r[q]  <= '0;
      end
      ien_r <= '0;
      enable_r <= '0;
      phase_r <= '1;
      fresh_r <= '0;
    end else if (i_clear) begin
      for (int q = 0; q < NQ; q++) begin
        tail_r[q] <= '0;
        map_r[q]  <= '0;
      end
      enable_r <= '0;
      phase_r  <= '1;
    end else begin
      for (int q = 0; q < NQ; q++) begin
        if (cfg_attr_we && (cfg_entry == QID_W'(q))) begin
          size_r[q] <= i_cfg_wr.data[15:0];
          iv_r[q]   <= i_cfg_wr.data[23:16];
          ien_r[q]  <= i_cfg_wr.data[24];
        end
        if (cfg_sq_hit && (cfg_entry == QID_W'(q))) begin
          map_r[q] <= i_cfg_wr.data[23:16];
        end

        if (cfg_enable_set && (cfg_entry == QID_W'(q))) begin
          enable_r[q] <= 1'b1;
          tail_r[q]   <= '0;
          phase_r[q]  <= 1'b1;
          fresh_r[q]  <= 1'b1;
        end else if (cfg_enable_clr && (cfg_entry == QID_W'(q))) begin
          enable_r[q] <= 1'b0;
        end else begin
          if (adv_en && (i_cur_cqid == QID_W'(q))) begin
            tail_r[q] <= adv_tail;
            if (adv_wrap) begin
              phase_r[q] <= !phase_r[q];
            end
          end
          if (ptr_we && (ptr_waddr == QID_W'(q))) begin
            fresh_r[q] <= 1'b0;
          end
        end
      end
    end
  end

  // Answer configuration reads of the CQ table
  logic rd_hit;
  logic rd_entry_ok;
  logic [QID_W-1:0] rd_entry;
  logic [CFG_DATA_W-1:0] rd_flops;

  assign rd_hit = (i_cfg_rd_addr[15:12] == FW_CQT_BASE[15:12]);
  assign rd_entry = rd_addr_r[11:4];
  assign rd_entry_ok = (32'(rd_entry) < NQ);

  always_comb begin
    rd_flops = '0;
    if (rd_entry_ok) begin
      unique case (rd_addr_r[3:2])
        2'd2: rd_flops = {7'd0, ien_r[rd_entry], iv_r[rd_entry], size_r[rd_entry]};
        2'd3: rd_flops = {tail_r[rd_entry], 15'd0, enable_r[rd_entry]};
        default: rd_flops = '0;
      endcase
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
            rd_state_r <= (32'(i_cfg_rd_addr[11:4]) < NQ) && !i_cfg_rd_addr[3] ? RD_RAM : RD_FLOPS;
          end
        end
        RD_FLOPS: begin
          o_cfg_rd_valid <= 1'b1;
          o_cfg_rd_data  <= rd_flops;
          rd_state_r     <= RD_IDLE;
        end
        RD_RAM:  rd_state_r <= RD_DATA;
        RD_DATA: begin
          o_cfg_rd_valid <= 1'b1;
          o_cfg_rd_data  <= rd_addr_r[2] ? base_hi_rdata : {base_lo_rdata, 12'd0};
          rd_state_r     <= RD_IDLE;
        end
        default: rd_state_r <= RD_IDLE;
      endcase
    end
  end

  assign o_idle = (db_state_r == DB_IDLE) && !res_valid_r && !o_cqres_rsp_valid;

  logic unused_cfg;
  assign unused_cfg = ^{i_cfg_wr.data[11:0], i_cfg_wr.addr[1:0], i_cfg_wr.data[31:25],
                       rd_addr_r[15:12], rd_addr_r[1:0]};

`ifndef SYNTHESIS
  // Mirror the head and free count in flops, updated as the pointer RAM should be
  logic [QPTR_W-1:0] mirror_head [NQ];
  logic [QPTR_W-1:0] mirror_avail[NQ];

  always_ff @(posedge clk) begin
    for (int q = 0; q < NQ; q++) begin
      if (!rst_n || i_clear) begin
        mirror_head[q]  <= '0;
        mirror_avail[q] <= '0;
      end else if (cfg_enable_set && (cfg_entry == QID_W'(q))) begin
        mirror_head[q]  <= '0;
        mirror_avail[q] <= size_r[q];
      end else if (cfg_enable_clr && (cfg_entry == QID_W'(q))) begin
        mirror_avail[q] <= '0;
      end else if (db_write && (db_qid_r == QID_W'(q))) begin
        mirror_head[q]  <= db_value_r;
        mirror_avail[q] <= mirror_avail[q] + db_freed_r;
      end else if (res_go && (res_cqid_r == QID_W'(q))) begin
        mirror_avail[q] <= mirror_avail[q] - QPTR_W'(res_grant);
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

  assign cur_used = used_of(32'(o_cur_tail), 32'(mirror_head[i_cur_cqid]), 32'(size_r[i_cur_cqid]));
  assign cur_reserved = 32'(size_r[i_cur_cqid]) - cur_used - 32'(mirror_avail[i_cur_cqid]);
  assign res_used = used_of(32'(tail_r[res_cqid_r]), 32'(res_word.head), 32'(size_r[res_cqid_r]));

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
                   res_write |-> (res_word.head == mirror_head[res_cqid_r]) &&
                   (res_word.avail == mirror_avail[res_cqid_r]));
  a_cqe_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
                   adv_en |-> (cur_used < 32'(size_r[i_cur_cqid])) && (cur_reserved != 0) &&
                   (cur_reserved <= 32'(size_r[i_cur_cqid])));
  a_avail_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
                   res_go && res_q_ok && enable_r[res_cqid_r] |->
                   32'(res_avail) + res_used <= 32'(size_r[res_cqid_r]));
  a_grant_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
                   res_go |-> (res_grant <= res_count_r) && (QPTR_W'(res_grant) <= res_avail));
  a_rsp_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_cqres_valid && o_cqres_ready |-> ##[1:3] o_cqres_rsp_valid);
  a_no_look_on_stall :
  assert property (@(posedge clk) disable iff (!rst_n) o_look_stall |-> !i_look_valid);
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
