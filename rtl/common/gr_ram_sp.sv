// Single-port RAM wrapper with one-cycle read latency.
module gr_ram_sp #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned ADDR_W = (DEPTH <= 1) ? 1 : $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              enable,
    input  logic              write,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  // STORAGE
  gr_mem_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_mem (
      .clk   (clk),
      .enable(enable),
      .write (write),
      .addr  (addr),
      .wdata (wdata),
      .rdata (rdata)
  );

  // ASSERTIONS
  a_addr_range : assert property (@(posedge clk) disable iff (!rst_n)
    enable |-> (32'(addr) < DEPTH))
  else $error("gr_ram_sp: address out of range");

  a_enable_known : assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(enable))
  else $error("gr_ram_sp: unknown enable");

  a_ctrl_known : assert property (@(posedge clk) disable iff (!rst_n)
    enable |-> !$isunknown({write, addr}))
  else $error("gr_ram_sp: unknown control");

endmodule
