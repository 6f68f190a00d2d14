// Statistics accumulators of one port slice, flushed into the counter RAM.
module gr_stats_acc #(
    parameter gr_pkg::gr_cfg_t CFG = gr_pkg::GR_CFG_FULL,
    parameter bit OUTPUT_SIDE = 1'b0,
    parameter type st_pkt_t = logic,
    parameter type drop_t = logic,
    parameter type st_upd_t = logic
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  st_pkt_t                   pkt,
    /* verilator lint_off UNUSEDSIGNAL */
    input  drop_t   [            1:0] drop,
    input  st_pkt_t                   mark,
    input  logic    [CFG.classes-1:0] stall,
    /* verilator lint_on UNUSEDSIGNAL */
    output st_upd_t                   upd
);

  localparam int unsigned CLASSES = CFG.classes;
  localparam int unsigned KINDS = OUTPUT_SIDE ? 5 : 3;
  localparam int unsigned ACCS = CLASSES * KINDS;
  localparam int unsigned ACC_W = gr_pkg::GR_STAT_ACC_W;

  // One flush slot of every round is left empty, so gr_stats can read a bank
  // of this slice in that cycle without losing an update.
  localparam int unsigned PERIOD = ACCS + 1;
  localparam int unsigned SLOT_W = $clog2(PERIOD);

  typedef logic [ACC_W-1:0] acc_t;

  // Kinds in accumulator order
  function automatic gr_pkg::gr_stat_e kind_of(int unsigned index);
    if (OUTPUT_SIDE) begin
      case (index)
        0: return gr_pkg::GR_STAT_TX_PKTS;
        1: return gr_pkg::GR_STAT_TX_BYTES;
        2: return gr_pkg::GR_STAT_TX_DROPS;
        3: return gr_pkg::GR_STAT_ECN;
        default: return gr_pkg::GR_STAT_STALL;
      endcase
    end
    case (index)
      0: return gr_pkg::GR_STAT_RX_PKTS;
      1: return gr_pkg::GR_STAT_RX_BYTES;
      default: return gr_pkg::GR_STAT_RX_DROPS;
    endcase
  endfunction

  // INCREMENTS
  acc_t [CLASSES-1:0][KINDS-1:0] increment;

  always_comb begin
    increment = '0;
    for (int unsigned c = 0; c < CLASSES; c++) begin
      if (pkt.valid && (32'(pkt.cls) == c)) begin
        increment[c][0] = acc_t'(1);
        increment[c][1] = acc_t'(pkt.bytes);
      end
      for (int unsigned d = 0; d < 2; d++) begin
        if (drop[d].valid && (32'(drop[d].cls) == c)) begin
          increment[c][2] = increment[c][2] + acc_t'(1);
        end
      end
      if (OUTPUT_SIDE) begin
        if (mark.valid && (32'(mark.cls) == c)) begin
          increment[c][KINDS-2] = acc_t'(1);
        end
        increment[c][KINDS-1] = increment[c][KINDS-1] + acc_t'(stall[c]);
      end
    end
  end

  // ACCUMULATORS
  logic [SLOT_W-1:0] slot_q;
  acc_t [CLASSES-1:0][KINDS-1:0] acc_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= '0;
    end else begin
      slot_q <= (32'(slot_q) == PERIOD - 1) ? '0 : slot_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_q <= '0;
    end else begin
      for (int unsigned c = 0; c < CLASSES; c++) begin
        for (int unsigned k = 0; k < KINDS; k++) begin
          if (32'(slot_q) == c * KINDS + k) begin
            acc_q[c][k] <= increment[c][k];
          end else begin
            acc_q[c][k] <= acc_q[c][k] + increment[c][k];
          end
        end
      end
    end
  end

  // FLUSH
  st_upd_t flush;

  always_comb begin
    flush = '0;
    for (int unsigned c = 0; c < CLASSES; c++) begin
      for (int unsigned k = 0; k < KINDS; k++) begin
        if (32'(slot_q) == c * KINDS + k) begin
          flush.valid = acc_q[c][k] != '0;
          flush.kind  = kind_of(k);
          flush.cls   = $bits(flush.cls)'(c);
          flush.value = acc_q[c][k];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd <= '0;
    end else begin
      upd <= flush;
    end
  end

  // ASSERTIONS
  // An accumulator gathers at most PERIOD cycles of the largest packet.
  if (gr_pkg::gr_max_pkt_bytes(CFG) * PERIOD >= (1 << ACC_W)) begin : g_width_check
    $error("gr_stats_acc: GR_STAT_ACC_W too narrow for the flush period");
  end

  a_bytes_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    pkt.valid |-> (32'(pkt.bytes) <= gr_pkg::gr_max_pkt_bytes(
      CFG
  )))
  else $error("gr_stats_acc: packet longer than the largest packet");

  a_upd_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(upd.valid))
  else $error("gr_stats_acc: unknown update");

endmodule
