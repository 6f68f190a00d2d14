// Cover points of the core seen at unit boundaries: drops, memory errors, modes and port events.
module gr_cover_core #(
    parameter gr_pkg::gr_cfg_t CFG = gr_pkg::GR_CFG_FULL,
    parameter type drop_t = logic,
    parameter type ecc_evt_t = logic,
    parameter type st_upd_t = logic,
    parameter type deq_t = logic,
    parameter type csr_cfg_t = logic,
    localparam int unsigned P = CFG.ports
) (
    input logic             clk,
    input logic             rst_n,
    input csr_cfg_t         cfg,
    input logic     [P-1:0] rx_tvalid,
    input logic     [P-1:0] rx_tready,
    input logic     [P-1:0] tx_tvalid,
    input logic     [P-1:0] tx_tready,
    input logic             rt_swap,
    input logic     [P-1:0] disable_busy,
    input drop_t    [P-1:0] drop,
    input drop_t    [P-1:0] ib_drop,
    input drop_t    [P-1:0] ob_drop,
    input drop_t    [P-1:0] eg_drop,
    input ecc_evt_t [P-1:0] ib_ecc,
    input ecc_evt_t [P-1:0] ob_ecc,
    input st_upd_t  [P-1:0] in_upd,
    input st_upd_t  [P-1:0] out_upd,
    input deq_t     [P-1:0] deq
);
  import gr_pkg::*;

  drop_t   [P-1:0] drop_view[4];
  st_upd_t [P-1:0] upd_view [2];

  assign drop_view[0] = drop;
  assign drop_view[1] = ib_drop;
  assign drop_view[2] = ob_drop;
  assign drop_view[3] = eg_drop;
  assign upd_view[0]  = in_upd;
  assign upd_view[1]  = out_upd;

  // DROP CAUSES
  logic [GR_DROP_CAUSES-1:0] cause_seen;

  always_comb begin
    cause_seen = '0;
    for (int source = 0; source < 4; source++) begin
      for (int p = 0; p < P; p++) begin
        if (drop_view[source][p].valid) begin
          cause_seen[drop_view[source][p].cause] = 1'b1;
        end
      end
    end
  end

  // MEMORY ERRORS
  // {uncorrectable, corrected} of each memory kind, input buffer then output buffer
  logic [1:0][GR_MEM_KINDS-1:0][1:0] ecc_seen;

  always_comb begin
    ecc_seen = '0;
    for (int p = 0; p < P; p++) begin
      for (int kind = 0; kind < GR_MEM_KINDS; kind++) begin
        ecc_seen[0][kind] |= {ib_ecc[p].uncorr[kind], ib_ecc[p].corr[kind]};
        ecc_seen[1][kind] |= {ob_ecc[p].uncorr[kind], ob_ecc[p].corr[kind]};
      end
    end
  end

  // STATISTICS EVENTS
  logic ecn_mark;
  logic credit_stall;

  always_comb begin
    ecn_mark     = 1'b0;
    credit_stall = 1'b0;
    for (int side = 0; side < 2; side++) begin
      for (int p = 0; p < P; p++) begin
        if (upd_view[side][p].valid && (upd_view[side][p].kind == GR_STAT_ECN)) begin
          ecn_mark = 1'b1;
        end
        if (upd_view[side][p].valid && (upd_view[side][p].kind == GR_STAT_STALL)) begin
          credit_stall = 1'b1;
        end
      end
    end
  end

  // PACING
  logic [2:0] paced_beat;  // a beat left at 100, 50 or 25 Gb/s

  always_comb begin
    paced_beat = '0;
    for (int p = 0; p < P; p++) begin
      if (tx_tvalid[p] && tx_tready[p]) begin
        paced_beat[0] |= cfg.port_pace[p] == GR_PACE_100G;
        paced_beat[1] |= cfg.port_pace[p] == GR_PACE_50G;
        paced_beat[2] |= cfg.port_pace[p] == GR_PACE_25G;
      end
    end
  end

  logic matched;
  logic traffic;

  always_comb begin
    matched = 1'b0;
    for (int p = 0; p < P; p++) begin
      matched |= deq[p].valid;
    end
  end
  assign traffic = matched || |(rx_tvalid & rx_tready);

  // COVER POINTS
  c_drop_err :
  cover property (@(posedge clk) disable iff (!rst_n) cause_seen[GR_DROP_ERR]);
  c_drop_overrun :
  cover property (@(posedge clk) disable iff (!rst_n) cause_seen[GR_DROP_OVERRUN]);
  c_drop_crc :
  cover property (@(posedge clk) disable iff (!rst_n) cause_seen[GR_DROP_CRC]);
  c_drop_vc :
  cover property (@(posedge clk) disable iff (!rst_n) cause_seen[GR_DROP_VC]);
  c_drop_class :
  cover property (@(posedge clk) disable iff (!rst_n) cause_seen[GR_DROP_CLASS]);
  c_drop_length :
  cover property (@(posedge clk) disable iff (!rst_n) cause_seen[GR_DROP_LENGTH]);
  c_drop_framing :
  cover property (@(posedge clk) disable iff (!rst_n) cause_seen[GR_DROP_FRAMING]);
  c_drop_miss :
  cover property (@(posedge clk) disable iff (!rst_n) cause_seen[GR_DROP_MISS]);
  c_drop_phase :
  cover property (@(posedge clk) disable iff (!rst_n) cause_seen[GR_DROP_PHASE]);
  c_drop_disabled :
  cover property (@(posedge clk) disable iff (!rst_n) cause_seen[GR_DROP_DISABLED]);
  c_drop_link :
  cover property (@(posedge clk) disable iff (!rst_n) cause_seen[GR_DROP_LINK]);
  c_drop_fenced :
  cover property (@(posedge clk) disable iff (!rst_n) cause_seen[GR_DROP_FENCED]);
  c_drop_poison :
  cover property (@(posedge clk) disable iff (!rst_n) cause_seen[GR_DROP_POISON]);
  c_drop_flush :
  cover property (@(posedge clk) disable iff (!rst_n) cause_seen[GR_DROP_FLUSH]);

  c_ecc_in_cell_corr :
  cover property (@(posedge clk) disable iff (!rst_n) ecc_seen[0][GR_MEM_CELL][0]);
  c_ecc_in_cell_uncorr :
  cover property (@(posedge clk) disable iff (!rst_n) ecc_seen[0][GR_MEM_CELL][1]);
  c_ecc_in_ptr_corr :
  cover property (@(posedge clk) disable iff (!rst_n) ecc_seen[0][GR_MEM_PTR][0]);
  c_ecc_in_ptr_uncorr :
  cover property (@(posedge clk) disable iff (!rst_n) ecc_seen[0][GR_MEM_PTR][1]);
  c_ecc_out_cell_corr :
  cover property (@(posedge clk) disable iff (!rst_n) ecc_seen[1][GR_MEM_CELL][0]);
  c_ecc_out_cell_uncorr :
  cover property (@(posedge clk) disable iff (!rst_n) ecc_seen[1][GR_MEM_CELL][1]);
  c_ecc_out_ptr_corr :
  cover property (@(posedge clk) disable iff (!rst_n) ecc_seen[1][GR_MEM_PTR][0]);
  c_ecc_out_ptr_uncorr :
  cover property (@(posedge clk) disable iff (!rst_n) ecc_seen[1][GR_MEM_PTR][1]);

  // The iteration field reads 0 as 1.
  c_iterations_1 :
  cover property (@(posedge clk) disable iff (!rst_n) matched && (cfg.iterations <= 2'd1));
  c_iterations_2 :
  cover property (@(posedge clk) disable iff (!rst_n) matched && (cfg.iterations == 2'd2));
  c_iterations_3 :
  cover property (@(posedge clk) disable iff (!rst_n) matched && (cfg.iterations == 2'd3));

  c_pace_100g :
  cover property (@(posedge clk) disable iff (!rst_n) paced_beat[0]);
  c_pace_50g :
  cover property (@(posedge clk) disable iff (!rst_n) paced_beat[1]);
  c_pace_25g :
  cover property (@(posedge clk) disable iff (!rst_n) paced_beat[2]);

  c_ecn_mark :
  cover property (@(posedge clk) disable iff (!rst_n) ecn_mark);
  c_credit_stall :
  cover property (@(posedge clk) disable iff (!rst_n) credit_stall);
  c_swap_under_traffic :
  cover property (@(posedge clk) disable iff (!rst_n) rt_swap && traffic);
  c_port_disable :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(|disable_busy));

endmodule
