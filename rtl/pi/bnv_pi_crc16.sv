// T10-DIF guard CRC over one beat

module bnv_pi_crc16 #(
    parameter  int unsigned DATA_W = 256,
    localparam int unsigned CRC_W  = 16,
    localparam int unsigned MASK_W = CRC_W + DATA_W,
    localparam int unsigned BYTES  = DATA_W / 8
) (
    input  logic [DATA_W-1:0] i_data,
    input  logic [ CRC_W-1:0] i_state,
    output logic [ CRC_W-1:0] o_data_term,
    output logic [ CRC_W-1:0] o_state_term
);

  localparam logic [CRC_W-1:0] POLY = 16'h8BB7;

  // Run the serial CRC once on symbols instead of bits. Each register bit
  // becomes the set of state and data bits that it XORs together, so the
  // result is the beat's linear map (state bits low, data bits above).
  function automatic logic [CRC_W-1:0][MASK_W-1:0] crc_masks();
    logic [CRC_W-1:0][MASK_W-1:0] symbol;
    logic [MASK_W-1:0] feedback;
    symbol = '0;
    for (int k = 0; k < CRC_W; k++) begin
      symbol[k][k] = 1'b1;
    end
    for (int byte_idx = 0; byte_idx < BYTES; byte_idx++) begin
      for (int bit_idx = 7; bit_idx >= 0; bit_idx--) begin
        feedback = symbol[CRC_W-1];
        feedback[CRC_W+8*byte_idx+bit_idx] = ~feedback[CRC_W+8*byte_idx+bit_idx];
        for (int k = CRC_W - 1; k > 0; k--) begin
          symbol[k] = symbol[k-1] ^ (POLY[k] ? feedback : '0);
        end
        symbol[0] = POLY[0] ? feedback : '0;
      end
    end
    return symbol;
  endfunction

  localparam logic [CRC_W-1:0][MASK_W-1:0] MASKS = crc_masks();

  // Reduce each output bit as a balanced XOR tree
  always_comb begin
    for (int k = 0; k < CRC_W; k++) begin
      o_data_term[k]  = ^(i_data & MASKS[k][MASK_W-1:CRC_W]);
      o_state_term[k] = ^(i_state & MASKS[k][CRC_W-1:0]);
    end
  end

endmodule
