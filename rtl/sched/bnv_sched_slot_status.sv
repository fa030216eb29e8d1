// First error of each slot's unit

module bnv_sched_slot_status
  import bnv_pkg::*;
  import bnv_sched_pkg::*;
#(
    parameter int unsigned SOURCES = 10,
    parameter int unsigned SLOTS   = NUM_SLOTS
) (
    input logic clk,
    input logic rst_n,

    // A bind starts the slot's unit without error
    input logic              i_bind_valid,
    // Slot bits past SLOTS are zero at reduced sizes
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [SLOT_W-1:0] i_bind_slot,
    /* verilator lint_on UNUSEDSIGNAL */

    // Status sources, the lowest index first
    input logic    [SOURCES-1:0]             i_src_valid,
    input logic    [SOURCES-1:0][SLOT_W-1:0] i_src_slot,
    input status_t [SOURCES-1:0]             i_src_status,

    // Status of the retiring slot
    // Slot bits past SLOTS are zero at reduced sizes
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic    [SLOT_W-1:0] i_rd_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    output status_t              o_rd_status
);

  localparam int unsigned SLOT_IW = (SLOTS > 1) ? $clog2(SLOTS) : 1;

  status_t [SLOTS-1:0] status_r;
  logic [SOURCES-1:0] src_valid_r;
  logic [SOURCES-1:0][SLOT_IW-1:0] src_slot_r;
  status_t [SOURCES-1:0] src_status_r;
  logic [SOURCES-1:0][SLOTS-1:0] src_hit;
  logic [SLOTS-1:0] bind_hit;

  // Register the sources, so the slot decode is off the event paths
  // A slot retires at least two cycles after its last event, so the status
  // written a cycle late is in place when it is read.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      src_valid_r <= '0;
    end else begin
      src_valid_r <= i_src_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < SOURCES; k++) begin
      src_slot_r[k] <= SLOT_IW'(i_src_slot[k]);
    end
    src_status_r <= i_src_status;
  end

  // Decode each source's slot
  always_comb begin
    bind_hit = '0;
    bind_hit[SLOT_IW'(i_bind_slot)] = i_bind_valid;
    for (int k = 0; k < SOURCES; k++) begin
      src_hit[k] = '0;
      src_hit[k][src_slot_r[k]] = src_valid_r[k] && (src_status_r[k] != ST_SUCCESS);
    end
  end

  // Keep the first error, the lowest source winning within a cycle
  always_ff @(posedge clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (bind_hit[s]) begin
        status_r[s] <= ST_SUCCESS;
      end else if (status_r[s] == ST_SUCCESS) begin
        for (int k = SOURCES - 1; k >= 0; k--) begin
          if (src_hit[k][s]) begin
            status_r[s] <= src_status_r[k];
          end
        end
      end
    end
  end

  assign o_rd_status = status_r[SLOT_IW'(i_rd_slot)];

endmodule
