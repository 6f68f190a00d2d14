// Two-port RAM wrapper, one read and one write port, one-cycle read latency.
module gr_ram_1r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned ADDR_W = (DEPTH <= 1) ? 1 : $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data
);

  // STORAGE
  logic [WIDTH-1:0] array_q;
  logic [WIDTH-1:0] bypass_q;
  logic             bypass_sel_q;

  gr_mem_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_mem (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(array_q)
  );

  // WRITE-FIRST BYPASS
  // The macros leave a same-address read and write undefined, so the wrapper
  // returns the word being written.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bypass_sel_q <= 1'b0;
    end else if (rd_en) begin
      bypass_sel_q <= wr_en && (wr_addr == rd_addr);
    end
  end

  always_ff @(posedge clk) begin
    if (rd_en && wr_en && (wr_addr == rd_addr)) begin
      bypass_q <= wr_data;
    end
  end

  assign rd_data = bypass_sel_q ? bypass_q : array_q;

  // ASSERTIONS
  a_wr_range : assert property (@(posedge clk) disable iff (!rst_n)
    wr_en |-> (32'(wr_addr) < DEPTH))
  else $error("gr_ram_1r1w: write address out of range");

  a_rd_range : assert property (@(posedge clk) disable iff (!rst_n)
    rd_en |-> (32'(rd_addr) < DEPTH))
  else $error("gr_ram_1r1w: read address out of range");

  a_enable_known : assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown({wr_en, rd_en}))
  else $error("gr_ram_1r1w: unknown enable");

  a_wr_addr_known : assert property (@(posedge clk) disable iff (!rst_n)
    wr_en |-> !$isunknown(wr_addr))
  else $error("gr_ram_1r1w: unknown write address");

  a_rd_addr_known : assert property (@(posedge clk) disable iff (!rst_n)
    rd_en |-> !$isunknown(rd_addr))
  else $error("gr_ram_1r1w: unknown read address");

endmodule
