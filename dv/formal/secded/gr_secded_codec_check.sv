// SECDED codec miter: every single flip corrected, every double flip reported.
module gr_secded_codec_check #(
    parameter  int unsigned WIDTH     = 32,
    localparam int unsigned HAMMING_W = gr_secded_pkg::hamming_bits(WIDTH),
    localparam int unsigned WORD_W    = WIDTH + HAMMING_W + 1,
    localparam int unsigned POS_W     = $clog2(WORD_W)
) (
    input  logic [WIDTH-1:0] data,
    input  logic             first_on,
    input  logic [POS_W-1:0] first,
    input  logic             second_on,
    input  logic [POS_W-1:0] second,
    output logic             fail
);

  // ENCODE
  logic [HAMMING_W:0] check;

  gr_secded_enc #(
      .WIDTH(WIDTH)
  ) u_encode (
      .data (data),
      .check(check)
  );

  // FLIPS
  logic [WORD_W-1:0] first_mask;
  logic [WORD_W-1:0] second_mask;
  logic [WORD_W-1:0] word;
  logic              single;
  logic              double;

  assign first_mask  = first_on ? (WORD_W'(1) << first) : '0;
  assign second_mask = second_on ? (WORD_W'(1) << second) : '0;
  assign word        = {check, data} ^ first_mask ^ second_mask;
  assign single      = first_on != second_on;
  assign double      = first_on && second_on && (first != second);

  // DECODE
  logic [ WIDTH-1:0] corrected;
  logic [WORD_W-1:0] flip;
  logic [       1:0] err;

  gr_secded_dec #(
      .WIDTH(WIDTH)
  ) u_decode (
      .word(word),
      .data(corrected),
      .flip(flip),
      .err (err)
  );

  // PROPERTIES
  logic in_range;

  assign in_range = (32'(first) < WORD_W) && (32'(second) < WORD_W);

  always_comb begin
    fail = 1'b0;
    if (in_range) begin
      if (double) begin
        fail = err != 2'b10;
      end else if (single) begin
        fail = (corrected != data) || (err != 2'b01) || (flip != (first_mask ^ second_mask));
      end else begin
        fail = (corrected != data) || (err != 2'b00) || (flip != '0);
      end
    end
  end

  always_comb begin
    assert (!fail);
  end

endmodule
