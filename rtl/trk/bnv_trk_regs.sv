// Tracker registers

module bnv_trk_regs
  import bnv_pkg::*;
  import bnv_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Configuration bus
    input  logic                     i_cfg_wr_valid,
    input  cfg_wr_t                  i_cfg_wr,
    input  logic                     i_cfg_rd_valid,
    input  logic    [CFG_ADDR_W-1:0] i_cfg_rd_addr,
    output logic                     o_cfg_rd_valid,
    output logic    [CFG_DATA_W-1:0] o_cfg_rd_data,

    // Settings
    output logic [DRAM_ADDR_W-1:0] o_base,
    output logic [7:0] o_dmrl,
    output logic [31:0] o_dmrsl,
    output logic [63:0] o_dmsl,
    output logic o_variants,
    output logic [15:0][31:0] o_rule_mask,
    output logic [15:0][31:0] o_rule_value,
    output logic [7:0][GLBA_W-1:0] o_ro_start,
    output logic [7:0][GLBA_W-1:0] o_ro_end,

    // Commands and status
    output logic o_reload_req,
    output logic o_fwflush_req,
    input logic i_reload_done,
    input logic i_fwflush_done,
    input logic [PT_IDX_W:0] i_used,
    input logic i_fatal,

    // Lines given up by the DRAM master
    input logic [DRAM_FAIL_LINES-1:0] i_fail_valid,
    input logic [DRAM_FAIL_LINES-1:0][DRAM_ADDR_W-1:0] i_fail_addr,
    input logic i_fail_all,

    // Format registers, read through this port
    output logic [CFG_ADDR_W-1:0] o_fmt_rd_addr,
    input logic i_fmt_rd_hit,
    input logic [CFG_DATA_W-1:0] i_fmt_rd_data
);

  localparam logic [CFG_ADDR_W-1:0] A_BASE_LO = 16'h0200;
  localparam logic [CFG_ADDR_W-1:0] A_BASE_HI = 16'h0204;
  localparam logic [CFG_ADDR_W-1:0] A_DMRL = 16'h0208;
  localparam logic [CFG_ADDR_W-1:0] A_DMRSL = 16'h020C;
  localparam logic [CFG_ADDR_W-1:0] A_DMSL_LO = 16'h0210;
  localparam logic [CFG_ADDR_W-1:0] A_DMSL_HI = 16'h0214;
  localparam logic [CFG_ADDR_W-1:0] A_DSM_CTRL = 16'h0218;
  localparam logic [CFG_ADDR_W-1:0] A_TRK_CTRL = 16'h021C;
  localparam logic [CFG_ADDR_W-1:0] A_TRK_STATUS = 16'h0220;
  localparam logic [CFG_ADDR_W-1:0] A_FAIL_STATUS = 16'h023C;
  localparam logic [CFG_ADDR_W-1:0] A_RULE_BASE = 16'h0240;
  localparam logic [CFG_ADDR_W-1:0] A_FAIL_BASE = 16'h02C0;
  localparam logic [CFG_ADDR_W-1:0] A_RO_BASE = 16'h0300;

  if (DRAM_FAIL_LINES > 8) begin : g_fail_check
    $error("bnv_trk_regs: the register map holds at most eight given-up lines");
  end

  logic reload_busy_r;
  logic reload_refused_r;
  logic fwflush_busy_r;

  // Writes
  logic wr;
  logic [CFG_ADDR_W-1:0] wa;
  logic [CFG_DATA_W-1:0] wd;

  assign wr = i_cfg_wr_valid;
  assign wa = i_cfg_wr.addr;
  assign wd = i_cfg_wr.data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      o_base <= '0;
      o_dmrl <= '0;
      o_dmrsl <= '0;
      o_dmsl <= '0;
      o_variants <= 1'b0;
      o_rule_mask <= '0;
      o_rule_value <= '0;
      o_ro_start <= '0;
      o_ro_end <= '0;
      o_reload_req <= 1'b0;
      o_fwflush_req <= 1'b0;
      reload_busy_r <= 1'b0;
      reload_refused_r <= 1'b0;
      fwflush_busy_r <= 1'b0;
    end else begin
      o_reload_req  <= 1'b0;
      o_fwflush_req <= 1'b0;
      if (wr) begin
        case (wa)
          A_BASE_LO: o_base[31:0] <= wd;
          A_BASE_HI: o_base[DRAM_ADDR_W-1:32] <= wd[DRAM_ADDR_W-33:0];
          A_DMRL: o_dmrl <= wd[7:0];
          A_DMRSL: o_dmrsl <= wd;
          A_DMSL_LO: o_dmsl[31:0] <= wd;
          A_DMSL_HI: o_dmsl[63:32] <= wd;
          A_DSM_CTRL: o_variants <= wd[0];
          A_TRK_CTRL: begin
            // Refuse a reload in the fatal state, because the DRAM copy stays stale until a hard reset
            // and the repair of the given-up lines
            if (wd[0] && !reload_busy_r && i_fatal) begin
              reload_refused_r <= 1'b1;
            end else if (wd[0] && !reload_busy_r) begin
              o_reload_req  <= 1'b1;
              reload_busy_r <= 1'b1;
            end
            if (wd[1] && !fwflush_busy_r) begin
              o_fwflush_req  <= 1'b1;
              fwflush_busy_r <= 1'b1;
            end
          end
          default: begin
          end
        endcase
        for (int i = 0; i < 16; i++) begin
          if (wa == A_RULE_BASE + CFG_ADDR_W'(8 * i)) begin
            o_rule_mask[i] <= wd;
          end
          if (wa == A_RULE_BASE + CFG_ADDR_W'(8 * i + 4)) begin
            o_rule_value[i] <= wd;
          end
        end
        for (int j = 0; j < 8; j++) begin
          if (wa == A_RO_BASE + CFG_ADDR_W'(16 * j)) begin
            o_ro_start[j][31:0] <= wd;
          end
          if (wa == A_RO_BASE + CFG_ADDR_W'(16 * j + 4)) begin
            o_ro_start[j][GLBA_W-1:32] <= wd[GLBA_W-33:0];
          end
          if (wa == A_RO_BASE + CFG_ADDR_W'(16 * j + 8)) begin
            o_ro_end[j][31:0] <= wd;
          end
          if (wa == A_RO_BASE + CFG_ADDR_W'(16 * j + 12)) begin
            o_ro_end[j][GLBA_W-1:32] <= wd[GLBA_W-33:0];
          end
        end
      end
      if (i_reload_done) begin
        reload_busy_r <= 1'b0;
      end
      if (i_fwflush_done) begin
        fwflush_busy_r <= 1'b0;
      end
    end
  end

  // Reads, answered two cycles later
  logic rd_pending_r;
  logic [CFG_ADDR_W-1:0] rd_addr_r;
  logic [CFG_DATA_W-1:0] rd_data;
  logic mine;

  assign mine = (i_cfg_rd_addr >= FW_TRK_BASE) && (i_cfg_rd_addr < 16'h0400);
  assign o_fmt_rd_addr = rd_addr_r;

  always_comb begin
    rd_data = '0;
    case (rd_addr_r)
      A_BASE_LO: rd_data = o_base[31:0];
      A_BASE_HI: rd_data = 32'(o_base[DRAM_ADDR_W-1:32]);
      A_DMRL: rd_data = 32'(o_dmrl);
      A_DMRSL: rd_data = o_dmrsl;
      A_DMSL_LO: rd_data = o_dmsl[31:0];
      A_DMSL_HI: rd_data = o_dmsl[63:32];
      A_DSM_CTRL: rd_data = 32'(o_variants);
      A_TRK_STATUS:
      rd_data = {15'd0, i_used, 4'd0, reload_refused_r, i_fatal, fwflush_busy_r, reload_busy_r};
      A_FAIL_STATUS: rd_data = {23'd0, i_fail_all, 8'(i_fail_valid)};
      default: begin
      end
    endcase
    for (int i = 0; i < 16; i++) begin
      if (rd_addr_r == A_RULE_BASE + CFG_ADDR_W'(8 * i)) begin
        rd_data = o_rule_mask[i];
      end
      if (rd_addr_r == A_RULE_BASE + CFG_ADDR_W'(8 * i + 4)) begin
        rd_data = o_rule_value[i];
      end
    end
    for (int k = 0; k < DRAM_FAIL_LINES; k++) begin
      if (rd_addr_r == A_FAIL_BASE + CFG_ADDR_W'(8 * k)) begin
        rd_data = i_fail_valid[k] ? i_fail_addr[k][31:0] : '0;
      end
      if (rd_addr_r == A_FAIL_BASE + CFG_ADDR_W'(8 * k + 4)) begin
        rd_data = i_fail_valid[k] ? 32'(i_fail_addr[k][DRAM_ADDR_W-1:32]) : '0;
      end
    end
    if (i_fmt_rd_hit) begin
      rd_data = i_fmt_rd_data;
    end
    for (int j = 0; j < 8; j++) begin
      if (rd_addr_r == A_RO_BASE + CFG_ADDR_W'(16 * j)) begin
        rd_data = o_ro_start[j][31:0];
      end
      if (rd_addr_r == A_RO_BASE + CFG_ADDR_W'(16 * j + 4)) begin
        rd_data = 32'(o_ro_start[j][GLBA_W-1:32]);
      end
      if (rd_addr_r == A_RO_BASE + CFG_ADDR_W'(16 * j + 8)) begin
        rd_data = o_ro_end[j][31:0];
      end
      if (rd_addr_r == A_RO_BASE + CFG_ADDR_W'(16 * j + 12)) begin
        rd_data = 32'(o_ro_end[j][GLBA_W-1:32]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_pending_r <= 1'b0;
      rd_addr_r <= '0;
      o_cfg_rd_valid <= 1'b0;
      o_cfg_rd_data <= '0;
    end else begin
      rd_pending_r <= i_cfg_rd_valid && mine;
      if (i_cfg_rd_valid) begin
        rd_addr_r <= i_cfg_rd_addr;
      end
      o_cfg_rd_valid <= rd_pending_r;
      o_cfg_rd_data  <= rd_pending_r ? rd_data : '0;
    end
  end

`ifndef SYNTHESIS
  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) rd_pending_r |-> !o_cfg_rd_valid);
`endif

endmodule
