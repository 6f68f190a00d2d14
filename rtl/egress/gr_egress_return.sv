// Returning beats of the egress reads, framed and rewritten into output FIFO entries.
module gr_egress_return #(
    parameter gr_pkg::gr_cfg_t CFG = gr_pkg::GR_CFG_FULL,
    parameter type cell_beat_t = logic,
    parameter type tag_t = logic,
    parameter type entry_t = logic,
    parameter int unsigned OPEN_SLOTS = 4,
    localparam int unsigned OPEN_W = $clog2(OPEN_SLOTS)
) (
    input  logic                        clk,
    // The assertions' disable iff reads rst_n, which lint counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                        rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                        link_up,
    input  logic                        global_port,
    input  logic                        start,
    input  tag_t                        rd_tag,
    input  cell_beat_t                  rd_beat,
    output logic                        beat_valid,
    output logic                        push,
    output entry_t                      push_entry,
    output logic       [OPEN_SLOTS-1:0] open,
    output logic       [    OPEN_W-1:0] alloc
);

  import gr_pkg::*;

  localparam int unsigned BEAT_BYTES = gr_keep_w(CFG);
  localparam int unsigned LANE_W = gr_clog2(BEAT_BYTES);

  // RETURN ALIGNMENT
  tag_t beat0_tag;
  tag_t beat1_tag_q;
  tag_t rx_tag;
  logic rx_valid;
  logic rx_beat_index;

  gr_delay #(
      .T     (tag_t),
      .STAGES(GR_OBUF_RD_LAT)
  ) u_tag_delay (
      .clk  (clk),
      .rst_n(rst_n),
      .in   (rd_tag),
      .out  (beat0_tag)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat1_tag_q <= '0;
    end else begin
      beat1_tag_q <= beat0_tag;
    end
  end

  assign rx_tag        = beat0_tag.valid ? beat0_tag : beat1_tag_q;
  assign rx_valid      = rx_tag.valid;
  assign rx_beat_index = !beat0_tag.valid;

  // BEAT CLASSIFY
  logic [OPEN_SLOTS-1:0] lost_q;
  logic                  rx_header;
  logic                  rx_last;
  logic                  rx_discard;
  logic                  rx_push;
  logic                  rx_poison_q;
  logic                  rx_poison;
  logic                  rx_err;

  assign rx_header = rx_valid && rx_tag.first && !rx_beat_index;
  assign rx_last = rx_valid && rx_tag.last && (rx_beat_index == rx_tag.last_odd);
  assign rx_discard = rx_valid && rx_tag.last && rx_beat_index && !rx_tag.last_odd;
  assign rx_push = rx_valid && !rx_discard;
  assign rx_poison = rx_last && (rx_poison_q || rd_beat.sb.poison);
  assign rx_err = rx_last && (rx_poison || lost_q[rx_tag.slot] || !link_up);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_poison_q <= 1'b0;
    end else if (rx_push) begin
      rx_poison_q <= !rx_last && ((rx_poison_q && !rx_header) || rd_beat.sb.poison);
    end
  end

  // OPEN PACKET TRACKING
  // One entry per packet from its start to its last beat entering the FIFO. It records
  // whether link_up fell in that window, including the cycles between the last rd and
  // the first returning beat.
  logic [OPEN_SLOTS-1:0] open_q;
  logic [    OPEN_W-1:0] alloc_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q  <= '0;
      lost_q  <= '0;
      alloc_q <= '0;
    end else begin
      for (int slot = 0; slot < OPEN_SLOTS; slot++) begin
        if (start && (alloc_q == OPEN_W'(slot))) begin
          open_q[slot] <= 1'b1;
          lost_q[slot] <= 1'b0;
        end else begin
          if (rx_last && (rx_tag.slot == OPEN_W'(slot))) begin
            open_q[slot] <= 1'b0;
          end
          if (open_q[slot] && !link_up) begin
            lost_q[slot] <= 1'b1;
          end
        end
      end
      if (start) begin
        alloc_q <= alloc_q + 1'b1;
      end
    end
  end

  assign open  = open_q;
  assign alloc = alloc_q;

  // HEADER REWRITE
  gr_hdr_t                   hdr_in;
  gr_hdr_t                   hdr_out;
  logic    [GR_HDR_BITS-1:0] hdr_fields;
  logic    [GR_HDR_BITS-1:0] hdr_bytes;
  logic    [           15:0] hdr_crc;

  always_comb begin
    hdr_in              = gr_hdr_unpack(rd_beat.data[GR_HDR_BITS-1:0]);
    hdr_out             = hdr_in;
    hdr_out.vc          = rd_beat.sb.vc;
    hdr_out.nonmin      = rd_beat.sb.nonmin;
    hdr_out.inter_group = rd_beat.sb.inter_group;
    hdr_out.ce          = hdr_in.ce || (rd_beat.sb.mark && hdr_in.ect);
    if (global_port) begin
      hdr_out.hop_phase = hdr_in.hop_phase + 1'b1;
    end
    hdr_fields = gr_hdr_pack(rd_beat.data[GR_HDR_BITS-1:0], hdr_out);
  end

  gr_crc16 #(
      .BYTES(GR_CRC_BYTES)
  ) u_crc (
      .data(hdr_fields[8*GR_CRC_BYTES-1:0]),
      .crc (hdr_crc)
  );

  always_comb begin
    hdr_bytes                    = hdr_fields;
    hdr_bytes[8*GR_HB_CRC_HI+:8] = hdr_crc[15:8];
    hdr_bytes[8*GR_HB_CRC_LO+:8] = hdr_crc[7:0];
  end

  // OUTPUT BEAT
  always_comb begin
    push_entry           = '0;
    push_entry.beat.data = rd_beat.data;
    if (rx_header) begin
      push_entry.beat.data[GR_HDR_BITS-1:0] = hdr_bytes;
    end
    for (int lane = 0; lane < BEAT_BYTES; lane++) begin
      push_entry.beat.keep[lane] = !rx_last || (LANE_W'(lane) <= rx_tag.last_lane);
    end
    push_entry.beat.last = rx_last;
    push_entry.beat.err  = rx_err;
    push_entry.beat.vc   = rd_beat.sb.vc;
    push_entry.poison    = rx_poison;
  end

  assign beat_valid = rx_valid;
  assign push       = rx_push;

  // ASSERTIONS
  a_beat_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rd_beat.valid == rx_valid)
  else $error("gr_egress_return: rd_beat out of step with the reads issued");

  a_beat_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    rx_valid |-> (rd_beat.beat == rx_beat_index) && (rd_beat.sb.first == rx_tag.first) &&
        (rd_beat.sb.last == rx_tag.last))
  else $error("gr_egress_return: returning beat does not match its read");

  a_slot_open :
  assert property (@(posedge clk) disable iff (!rst_n) rx_push |-> open_q[rx_tag.slot])
  else $error("gr_egress_return: beat of a packet that is not open");

endmodule
