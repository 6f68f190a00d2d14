// SECDED check and single-bit correction of one stored word.
module gr_secded_dec #(
    parameter  int unsigned WIDTH     = 32,
    localparam int unsigned HAMMING_W = gr_secded_pkg::hamming_bits(WIDTH),
    localparam int unsigned WORD_W    = WIDTH + HAMMING_W + 1
) (
    input  logic [WORD_W-1:0] word,  // {word parity, hamming, data}
    output logic [ WIDTH-1:0] data,  // corrected
    output logic [WORD_W-1:0] flip,  // the bit a single error flipped
    output logic [       1:0] err    // {uncorrectable, corrected}
);

  localparam int unsigned LAST_POSITION = WIDTH + HAMMING_W;

  // SYNDROME
  /* verilator lint_off UNUSEDSIGNAL */
  // The recomputed parity bit is not needed, because the parity check covers the whole word.
  logic [  HAMMING_W:0] expected;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [HAMMING_W-1:0] syndrome;
  logic                 parity_error;
  logic                 in_range;

  gr_secded_enc #(
      .WIDTH(WIDTH)
  ) u_check (
      .data (word[WIDTH-1:0]),
      .check(expected)
  );

  assign syndrome     = expected[HAMMING_W-1:0] ^ word[WIDTH+:HAMMING_W];
  assign parity_error = ^word;

  // Every position up to LAST_POSITION holds a data or check bit, so one compare tells a
  // single error from a multiple one.
  assign in_range     = 32'(syndrome) <= LAST_POSITION;

  // FLIPPED BIT
  logic [    WIDTH-1:0] data_hit;
  logic [    WIDTH-1:0] data_flip;
  logic [HAMMING_W-1:0] check_flip;

  for (genvar i = 0; i < WIDTH; i++) begin : g_data_hit
    localparam int unsigned POSITION = gr_secded_pkg::data_position(i);
    assign data_hit[i] = syndrome == HAMMING_W'(POSITION);
  end

  // The parity error gates the whole vector once. Gated bit by bit, Verilator copies the
  // word's parity tree into every bit, and its model grows with the square of the width.
  assign data_flip = {WIDTH{parity_error}} & data_hit;

  for (genvar j = 0; j < HAMMING_W; j++) begin : g_check_flip
    assign check_flip[j] = parity_error && (syndrome == HAMMING_W'(1 << j));
  end

  assign flip = {parity_error && (syndrome == '0), check_flip, data_flip};
  assign data = word[WIDTH-1:0] ^ data_flip;
  assign err  = {parity_error ? !in_range : (syndrome != '0), parity_error && in_range};

endmodule
