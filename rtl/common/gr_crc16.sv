// Header CRC-16 over the first bytes of beat 0, polynomial 0x1021, no reflection.
module gr_crc16 #(
    parameter int unsigned BYTES = 14
) (
    input  logic [8*BYTES-1:0] data,  // byte 0 in bits 7:0
    output logic [       15:0] crc
);

  always_comb begin
    logic [15:0] state;
    state = gr_pkg::GR_CRC_INIT;
    for (int byte_index = 0; byte_index < BYTES; byte_index++) begin
      for (int bit_index = 7; bit_index >= 0; bit_index--) begin
        if (state[15] ^ data[8*byte_index+bit_index]) begin
          state = {state[14:0], 1'b0} ^ gr_pkg::GR_CRC_POLY;
        end else begin
          state = {state[14:0], 1'b0};
        end
      end
    end
    crc = state;
  end

endmodule
