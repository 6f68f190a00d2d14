// Cover points of one route unit: the mode of every class and a swap meeting UGAL decisions.
module gr_cover_route (
    input logic clk,
    input logic rst_n,
    input logic req_valid,
    input logic [gr_pkg::GR_CLASS_W-1:0] cls,
    input gr_pkg::gr_class_profile_t profile,
    input logic ugal,
    input logic s1_ugal,  // UGAL lookups in the two stages after it
    input logic s2_ugal,
    input logic swap
);
  import gr_pkg::*;

  logic routed;

  assign routed = req_valid && !profile.ordered;

  // MODE PER CLASS
  c_class0_det :
  cover property (@(posedge clk) disable iff (!rst_n)
      routed && (cls == 2'd0) && (profile.mode == GR_ROUTE_DET));
  c_class0_adaptive :
  cover property (@(posedge clk) disable iff (!rst_n)
      routed && (cls == 2'd0) && (profile.mode == GR_ROUTE_ADAPTIVE));
  c_class0_ugal :
  cover property (@(posedge clk) disable iff (!rst_n)
      routed && (cls == 2'd0) && (profile.mode == GR_ROUTE_UGAL));
  c_class1_det :
  cover property (@(posedge clk) disable iff (!rst_n)
      routed && (cls == 2'd1) && (profile.mode == GR_ROUTE_DET));
  c_class1_adaptive :
  cover property (@(posedge clk) disable iff (!rst_n)
      routed && (cls == 2'd1) && (profile.mode == GR_ROUTE_ADAPTIVE));
  c_class1_ugal :
  cover property (@(posedge clk) disable iff (!rst_n)
      routed && (cls == 2'd1) && (profile.mode == GR_ROUTE_UGAL));
  c_class2_det :
  cover property (@(posedge clk) disable iff (!rst_n)
      routed && (cls == 2'd2) && (profile.mode == GR_ROUTE_DET));
  c_class2_adaptive :
  cover property (@(posedge clk) disable iff (!rst_n)
      routed && (cls == 2'd2) && (profile.mode == GR_ROUTE_ADAPTIVE));
  c_class2_ugal :
  cover property (@(posedge clk) disable iff (!rst_n)
      routed && (cls == 2'd2) && (profile.mode == GR_ROUTE_UGAL));
  c_class3_det :
  cover property (@(posedge clk) disable iff (!rst_n)
      routed && (cls == 2'd3) && (profile.mode == GR_ROUTE_DET));
  c_class3_adaptive :
  cover property (@(posedge clk) disable iff (!rst_n)
      routed && (cls == 2'd3) && (profile.mode == GR_ROUTE_ADAPTIVE));
  c_class3_ugal :
  cover property (@(posedge clk) disable iff (!rst_n)
      routed && (cls == 2'd3) && (profile.mode == GR_ROUTE_UGAL));
  c_ordered :
  cover property (@(posedge clk) disable iff (!rst_n) req_valid && profile.ordered);

  // SWAP DURING UGAL DECISIONS
  c_swap_during_ugal :
  cover property (@(posedge clk) disable iff (!rst_n)
      swap && ((req_valid && ugal) || s1_ugal || s2_ugal));

endmodule
