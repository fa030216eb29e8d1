// MSI-X table, pending bits and messages

module bnv_msix_table
  import bnv_pkg::*;
#(
    parameter int unsigned VECTORS = MSIX_VECTORS
) (
    input logic clk,
    input logic rst_n,
    input logic i_stop,

    // BAR0 accesses
    input logic i_msix_valid,
    output logic o_msix_ready,
    input msix_acc_t i_msix,
    output logic o_msix_rvalid,
    output logic [BAR_DATA_W-1:0] o_msix_rdata,
    input logic i_msix_enable,
    input logic i_func_mask,

    // Vectors due for a message
    input  logic [VECTORS-1:0] i_fire,
    output logic [VECTORS-1:0] o_fire_clr,

    // Messages
    output logic o_msg_valid,
    input logic i_msg_ready,
    output cpl_wr_t o_msg,
    output logic o_msg_busy,

    output logic o_idle
);

  localparam int unsigned NV = VECTORS;
  localparam int unsigned V_W = (NV > 1) ? $clog2(NV) : 1;
  localparam int unsigned ENTRY_W = 96;
  localparam int unsigned GROUPS = (NV + 15) / 16;
  localparam int unsigned PBA_WORDS = (NV + 63) / 64;

  typedef enum logic [1:0] {
    MX_IDLE,
    MX_LOCAL,
    MX_RAM,
    MX_DATA
  } mx_state_e;

  // Find the lowest set bit in groups of sixteen
  function automatic logic [V_W-1:0] first_set(input logic [NV-1:0] bits);
    logic [GROUPS*16-1:0] padded;
    logic [15:0] any;
    logic [3:0] low[16];
    logic [3:0] group;
    padded = '0;
    padded[NV-1:0] = bits;
    any = '0;
    for (int g = 0; g < 16; g++) begin
      low[g] = '0;
    end
    for (int g = 0; g < GROUPS; g++) begin
      any[g] = |padded[g*16+:16];
      for (int i = 15; i >= 0; i--) begin
        if (padded[g*16+i]) begin
          low[g] = 4'(i);
        end
      end
    end
    group = '0;
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (any[g]) begin
        group = 4'(g);
      end
    end
    return V_W'({group, low[group]});
  endfunction

  logic [NV-1:0] mask_r;
  logic [NV-1:0] pba_r;

  // Keep the table in RAM, written only from BAR0
  logic ram_we;
  logic [V_W-1:0] ram_waddr;
  logic [ENTRY_W-1:0] ram_wdata;
  logic ram_re;
  logic [V_W-1:0] ram_raddr;
  logic [ENTRY_W-1:0] ram_rdata;

  bnv_ram_1r1w #(
      .DEPTH(NV),
      .WIDTH(ENTRY_W)
  ) u_table (
      .clk    (clk),
      .i_we   (ram_we),
      .i_waddr(ram_waddr),
      .i_wdata(ram_wdata),
      .i_re   (ram_re),
      .i_raddr(ram_raddr),
      .o_rdata(ram_rdata)
  );

  // Decode a BAR0 access
  mx_state_e mx_state_r;
  msix_acc_t acc_r;
  logic acc_table;
  logic acc_entry_ok;
  logic [VEC_W-1:0] acc_entry;
  logic [V_W-1:0] acc_index;
  logic acc_upper;
  logic [8:0] acc_pba_word;
  logic acc_mask_we;
  logic in_table;
  logic in_entry_ok;
  logic in_needs_ram;

  assign o_msix_ready = rst_n && (mx_state_r == MX_IDLE);
  assign acc_table = !acc_r.addr[12];
  assign acc_entry = acc_r.addr[11:4];
  assign acc_index = V_W'(acc_entry);
  assign acc_entry_ok = acc_table && (32'(acc_entry) < NV);
  assign acc_upper = acc_r.addr[3];
  assign acc_pba_word = acc_r.addr[11:3];
  assign acc_mask_we = acc_r.write && acc_entry_ok && acc_upper && acc_r.wstrb[4];

  assign in_table = !i_msix.addr[12];
  assign in_entry_ok = in_table && (32'(i_msix.addr[11:4]) < NV);
  assign in_needs_ram = in_entry_ok &&
      (!i_msix.write || !i_msix.addr[3] || (i_msix.wstrb[3:0] != '0));

  // Merge written bytes into the old entry
  logic [ENTRY_W-1:0] merged;

  always_comb begin
    merged = ram_rdata;
    for (int b = 0; b < BAR_STRB_W; b++) begin
      if (!acc_upper && acc_r.wstrb[b]) begin
        merged[b*8+:8] = acc_r.wdata[b*8+:8];
      end
    end
    for (int b = 0; b < 4; b++) begin
      if (acc_upper && acc_r.wstrb[b]) begin
        merged[64+b*8+:8] = acc_r.wdata[b*8+:8];
      end
    end
    merged[1:0] = 2'b00;
  end

  // Select the read data
  logic [  BAR_DATA_W-1:0] pba_word;
  logic [PBA_WORDS*64-1:0] pba_padded;

  always_comb begin
    pba_padded = '0;
    pba_padded[NV-1:0] = pba_r;
    pba_word = '0;
    for (int w = 0; w < PBA_WORDS; w++) begin
      if (acc_pba_word == 9'(w)) begin
        pba_word = pba_padded[w*64+:64];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mx_state_r <= MX_IDLE;
      acc_r <= '0;
      o_msix_rvalid <= 1'b0;
      o_msix_rdata <= '0;
    end else begin
      o_msix_rvalid <= 1'b0;
      o_msix_rdata  <= '0;
      unique case (mx_state_r)
        MX_IDLE: begin
          if (i_msix_valid) begin
            acc_r <= i_msix;
            mx_state_r <= in_needs_ram ? MX_RAM : MX_LOCAL;
          end
        end
        MX_LOCAL: begin
          o_msix_rvalid <= !acc_r.write;
          o_msix_rdata  <= acc_table ? '0 : pba_word;
          mx_state_r    <= MX_IDLE;
        end
        MX_RAM:  mx_state_r <= MX_DATA;
        MX_DATA: begin
          o_msix_rvalid <= !acc_r.write;
          o_msix_rdata  <= acc_upper ? {31'd0, mask_r[acc_index], ram_rdata[95:64]} :
              ram_rdata[63:0];
          mx_state_r <= MX_IDLE;
        end
        default: mx_state_r <= MX_IDLE;
      endcase
    end
  end

  assign ram_we = (mx_state_r == MX_DATA) && acc_r.write;
  assign ram_waddr = acc_index;
  assign ram_wdata = merged;

  // Park every vector that cannot be delivered now
  logic deliver_ok;
  logic [NV-1:0] open_vec;
  logic [NV-1:0] park;

  assign deliver_ok = i_msix_enable && !i_func_mask;
  assign open_vec = ~mask_r & {NV{deliver_ok}};
  assign park = i_fire & ~open_vec & {NV{!i_stop}};

  // Pick the next vector to deliver, rotating from the last one
  logic [NV-1:0] cand;
  logic [NV-1:0] cand_hi;
  logic [V_W-1:0] pick_vec;
  logic [NV-1:0] pick_bit;
  logic [V_W-1:0] last_r;
  logic pick;
  logic m1_valid_r;
  logic [V_W-1:0] m1_vec_r;
  logic m1_go;
  logic m1_free;

  assign cand = (i_fire | pba_r) & open_vec;

  always_comb begin
    for (int v = 0; v < NV; v++) begin
      cand_hi[v] = cand[v] && (V_W'(v) > last_r);
    end
  end

  assign pick_vec = (cand_hi != '0) ? first_set(cand_hi) : first_set(cand);
  assign pick = !i_stop && m1_free && (cand != '0);

  always_comb begin
    for (int v = 0; v < NV; v++) begin
      pick_bit[v] = pick && (pick_vec == V_W'(v));
    end
  end

  assign o_fire_clr = park | pick_bit;

  // Read the entry, giving BAR0 the port first
  logic bar_reads;
  logic m2_valid_r;
  logic m2_free;

  assign bar_reads = (mx_state_r == MX_RAM);
  assign m1_go = m1_valid_r && !bar_reads && m2_free;
  assign m1_free = !m1_valid_r || m1_go;
  assign ram_re = bar_reads || m1_go;
  assign ram_raddr = bar_reads ? acc_index : m1_vec_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m1_valid_r <= 1'b0;
      m1_vec_r <= '0;
      last_r <= '0;
    end else begin
      if (i_stop) begin
        m1_valid_r <= 1'b0;
      end else if (pick) begin
        m1_valid_r <= 1'b1;
        m1_vec_r   <= pick_vec;
        last_r     <= pick_vec;
      end else if (m1_go) begin
        m1_valid_r <= 1'b0;
      end
    end
  end

  // Send the message, or leave it pending if the vector was masked meanwhile
  logic [V_W-1:0] m2_vec_r;
  logic m2_fresh_r;
  logic [ENTRY_W-1:0] m2_hold_r;
  logic [ENTRY_W-1:0] m2_entry;
  logic m2_send_ok;
  logic m2_park;
  logic m2_done;

  assign m2_entry = m2_fresh_r ? ram_rdata : m2_hold_r;
  assign m2_send_ok = deliver_ok && !mask_r[m2_vec_r];
  assign o_msg_valid = m2_valid_r && m2_send_ok && !i_stop;
  assign m2_park = m2_valid_r && !m2_send_ok && !i_stop;
  assign m2_done = (o_msg_valid && i_msg_ready) || m2_park;
  assign m2_free = !m2_valid_r || m2_done;

  assign o_msg_busy = m2_valid_r;
  assign o_msg.addr = m2_entry[63:0];
  assign o_msg.data = {96'd0, m2_entry[95:64]};
  assign o_msg.msix = 1'b1;
  assign o_msg.index = QID_W'(m2_vec_r);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m2_valid_r <= 1'b0;
      m2_vec_r   <= '0;
      m2_fresh_r <= 1'b0;
      m2_hold_r  <= '0;
    end else begin
      m2_fresh_r <= m1_go && !i_stop;
      m2_hold_r  <= m2_entry;
      if (i_stop) begin
        m2_valid_r <= 1'b0;
      end else if (m1_go) begin
        m2_valid_r <= 1'b1;
        m2_vec_r   <= m1_vec_r;
      end else if (m2_done) begin
        m2_valid_r <= 1'b0;
      end
    end
  end

  // Update the mask and pending bits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mask_r <= '1;
      pba_r  <= '0;
    end else begin
      for (int v = 0; v < NV; v++) begin
        if (((mx_state_r == MX_LOCAL) || (mx_state_r == MX_DATA)) && acc_mask_we &&
            (acc_index == V_W'(v))) begin
          mask_r[v] <= acc_r.wdata[32];
        end

        if (park[v] || (m2_park && (m2_vec_r == V_W'(v)))) begin
          pba_r[v] <= 1'b1;
        end else if (pick_bit[v]) begin
          pba_r[v] <= 1'b0;
        end
      end
    end
  end

  assign o_idle = !m1_valid_r && !m2_valid_r;

  logic unused_acc;
  assign unused_acc = ^{acc_r.wdata[63:33], acc_r.wstrb[7:5], acc_r.addr[2:0]};

`ifndef SYNTHESIS
  a_msix_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_msix_valid && !o_msix_ready |=> i_msix_valid && $stable(
      i_msix
  ));
  a_msg_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   o_msg_valid && !i_msg_ready |=> !o_msg_valid || $stable(
      o_msg
  ));
  a_pick_is_candidate :
  assert property (@(posedge clk) disable iff (!rst_n) pick |-> cand[pick_vec]);
  a_park_or_pick :
  assert property (@(posedge clk) disable iff (!rst_n) (park & pick_bit) == '0);
  a_send_unmasked :
  assert property (@(posedge clk) disable iff (!rst_n)
                   o_msg_valid |-> deliver_ok && !mask_r[m2_vec_r]);
  a_rotate :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pick && (cand_hi != '0) |-> pick_vec > last_r);
`endif

endmodule
