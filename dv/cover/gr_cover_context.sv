// Cover points of one output buffer's reassembly: a disabled input's packet flushed mid-reassembly.
module gr_cover_context (
    input logic clk,
    input logic rst_n,
    input logic splice_valid,
    input logic splice_flush
);

  c_disable_mid_reassembly :
  cover property (@(posedge clk) disable iff (!rst_n) splice_valid && splice_flush);

endmodule
