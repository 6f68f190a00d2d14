// Miter of the SECDED proof: write a free word, read it with up to two flips, check the answer.
module gr_secded_miter #(
    parameter int unsigned WIDTH = 57,
    parameter bit TWO_PORT = 1'b0
) (
    input  logic          clk,
    input  logic          rst_n,
    input  logic [4095:0] stimulus,
    output logic          trigger
);

  function automatic int unsigned hamming_bits(int unsigned width);
    int unsigned bits;
    for (bits = 1; (1 << bits) < width + bits + 1; bits++) begin
    end
    return bits;
  endfunction

  localparam int unsigned WORD_W = WIDTH + hamming_bits(WIDTH) + 1;
  localparam int unsigned POSITION_W = $clog2(WORD_W);
  localparam int unsigned HALF_W = POSITION_W + 1;
  localparam int unsigned ADDR_W = 2 * HALF_W;

  // STEPS
  // 0 writes the word, 1 reads it back with the flips, 2 checks.
  logic [       1:0] step_q;
  logic [ WIDTH-1:0] data_q;
  logic [ADDR_W-1:0] flips_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= 2'd0;
    end else if (step_q != 2'd3) begin
      step_q <= step_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (step_q == 2'd0) begin
      data_q <= stimulus[WIDTH-1:0];
    end
    if (step_q == 2'd1) begin
      flips_q <= stimulus[WIDTH+:ADDR_W];
    end
  end

  logic [ WIDTH-1:0] rdata;
  logic [       1:0] rd_err;
  logic [ADDR_W-1:0] addr;

  assign addr = (step_q == 2'd1) ? stimulus[WIDTH+:ADDR_W] : '0;

  if (TWO_PORT) begin : g_two_port
    // The write address differs from every flip address, so the bypass stays out.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [1:0] scrub_err;
    logic       scrub_hold;
    logic       init_done;
    /* verilator lint_on UNUSEDSIGNAL */

    gr_ram_1r1w #(
        .DEPTH(1 << ADDR_W),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk           (clk),
        .rst_n         (rst_n),
        .wr_en         (step_q == 2'd0),
        .wr_addr       ('0),
        .wr_data       (stimulus[WIDTH-1:0]),
        .rd_en         (step_q == 2'd1),
        .rd_addr       (addr),
        .rd_data       (rdata),
        .rd_err        (rd_err),
        .scrub_en      (1'b0),
        .scrub_interval('0),
        .scrub_err     (scrub_err),
        .scrub_hold    (scrub_hold),
        .init_done     (init_done)
    );
  end else begin : g_single_port
    gr_ram_sp #(
        .DEPTH(1 << ADDR_W),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk   (clk),
        .rst_n (rst_n),
        .enable(step_q < 2'd2),
        .write (step_q == 2'd0),
        .addr  (addr),
        .wdata (stimulus[WIDTH-1:0]),
        .rdata (rdata),
        .rd_err(rd_err)
    );
  end

  // EXPECTED
  logic        [HALF_W-1:0] first;
  logic        [HALF_W-1:0] second;
  logic                     first_on;
  logic                     second_on;
  int unsigned              flips;

  assign first = flips_q[0+:HALF_W];
  assign second = flips_q[HALF_W+:HALF_W];
  assign first_on = first[HALF_W-1] && (32'(first[POSITION_W-1:0]) < WORD_W);
  assign second_on = second[HALF_W-1] && (32'(second[POSITION_W-1:0]) < WORD_W);
  assign flips     = (first_on && second_on && (first[POSITION_W-1:0] == second[POSITION_W-1:0]))
      ? 0 : 32'(first_on) + 32'(second_on);

  always_comb begin
    trigger = 1'b0;
    if (rst_n && (step_q == 2'd2)) begin
      case (flips)
        0: trigger = (rdata != data_q) || (rd_err != 2'b00);
        1: trigger = (rdata != data_q) || (rd_err != 2'b01);
        default: trigger = rd_err != 2'b10;
      endcase
    end
  end

endmodule
