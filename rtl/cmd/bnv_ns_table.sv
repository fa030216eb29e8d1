// Namespace table and validation settings

module bnv_ns_table
  import bnv_pkg::*;
#(
    parameter int unsigned NAMESPACES = NUM_NS
) (
    input logic clk,
    input logic rst_n,

    // Configuration bus
    input logic i_cfg_wr_valid,
    input cfg_wr_t i_cfg_wr,
    input logic i_cfg_rd_valid,
    // Registers are whole words, so the byte offset is not decoded
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [CFG_ADDR_W-1:0] i_cfg_rd_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic o_cfg_rd_valid,
    output logic [CFG_DATA_W-1:0] o_cfg_rd_data,

    // Entry locked by a running format
    input  logic            i_lock_valid,
    input  logic [NS_W-1:0] i_lock_ns,
    output logic            o_wr_refused,

    // Good commands that left the range stage in the previous cycle
    input logic            i_claim_valid,
    input logic [NS_W-1:0] i_claim_ns,

    // Table contents
    output ns_info_t o_nsi[NAMESPACES],
    output epoch_t o_epoch[NAMESPACES],
    output logic [NAMESPACES-1:0] o_written,
    output logic [NAMESPACES-1:0] o_active,
    output logic [3:0] o_mdts
);

  localparam logic [CFG_ADDR_W-1:0] MDTS_ADDR = 16'h0100;
  localparam logic [5:0] NST_PAGE = 6'(FW_NST_BASE >> 10);
  localparam logic [3:0] MDTS_RESET = 4'd5;
  localparam logic [12:0] FORMAT_MASK = 13'h1777;
  localparam int unsigned N_W = (NAMESPACES > 1) ? $clog2(NAMESPACES) : 1;

  logic [    NSZE_W-1:0] nsze_r    [NAMESPACES];
  logic [    GLBA_W-1:0] base_r    [NAMESPACES];
  logic [          12:0] format_r  [NAMESPACES];
  logic [NAMESPACES-1:0] active_r;
  logic [           3:0] mdts_r;

  logic                  wr_entry;
  logic                  wr_locked;
  logic [      NS_W-1:0] wr_ns;
  logic [       N_W-1:0] wr_index;
  logic [           2:0] wr_field;
  logic                  rd_entry;
  logic                  rd_val;
  logic [      NS_W-1:0] rd_ns;
  logic [       N_W-1:0] rd_index;
  logic [CFG_DATA_W-1:0] rd_value;

  // Entry write counts
  logic [NS_EPOCH_W-1:0] epoch_r   [NAMESPACES];
  logic [NAMESPACES-1:0] used_r;
  logic [NAMESPACES-1:0] written;
  logic [NAMESPACES-1:0] claim;

  // Drop writes to entries past the table, which read as zero
  assign wr_ns = i_cfg_wr.addr[9:5];
  assign wr_index = N_W'(wr_ns);
  assign wr_entry = i_cfg_wr_valid && (i_cfg_wr.addr[15:10] == NST_PAGE) &&
                    (32'(wr_ns) < NAMESPACES);
  assign wr_field = i_cfg_wr.addr[4:2];

  // Refuse every word of the entry under format
  assign wr_locked = wr_entry && i_lock_valid && (wr_ns == i_lock_ns);
  assign o_wr_refused = wr_locked;

  // Write the namespace fields
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_r <= '0;
      mdts_r   <= MDTS_RESET;
      for (int n = 0; n < NAMESPACES; n++) begin
        nsze_r[n]   <= '0;
        base_r[n]   <= '0;
        format_r[n] <= '0;
      end
    end else begin
      if (i_cfg_wr_valid && i_cfg_wr.addr == MDTS_ADDR) begin
        mdts_r <= i_cfg_wr.data[3:0];
      end
      if (wr_entry && !wr_locked) begin
        case (wr_field)
          3'd0: nsze_r[wr_index][31:0] <= i_cfg_wr.data;
          3'd1: nsze_r[wr_index][NSZE_W-1:32] <= i_cfg_wr.data[NSZE_W-33:0];
          3'd2: base_r[wr_index][31:0] <= i_cfg_wr.data;
          3'd3: base_r[wr_index][GLBA_W-1:32] <= i_cfg_wr.data[GLBA_W-33:0];
          3'd4: begin
            format_r[wr_index] <= i_cfg_wr.data[12:0] & FORMAT_MASK;
            active_r[wr_index] <= i_cfg_wr.data[31];
          end
          default: ;
        endcase
      end
    end
  end

  // Present the table
  always_comb begin
    for (int n = 0; n < NAMESPACES; n++) begin
      o_nsi[n].nsze     = nsze_r[n];
      o_nsi[n].base     = base_r[n];
      o_nsi[n].lbads4k  = format_r[n][0];
      o_nsi[n].meta8    = format_r[n][1];
      o_nsi[n].ext_lba  = format_r[n][2];
      o_nsi[n].pi_type  = format_r[n][5:4];
      o_nsi[n].pi_first = format_r[n][6];
      o_nsi[n].drb      = format_r[n][10:8];
      o_nsi[n].dulbe    = format_r[n][12];
    end
  end

  // Flag the entry words that a write changes this cycle. A write refused during a format
  // leaves the entry as it was, so it is not counted.
  always_comb begin
    written = '0;
    claim   = '0;
    if (wr_entry && !wr_locked && (wr_field <= 3'd4)) begin
      written[wr_index] = 1'b1;
    end
    if (i_claim_valid) begin
      claim[N_W'(i_claim_ns)] = 1'b1;
    end
  end

  // Advance a count on a write only once a good command has left the validator with the
  // current count. Each advance after the first that a queued command sees is then owed to a
  // different command queued behind it, so the count cannot come back to its stamp. A claim
  // arrives a cycle late, so it also counts for a write in its own cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      used_r <= '0;
      for (int n = 0; n < NAMESPACES; n++) begin
        epoch_r[n] <= '0;
      end
    end else begin
      used_r <= (used_r | claim) & ~written;
      for (int n = 0; n < NAMESPACES; n++) begin
        if (written[n] && (used_r[n] || claim[n])) begin
          epoch_r[n] <= epoch_r[n] + 1'b1;
        end
      end
    end
  end

  assign o_epoch = epoch_r;
  assign o_written = written;
  assign o_active = active_r;
  assign o_mdts = mdts_r;

  // Answer reads of the settings page and the namespace table
  assign rd_entry = (i_cfg_rd_addr[15:10] == NST_PAGE);
  assign rd_val = (i_cfg_rd_addr[15:6] == MDTS_ADDR[15:6]);
  assign rd_ns = i_cfg_rd_addr[9:5];
  assign rd_index = N_W'(rd_ns);

  always_comb begin
    rd_value = '0;
    if (rd_val && i_cfg_rd_addr[5:2] == 4'd0) begin
      rd_value = {28'b0, mdts_r};
    end else if (rd_entry && (32'(rd_ns) < NAMESPACES)) begin
      case (i_cfg_rd_addr[4:2])
        3'd0: rd_value = nsze_r[rd_index][31:0];
        3'd1: rd_value = CFG_DATA_W'(nsze_r[rd_index][NSZE_W-1:32]);
        3'd2: rd_value = base_r[rd_index][31:0];
        3'd3: rd_value = CFG_DATA_W'(base_r[rd_index][GLBA_W-1:32]);
        3'd4: rd_value = {active_r[rd_index], 18'b0, format_r[rd_index]};
        default: rd_value = '0;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      o_cfg_rd_valid <= 1'b0;
      o_cfg_rd_data  <= '0;
    end else begin
      o_cfg_rd_valid <= i_cfg_rd_valid && (rd_entry || rd_val);
      o_cfg_rd_data  <= i_cfg_rd_valid ? rd_value : '0;
    end
  end

`ifndef SYNTHESIS
  a_refuse_only_entry_writes :
  assert property (@(posedge clk) disable iff (!rst_n) o_wr_refused |-> wr_entry && i_lock_valid);
  a_claim_ns :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_claim_valid |-> 32'(i_claim_ns) < NAMESPACES);
  a_read_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !o_cfg_rd_valid |-> o_cfg_rd_data == '0);
`endif

endmodule
