// Header CRC-16 over the first bytes of beat 0, polynomial 0x1021, no reflection.
module gr_crc16 #(
    parameter  int unsigned BYTES  = 14,
    localparam int unsigned DATA_W = 8 * BYTES
) (
    input  logic [DATA_W-1:0] data,  // byte 0 in bits 7:0
    output logic [      15:0] crc
);

  // CRC TABLE
  // The CRC is affine in the data, so each bit is a constant plus the parity of
  // a masked data word. Synthesis then builds balanced trees, where the bitwise
  // loop left a chain as deep as the data.
  typedef logic [DATA_W-1:0] data_t;

  function automatic logic [15:0] crc_serial(data_t bits);
    logic [15:0] state;
    state = gr_pkg::GR_CRC_INIT;
    for (int byte_index = 0; byte_index < BYTES; byte_index++) begin
      for (int bit_index = 7; bit_index >= 0; bit_index--) begin
        state = {state[14:0], 1'b0} ^
            ((state[15] ^ bits[8*byte_index+bit_index]) ? gr_pkg::GR_CRC_POLY : 16'h0000);
      end
    end
    return state;
  endfunction

  function automatic logic [15:0][DATA_W-1:0] crc_masks();
    logic [15:0][DATA_W-1:0] masks;
    logic [15:0] column;
    for (int data_bit = 0; data_bit < DATA_W; data_bit++) begin
      column = crc_serial(data_t'(1) << data_bit) ^ crc_serial('0);
      for (int crc_bit = 0; crc_bit < 16; crc_bit++) begin
        masks[crc_bit][data_bit] = column[crc_bit];
      end
    end
    return masks;
  endfunction

  localparam logic [15:0][DATA_W-1:0] CRC_MASK = crc_masks();
  localparam logic [15:0] CRC_BASE = crc_serial('0);

  always_comb begin
    for (int crc_bit = 0; crc_bit < 16; crc_bit++) begin
      crc[crc_bit] = CRC_BASE[crc_bit] ^ (^(data & CRC_MASK[crc_bit]));
    end
  end

endmodule
