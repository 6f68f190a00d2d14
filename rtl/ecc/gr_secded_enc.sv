// SECDED check bits of one data word.
module gr_secded_enc #(
    parameter  int unsigned WIDTH     = 32,
    localparam int unsigned HAMMING_W = gr_secded_pkg::hamming_bits(WIDTH),
    localparam int unsigned CHECK_W   = HAMMING_W + 1
) (
    input  logic [  WIDTH-1:0] data,
    output logic [CHECK_W-1:0] check  // {word parity, hamming}
);

  // MASKS
  typedef logic [HAMMING_W-1:0][WIDTH-1:0] mask_t;

  function automatic mask_t hamming_masks();
    mask_t       masks;
    int unsigned position;
    for (int unsigned i = 0; i < WIDTH; i++) begin
      position = gr_secded_pkg::data_position(i);
      for (int unsigned j = 0; j < HAMMING_W; j++) begin
        masks[j][i] = position[j];
      end
    end
    return masks;
  endfunction

  // A data bit enters the word parity once directly and once through every Hamming bit
  // that covers it, so the parity bit is taken straight from the data bits whose position
  // has an even number of ones. This keeps it off the Hamming trees.
  function automatic logic [WIDTH-1:0] word_parity_mask();
    logic        [WIDTH-1:0] mask;
    int unsigned             position;
    for (int unsigned i = 0; i < WIDTH; i++) begin
      position = gr_secded_pkg::data_position(i);
      mask[i]  = !(^position);
    end
    return mask;
  endfunction

  localparam mask_t MASKS = hamming_masks();
  localparam logic [WIDTH-1:0] WORD_PARITY_MASK = word_parity_mask();

  // CHECK BITS
  for (genvar j = 0; j < HAMMING_W; j++) begin : g_hamming
    assign check[j] = ^(data & MASKS[j]);
  end

  assign check[HAMMING_W] = ^(data & WORD_PARITY_MASK);

endmodule
