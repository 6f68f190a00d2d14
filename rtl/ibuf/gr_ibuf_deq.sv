// Dequeue pipeline, head and descriptor RAMs, filler and crossbar output of the input buffer.
module gr_ibuf_deq #(
    parameter gr_pkg::gr_cfg_t CFG = gr_pkg::GR_CFG_FULL,
    parameter type deq_t = logic,
    parameter type cell_beat_t = logic,
    parameter type head_t = logic,
    parameter type link_word_t = logic,
    parameter type desc_t = logic,
    localparam int unsigned PORT_W = gr_pkg::gr_port_w(CFG),
    localparam int unsigned VCS = gr_pkg::gr_vcs(CFG),
    localparam int unsigned VOQ_W = gr_pkg::gr_voq_w(CFG),
    localparam int unsigned ADDR_W = gr_pkg::gr_ibuf_addr_w(CFG),
    localparam int unsigned HEAD_W = PORT_W + gr_pkg::gr_clog2(VCS),
    localparam int unsigned CELL_BITS = gr_pkg::gr_cell_bits(CFG),
    localparam int unsigned ANN_W = $clog2(CFG.ann_depth + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic slot_start,
    input logic reinit,
    input logic [PORT_W-1:0] port_index,
    input deq_t deq,
    input logic [CFG.ports-1:0][VCS-1:0] voq_filler,
    input logic scrub_enable,
    input logic [gr_pkg::GR_SCRUB_W-1:0] scrub_interval,
    // Head read by the flush walk, second cycle of a slot
    input logic flush_head_rd_en,
    input logic [HEAD_W-1:0] flush_head_index,
    // Link, second cycle of a slot: head and descriptor of the new packet
    input logic link_valid,
    input logic link_empty,
    input logic [HEAD_W-1:0] link_head_index,
    input logic [gr_pkg::GR_VC_W-1:0] link_in_vc,
    input logic [ADDR_W-1:0] link_first,
    input desc_t link_desc,
    // Stage 1, second cycle of a slot
    output logic deq1_valid,
    output logic deq1_read,  // cell and link read
    output logic [VOQ_W-1:0] deq1_voq,
    output logic [HEAD_W-1:0] deq1_head_index,
    output logic head_lost,
    // Stage 2, first cycle of the next slot
    output logic deq2_valid,
    output logic [VOQ_W-1:0] deq2_voq,
    output logic [HEAD_W-1:0] deq2_head_index,
    output logic [ADDR_W-1:0] deq2_addr,
    output logic [ADDR_W-1:0] deq2_first,
    output logic deq2_last,
    output logic [gr_pkg::GR_VC_W-1:0] deq2_in_vc,
    input logic remain,  // the VOQ holds more cells
    output logic link_lost,
    output logic release_valid,
    output logic defer_valid,
    output logic [VOQ_W-1:0] deq3_voq,
    // Filler lengths
    input logic [ANN_W-1:0] filler_announced,
    output logic filler_read,
    // Link RAM reads: the announce pipeline and the flush walk give way to the filler
    // tracker and the dequeue
    input logic ann_link_rd_en,
    input logic [ADDR_W-1:0] ann_link_rd_addr,
    input logic flush_link_rd_en,
    input logic [ADDR_W-1:0] flush_link_rd_addr,
    output logic link_rd_en,
    output logic [ADDR_W-1:0] link_rd_addr,
    // Head and descriptor RAMs, errors as {uncorrectable, corrected}
    output head_t head_rd_data,
    output logic [1:0] head_err,
    output logic [1:0] head_scrub_err,
    output logic head_hold,
    output logic head_ready,
    output logic [1:0] desc_err,
    // Cell and link RAM read data
    input logic [CELL_BITS-1:0] cell_rd_data,
    input logic cell_uncorr,
    input link_word_t link_rd_data,
    input logic link_uncorr,
    output cell_beat_t xb_out
);

  import gr_pkg::*;

  localparam int unsigned VC_IDX_W = gr_clog2(VCS);
  localparam int unsigned CELLS_W = gr_cells_w(CFG);
  localparam int unsigned BEAT_BITS = CFG.beat_bits;
  localparam int unsigned VC_W = GR_VC_W;

  typedef logic [VOQ_W-1:0] voq_t;
  typedef logic [HEAD_W-1:0] head_index_t;
  typedef logic [CELLS_W-1:0] cells_t;
  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [ANN_W-1:0] ann_count_t;

  function automatic voq_t voq_of(logic [PORT_W-1:0] port, logic [VC_IDX_W-1:0] vc);
    return voq_t'(port) * voq_t'(VCS) + voq_t'(vc);
  endfunction

  // HEAD AND DESCRIPTOR RAMS
  // The head RAM is indexed by port and VC side by side, so a dequeue addresses it
  // without arithmetic. The dequeue reads it in the first cycle of a slot and writes
  // the new head in the next first cycle. A link into an empty VOQ writes it in the
  // second cycle, where the flush walk also reads it, so its scrubber runs only there.
  logic        head_wr_en;
  head_index_t head_wr_addr;
  head_t       head_wr_data;
  logic        head_rd_en;
  head_index_t head_rd_addr;
  head_t       deq_head_wr_data;
  logic        deq_head_wr_en;
  logic        desc_rd_en;
  addr_t       desc_rd_addr;
  desc_t       desc_rd_data;
  logic        head_uncorr;
  logic        desc_uncorr;

  // The dequeue writes in the first cycle of a slot and the link in the second, so the
  // registered link_valid steers address and data. The late link_empty reaches only
  // the enable, behind the encoder.
  always_comb begin
    head_rd_en   = deq.valid || flush_head_rd_en;
    head_rd_addr = flush_head_rd_en ? flush_head_index : {deq.port, deq.vc[VC_IDX_W-1:0]};
    head_wr_en   = deq_head_wr_en || (link_valid && link_empty);
    head_wr_addr = deq2_head_index;
    head_wr_data = deq_head_wr_data;
    if (link_valid) begin
      head_wr_addr = link_head_index;
      head_wr_data = '{
          addr: link_first,
          last: (link_desc.cells == cells_t'(1)),
          index: '0,
          in_vc: link_in_vc,
          first: link_first
      };
    end
  end

  gr_ram_1r1w #(
      .DEPTH(CFG.ports << VC_IDX_W),
      .WIDTH($bits(head_t)),
      .SCRUB(1'b1)
  ) u_head_ram (
      .clk           (clk),
      .rst_n         (rst_n),
      .wr_en         (head_wr_en),
      .wr_addr       (head_wr_addr),
      .wr_data       (head_wr_data),
      .rd_en         (head_rd_en),
      .rd_addr       (head_rd_addr),
      .rd_data       (head_rd_data),
      .rd_err        (head_err),
      .scrub_en      (scrub_enable && !slot_start),
      .scrub_interval(scrub_interval),
      .scrub_err     (head_scrub_err),
      .scrub_hold    (head_hold),
      .init_done     (head_ready)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  gr_ram_1r1w #(
      .DEPTH(CFG.ibuf_cells),
      .WIDTH($bits(desc_t))
  ) u_desc_ram (
      .clk           (clk),
      .rst_n         (rst_n),
      .wr_en         (link_valid),
      .wr_addr       (link_first),
      .wr_data       (link_desc),
      .rd_en         (desc_rd_en),
      .rd_addr       (desc_rd_addr),
      .rd_data       (desc_rd_data),
      .rd_err        (desc_err),
      .scrub_en      (1'b0),
      .scrub_interval('0),
      .scrub_err     (),
      .scrub_hold    (),
      .init_done     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign head_uncorr = head_err[1];
  assign desc_uncorr = desc_err[1];

  // DEQUEUE PIPELINE
  // Cycle 0 reads the head, 1 reads the cell and its link and counts a finished
  // packet, 2 writes the new head and reads the descriptor, 3 stages the cell,
  // 4 loads beat 0, which is at xb_out in cycle 5. A dequeue of a VOQ whose pointers
  // were lost reads no RAM and sends a poisoned filler cell.
  typedef struct packed {
    logic            valid;
    logic            filler;
    voq_t            voq;
    head_index_t     head_index;
    logic [VC_W-1:0] vc;
  } deq_stage_t;

  deq_stage_t deq1_q;
  deq_stage_t deq2_q;
  head_t      deq2_head_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // Stage 3 copies whole stage words. Not all of the head word is needed there.
  deq_stage_t deq3_q;
  head_t      deq3_head_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       deq3_link_lost_q;
  logic       deq1_filler;
  logic       deq_first;
  logic       cell_lost;
  logic       desc_lost;

  // A VC code past the last VC reads as no filler, so the read never passes the end of
  // the array.
  function automatic logic filler_at(logic [CFG.ports-1:0][VCS-1:0] flags, head_index_t index);
    filler_at = 1'b0;
    for (int vc = 0; vc < VCS; vc++) begin
      if (index[VC_IDX_W-1:0] == VC_IDX_W'(vc)) begin
        filler_at = flags[index[HEAD_W-1:VC_IDX_W]][vc];
      end
    end
  endfunction

  // The VOQ's filler flag is looked up from the registered dequeue. A flag set by the
  // dequeue of the previous slot is already in place by then.
  assign head_lost   = deq1_q.valid && head_uncorr;
  assign deq1_filler = deq1_q.valid && (head_lost || filler_at(voq_filler, deq1_q.head_index));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deq1_q           <= '0;
      deq2_q           <= '0;
      deq3_q           <= '0;
      deq2_head_q      <= '0;
      deq3_head_q      <= '0;
      deq3_link_lost_q <= 1'b0;
    end else begin
      deq1_q.valid <= deq.valid;
      deq1_q.voq <= voq_of(deq.port, deq.vc[VC_IDX_W-1:0]);
      deq1_q.head_index <= {deq.port, deq.vc[VC_IDX_W-1:0]};
      deq1_q.vc <= deq.vc;
      deq2_q <= deq1_q;
      deq2_q.filler <= deq1_filler;
      deq3_q <= deq2_q;
      deq3_link_lost_q <= link_lost;
      if (deq1_q.valid) begin
        deq2_head_q <= head_rd_data;
      end
      if (deq2_q.valid) begin
        deq3_head_q <= deq2_head_q;
      end
    end
  end

  // The first cell of a packet holds the descriptor, so it is freed one cycle after
  // the last cell of the packet.
  assign deq_first = (deq2_head_q.addr == deq2_head_q.first);
  assign release_valid = deq2_q.valid && !deq2_q.filler && (!deq_first || deq2_head_q.last);
  assign defer_valid = deq2_q.valid && !deq2_q.filler && deq2_head_q.last && !deq_first;

  // FILLER
  // After a link lost in the middle of a packet, the rest of the packet and the
  // packets announced behind it are sent as filler with their own lengths. The
  // descriptor gives the broken packet's length and last cell, and the link word of
  // each packet's last cell gives the next packet's. These words are read one after
  // the other as soon as the previous one is back, so each length is known two
  // cycles before the first filler cell of its packet can be staged. One VOQ is
  // tracked at a time. Other filler, and filler whose lengths could not be read,
  // goes out as one-cell packets.
  localparam int unsigned MORE_W = $clog2(CFG.ann_depth + 1);

  typedef struct packed {
    logic              valid;
    head_index_t       head_index;
    cells_t            cells;        // packet being sent
    cells_t            left;         // its cells still to come
    logic [MORE_W-1:0] more;         // announced packets behind, lengths not read yet
    logic              read_due;     // read the link word at read_addr
    addr_t             read_addr;
    logic              next_valid;   // the packet behind it
    cells_t            next_cells;
    logic              after_valid;  // and the one behind that
    cells_t            after_cells;
  } filler_track_t;

  filler_track_t filler_track_q;
  filler_track_t filler_track_d;
  logic          filler_match;
  logic          filler_in_packet;
  logic          filler_next;
  logic          filler_first;
  logic          filler_last;
  cells_t        filler_cells;
  logic          filler_free;
  logic          filler_read_q;

  assign filler_match = filler_track_q.valid && (filler_track_q.head_index == deq3_q.head_index);
  assign filler_in_packet = filler_match && (filler_track_q.left != '0);
  assign filler_next = filler_match && (filler_track_q.left == '0) && filler_track_q.next_valid;
  assign filler_first = !filler_in_packet;

  always_comb begin
    filler_last  = 1'b1;
    filler_cells = cells_t'(1);
    if (filler_in_packet) begin
      filler_last  = (filler_track_q.left == cells_t'(1));
      filler_cells = filler_track_q.cells;
    end else if (filler_next) begin
      filler_last  = (filler_track_q.next_cells == cells_t'(1));
      filler_cells = filler_track_q.next_cells;
    end
  end

  // A new VOQ is tracked only once the last one has no filler left to send.
  assign filler_free = !filler_track_q.valid || ((filler_track_q.left == '0)
      && !filler_track_q.next_valid && (filler_track_q.more == '0) && !filler_read_q);

  // The link read takes the first cycle of a slot ahead of the announce pipeline.
  assign filler_read = slot_start && filler_track_q.valid && filler_track_q.read_due;

  always_comb begin
    filler_track_d = filler_track_q;
    if (filler_read) begin
      filler_track_d.read_due = 1'b0;
    end

    // Packet boundaries as filler is staged
    if (deq3_q.valid && deq3_q.filler && filler_in_packet) begin
      filler_track_d.left = filler_track_q.left - 1'b1;
    end else if (deq3_q.valid && deq3_q.filler && filler_next) begin
      filler_track_d.cells       = filler_track_q.next_cells;
      filler_track_d.left        = filler_track_q.next_cells - 1'b1;
      filler_track_d.next_valid  = filler_track_q.after_valid;
      filler_track_d.next_cells  = filler_track_q.after_cells;
      filler_track_d.after_valid = 1'b0;
    end

    // Length read back. A lost word ends the reads.
    if (filler_read_q) begin
      if (link_uncorr) begin
        filler_track_d.more = '0;
      end else begin
        filler_track_d.more      = filler_track_q.more - 1'b1;
        filler_track_d.read_due  = (filler_track_q.more != MORE_W'(1));
        filler_track_d.read_addr = link_rd_data.pkt_last;
        if (!filler_track_d.next_valid) begin
          filler_track_d.next_valid = 1'b1;
          filler_track_d.next_cells = link_rd_data.pkt_cells;
        end else begin
          filler_track_d.after_valid = 1'b1;
          filler_track_d.after_cells = link_rd_data.pkt_cells;
        end
      end
    end

    if (deq3_q.valid && deq3_link_lost_q && !deq3_head_q.last && filler_free) begin
      filler_track_d            = '0;
      filler_track_d.valid      = 1'b1;
      filler_track_d.head_index = deq3_q.head_index;
      filler_track_d.cells      = desc_rd_data.cells;
      filler_track_d.left       = desc_rd_data.cells - deq3_head_q.index - 1'b1;
      filler_track_d.more       = MORE_W'(filler_announced - 1'b1);
      filler_track_d.read_due   = (filler_announced > ann_count_t'(1));
      filler_track_d.read_addr  = desc_rd_data.last;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filler_track_q <= '0;
      filler_read_q  <= 1'b0;
    end else if (reinit) begin
      filler_track_q <= '0;
      filler_read_q  <= 1'b0;
    end else begin
      filler_track_q <= filler_track_d;
      filler_read_q  <= filler_read;
    end
  end

  // CROSSBAR OUTPUT
  typedef struct packed {
    logic [CELL_BITS-1:0] data;
    logic                 first;
    logic                 last;
    logic                 poison;
    desc_t                desc;
    logic [VC_W-1:0]      vc;
  } out_stage_t;

  out_stage_t out_q;
  logic       out_valid_q;
  cell_beat_t xb_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= deq3_q.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (deq3_q.valid) begin
      out_q.data   <= cell_rd_data;
      out_q.first  <= deq3_q.filler ? filler_first : (deq3_head_q.addr == deq3_head_q.first);
      out_q.last   <= deq3_q.filler ? filler_last : deq3_head_q.last;
      out_q.poison <= deq3_q.filler || cell_lost || desc_lost;
      out_q.desc   <= desc_rd_data;
      out_q.vc     <= deq3_q.vc;
      if (deq3_q.filler) begin
        out_q.desc       <= '0;
        out_q.desc.cells <= filler_cells;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xb_q <= '0;
    end else if (slot_start) begin
      xb_q.valid          <= out_valid_q;
      xb_q.beat           <= 1'b0;
      xb_q.data           <= out_q.data[0+:BEAT_BITS];
      xb_q.sb.first       <= out_q.first;
      xb_q.sb.last        <= out_q.last;
      xb_q.sb.pkt_cells   <= out_q.desc.cells;
      xb_q.sb.pkt_bytes   <= out_q.desc.bytes;
      xb_q.sb.vc          <= out_q.vc;
      xb_q.sb.src         <= port_index;
      xb_q.sb.nonmin      <= out_q.desc.nonmin;
      xb_q.sb.inter_group <= out_q.desc.inter_group;
      xb_q.sb.mark        <= 1'b0;
      xb_q.sb.poison      <= out_q.poison;
    end else begin
      xb_q.valid <= xb_q.valid && !xb_q.beat;
      xb_q.beat  <= 1'b1;
      xb_q.data  <= out_q.data[BEAT_BITS+:BEAT_BITS];
    end
  end

  assign xb_out          = xb_q;

  // STAGE OUTPUTS
  // The cell tag comes from the head word, so a cell word that cannot be corrected
  // only spoils the data. A lost link on the last cell of a VOQ is not used.
  assign deq1_valid      = deq1_q.valid;
  assign deq1_read       = deq1_q.valid && !deq1_filler;
  assign deq1_voq        = deq1_q.voq;
  assign deq1_head_index = deq1_q.head_index;
  assign deq2_valid      = deq2_q.valid;
  assign deq2_voq        = deq2_q.voq;
  assign deq2_head_index = deq2_q.head_index;
  assign deq2_addr       = deq2_head_q.addr;
  assign deq2_first      = deq2_head_q.first;
  assign deq2_last       = deq2_head_q.last;
  assign deq2_in_vc      = deq2_head_q.in_vc;
  assign deq3_voq        = deq3_q.voq;
  assign link_lost       = deq2_q.valid && !deq2_q.filler && remain && link_uncorr;
  assign cell_lost       = deq3_q.valid && !deq3_q.filler && cell_uncorr;
  assign desc_lost       = deq3_q.valid && !deq3_q.filler && desc_uncorr;

  // New head, unless the VOQ is now empty or its next cell was lost
  assign deq_head_wr_en  = deq2_q.valid && !deq2_q.filler && remain && !link_lost;

  always_comb begin
    deq_head_wr_data       = '0;
    deq_head_wr_data.addr  = link_rd_data.next;
    deq_head_wr_data.last  = link_rd_data.next_last;
    deq_head_wr_data.index = deq2_head_q.last ? '0 : deq2_head_q.index + 1'b1;
    deq_head_wr_data.in_vc = link_rd_data.next_in_vc;
    deq_head_wr_data.first = deq2_head_q.last ? link_rd_data.next : deq2_head_q.first;
  end

  assign desc_rd_en   = deq2_q.valid && !deq2_q.filler;
  assign desc_rd_addr = deq2_head_q.first;

  always_comb begin
    link_rd_en   = ann_link_rd_en;
    link_rd_addr = ann_link_rd_addr;
    if (flush_link_rd_en) begin
      link_rd_en   = 1'b1;
      link_rd_addr = flush_link_rd_addr;
    end
    if (filler_read) begin
      link_rd_en   = 1'b1;
      link_rd_addr = filler_track_q.read_addr;
    end
    if (deq1_read) begin
      link_rd_en   = 1'b1;
      link_rd_addr = head_rd_data.addr;
    end
  end

  // ASSERTIONS
  a_deq_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    deq.valid |-> slot_start && (deq.vc < VC_W'(VCS)))
  else $error("gr_ibuf_deq: dequeue outside the first cycle of a slot");

  a_one_link_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    (2'(ann_link_rd_en) + 2'(flush_link_rd_en) + 2'(filler_read) + 2'(deq1_read)) <= 2'd1)
  else $error("gr_ibuf_deq: two reads of the link RAM in one cycle");

  a_shared_link_read :
  assert property (@(posedge clk) disable iff (!rst_n) !(deq1_q.valid && ann_link_rd_en))
  else $error("gr_ibuf_deq: dequeue and announce read the link RAM in one cycle");

  a_head_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(deq_head_wr_en && link_valid))
  else $error("gr_ibuf_deq: dequeue head write in the cycle of a link");

  a_filler_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    filler_track_q.valid |-> (filler_track_q.left < filler_track_q.cells))
  else $error("gr_ibuf_deq: filler count past its packet");

  a_filler_read :
  assert property (@(posedge clk) disable iff (!rst_n) !(filler_read && deq1_read))
  else $error("gr_ibuf_deq: filler and dequeue read the link RAM in one cycle");

  a_xb_timing :
  assert property (@(posedge clk) disable iff (!rst_n)
    deq.valid |-> ##(GR_DEQ_LAT) (xb_out.valid && !xb_out.beat) ##1 (xb_out.valid && xb_out.beat))
  else $error("gr_ibuf_deq: dequeued cell missed its crossbar cycles");

endmodule
