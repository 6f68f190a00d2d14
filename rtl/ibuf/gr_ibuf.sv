// Input buffer of one input port, holding cells in virtual output queues.
module gr_ibuf #(
    parameter gr_pkg::gr_cfg_t CFG = gr_pkg::GR_CFG_FULL,
    parameter type ib_cell_t = logic,
    parameter type ib_pkt_t = logic,
    parameter type crd_t = logic,
    parameter type ann_t = logic,
    parameter type deq_t = logic,
    parameter type cell_beat_t = logic,
    parameter type csr_cfg_t = logic,
    parameter type drop_t = logic,
    parameter type st_pkt_t = logic,
    parameter type ecc_evt_t = logic,
    parameter type fl_cmd_t = logic,
    localparam int unsigned PORT_W = gr_pkg::gr_port_w(CFG)
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic       [   PORT_W-1:0]                          port_index,
    input  logic                                                crd_enable,
    output crd_t                                                crd_grant,
    input  ib_cell_t                                            ib_cell,
    input  ib_pkt_t                                             ib_pkt,
    output ann_t                                                ann,
    input  deq_t                                                deq,
    output cell_beat_t                                          xb_out,
    output logic                                                init_done,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the scrub and credit fields of the configuration are read here.
    input  csr_cfg_t                                            cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  crd_t                                                crd_release,
    input  logic       [CFG.ports-1:0][gr_pkg::gr_vcs(CFG)-1:0] ob_fence,
    input  fl_cmd_t                                             fl_cmd,
    output logic                                                fl_busy,
    output drop_t                                               drop,
    output st_pkt_t                                             rx_pkt,
    output ecc_evt_t                                            ecc,
    output logic                                                fenced
);

  import gr_pkg::*;

  localparam int unsigned VCS = gr_vcs(CFG);
  localparam int unsigned VC_IDX_W = gr_clog2(VCS);
  localparam int unsigned VOQS = gr_voqs(CFG);
  localparam int unsigned VOQ_W = gr_voq_w(CFG);
  localparam int unsigned ADDR_W = gr_ibuf_addr_w(CFG);
  localparam int unsigned COUNT_W = gr_ibuf_count_w(CFG);
  localparam int unsigned CELLS_W = gr_cells_w(CFG);
  localparam int unsigned BEAT_BITS = CFG.beat_bits;
  localparam int unsigned CELL_BITS = gr_cell_bits(CFG);
  localparam int unsigned VC_W = GR_VC_W;
  localparam int unsigned PORTS = CFG.ports;
  localparam int unsigned HEAD_W = PORT_W + VC_IDX_W;
  localparam int unsigned REC_DEPTH = 8;
  localparam int unsigned CLOSED_DEPTH = 8;

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [VOQ_W-1:0] voq_t;
  typedef logic [HEAD_W-1:0] head_index_t;
  typedef logic [CELLS_W-1:0] cells_t;
  typedef logic [CELL_BITS-1:0] cell_data_t;
  typedef logic [PORT_W-1:0] port_index_t;
  typedef logic [VC_IDX_W-1:0] vc_index_t;
  typedef logic [VC_W-1:0] vc_num_t;
  typedef logic [PORTS-1:0][VCS-1:0] voq_flags_t;  // one bit per VOQ, by port and VC
  typedef logic [$clog2(CFG.ann_depth+1)-1:0] ann_count_t;

  // Dequeued cell as the credit module sees it, with the arrival VC from the head word
  typedef struct packed {logic [VC_W-1:0] in_vc;} cell_tag_t;

  typedef struct packed {cell_tag_t tag;} cell_word_t;

  // Packet descriptor, indexed by the first cell address
  typedef struct packed {
    cells_t                cells;
    logic [GR_LEN_W-1:0]   bytes;
    logic                  nonmin;
    logic [GR_GROUP_W-1:0] inter_group;
    addr_t                 last;
  } desc_t;

  // VOQ head: the cell, whether it ends its packet, its position there, its arrival
  // VC and the first cell of its packet, which a flush must free when the packet
  // has started
  typedef struct packed {
    addr_t           addr;
    logic            last;
    cells_t          index;  // position in its packet
    logic [VC_W-1:0] in_vc;
    addr_t           first;
  } head_t;

  // Link word, with the next cell address in the low bits. The packet fields are
  // written only where one packet meets the next.
  typedef struct packed {
    addr_t           pkt_last;
    cells_t          pkt_cells;
    logic [VC_W-1:0] next_in_vc;
    logic            next_last;
    addr_t           next;
  } link_word_t;

  // Packet whose cells are all written, waiting for its record
  typedef struct packed {
    addr_t           first_addr;
    addr_t           last_addr;
    cells_t          cells;
    logic [VC_W-1:0] in_vc;
  } closed_t;

  function automatic voq_t voq_of(logic [PORT_W-1:0] port, logic [VC_IDX_W-1:0] vc);
    return voq_t'(port) * voq_t'(VCS) + voq_t'(vc);
  endfunction

  // The head RAM is indexed by port and VC side by side, so a dequeue addresses
  // it without arithmetic.
  function automatic head_index_t head_index_of(logic [PORT_W-1:0] port, logic [VC_IDX_W-1:0] vc);
    return {port, vc};
  endfunction

  function automatic logic [GR_CLASS_W-1:0] class_of(logic [VC_W-1:0] vc);
    class_of = '0;
    for (int cls = 1; cls < CFG.classes; cls++) begin
      if (vc >= VC_W'(cls * CFG.vcs_per_class)) begin
        class_of = GR_CLASS_W'(cls);
      end
    end
  endfunction

  // SLOT PHASE
  logic phase_q;
  logic slot_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= 1'b0;
    end else begin
      phase_q <= !phase_q;
    end
  end

  assign slot_start = !phase_q;

  // RAM PORTS
  logic              cell_enable;
  logic              cell_write;
  addr_t             cell_addr;
  cell_data_t        cell_wdata;
  cell_data_t        cell_ram_rdata;
  cell_word_t        cell_rdata;

  logic              head_wr_en;
  head_index_t       head_wr_addr;
  head_t             head_wr_data;
  logic              head_rd_en;
  head_index_t       head_rd_addr;
  head_t             head_rd_data;

  logic              tail_wr_en;
  voq_t              tail_wr_addr;
  addr_t             tail_wr_data;
  logic              tail_rd_en;
  voq_t              tail_rd_addr;
  addr_t             tail_rd_data;

  logic              link_wr_en;
  addr_t             link_wr_addr;
  link_word_t        link_wr_data;
  logic              link_rd_en;
  addr_t             link_rd_addr;
  link_word_t        link_rd_data;

  logic              desc_wr_en;
  addr_t             desc_wr_addr;
  desc_t             desc_wr_data;
  logic              desc_rd_en;
  addr_t             desc_rd_addr;
  desc_t             desc_rd_data;

  // Read errors, {uncorrectable, corrected}, and scrubber state
  logic        [1:0] cell_err;
  logic        [1:0] head_err;
  logic        [1:0] head_scrub_err;
  logic              head_hold;
  logic              head_ready;
  logic        [1:0] tail_err;
  logic        [1:0] tail_scrub_err;
  logic              tail_hold;
  logic              tail_ready;
  logic        [1:0] link_err;
  logic        [1:0] link_scrub_err;
  logic              link_hold;
  logic              link_ready;
  logic        [1:0] desc_err;

  // Requests from the announce pipeline
  logic              ann_tail_rd_en;
  voq_t              ann_tail_rd_addr;
  logic              ann_link_rd_en;
  addr_t             ann_link_rd_addr;

  // Flush and fences
  logic              flush_busy;
  logic              reinit;
  logic              discard;
  logic              own_command;
  logic              flush_mask_valid;
  port_index_t       flush_mask_port;
  logic              mask_valid;
  port_index_t       mask_port;
  logic              flush_pick_hold;
  logic              flush_tail_slot;
  logic              flush_tail_rd_en;
  logic              flush_head_rd_en;
  logic              flush_link_rd_en;
  addr_t             flush_link_rd_addr;
  voq_t              flush_voq;
  vc_index_t         flush_vc;
  logic              flush_voq_busy;
  logic              flush_clear;
  logic              flush_drop_valid;
  vc_num_t           flush_drop_in_vc;
  logic              drain_done;
  voq_flags_t        voq_fence_q;
  voq_flags_t        voq_filler_q;
  logic              tail_hold_q;
  logic              ann_fence_valid;
  port_index_t       ann_fence_port;
  vc_index_t         ann_fence_vc;
  logic              ann_ptr_corr;
  logic              ann_ptr_uncorr;
  logic              ann_ptr_ready;

  // Uncorrectable pointer and cell words, each in the cycle its read data arrives. The
  // link read by the last cell of a VOQ is not used, so a lost word there is only counted.
  logic              head_lost;
  logic              link_lost_deq;
  logic              link_lost_ann;
  logic              link_lost_flush;
  logic              tail_lost_ann;
  logic              tail_lost_link;
  logic              cell_lost;
  logic              desc_lost;
  ann_count_t        filler_announced;
  logic              filler_read;

  // A command for another output masks that output's VOQs from its own cycle on, so
  // nothing for them is linked or announced after the scheduler has cleared them.
  assign own_command = fl_cmd.valid && (fl_cmd.port == port_index);
  assign mask_valid  = flush_mask_valid || (fl_cmd.valid && !own_command);
  assign mask_port   = flush_mask_valid ? flush_mask_port : fl_cmd.port;

  // CELL ARRIVAL
  // Every cell is registered and written at the next slot start. With one cell
  // per slot the register is free again by then.
  typedef struct packed {
    logic                 first;
    logic                 last;
    logic [VC_W-1:0]      in_vc;
    logic [CELL_BITS-1:0] data;
  } held_cell_t;

  logic       hold_valid_q;
  held_cell_t hold_cell_q;
  logic       write_go;
  logic       alloc_valid;
  addr_t      alloc_addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= 1'b0;
    end else if (reinit) begin
      hold_valid_q <= 1'b0;
    end else if (ib_cell.valid) begin
      hold_valid_q <= 1'b1;
    end else if (write_go) begin
      hold_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (ib_cell.valid) begin
      hold_cell_q.first <= ib_cell.first;
      hold_cell_q.last  <= ib_cell.last;
      hold_cell_q.in_vc <= ib_cell.in_vc;
      hold_cell_q.data  <= ib_cell.data;
    end
  end

  assign write_go = slot_start && hold_valid_q;

  // PACKET ASSEMBLY
  logic                                 open_q;
  logic                                 complete_q;
  addr_t                                asm_first_q;
  addr_t                                asm_last_q;
  cells_t                               asm_cells_q;
  logic    [                  VC_W-1:0] asm_in_vc_q;
  logic                                 take_open;
  logic                                 rec_go;
  logic                                 closed_push;
  closed_t                              closed_current;
  closed_t                              closed_head;
  logic                                 closed_empty;
  logic                                 closed_full;
  /* verilator lint_off UNUSEDSIGNAL */
  // Occupancy outputs of the two packet queues are not needed here.
  logic    [$clog2(CLOSED_DEPTH+1)-1:0] closed_count;
  logic    [   $clog2(REC_DEPTH+1)-1:0] rec_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign closed_current = '{
          first_addr: asm_first_q,
          last_addr: asm_last_q,
          cells: asm_cells_q,
          in_vc: asm_in_vc_q
      };

  // A packet dropped part way has no last cell. It is closed by the next first cell
  // or taken directly by its record.
  assign closed_push = ((write_go && hold_cell_q.first && open_q && !take_open)
      || (!slot_start && complete_q)) && !reinit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q      <= 1'b0;
      complete_q  <= 1'b0;
      asm_first_q <= '0;
      asm_last_q  <= '0;
      asm_cells_q <= '0;
      asm_in_vc_q <= '0;
    end else if (reinit) begin
      open_q     <= 1'b0;
      complete_q <= 1'b0;
    end else begin
      if (!slot_start && complete_q) begin
        open_q     <= 1'b0;
        complete_q <= 1'b0;
      end else if (write_go) begin
        open_q     <= 1'b1;
        complete_q <= hold_cell_q.last;
        asm_last_q <= alloc_addr;
        if (hold_cell_q.first) begin
          asm_first_q <= alloc_addr;
          asm_cells_q <= cells_t'(1);
          asm_in_vc_q <= hold_cell_q.in_vc;
        end else begin
          asm_cells_q <= asm_cells_q + 1'b1;
        end
      end else if (take_open) begin
        open_q <= 1'b0;
      end
    end
  end

  gr_fifo #(
      .T    (closed_t),
      .DEPTH(CLOSED_DEPTH)
  ) u_closed_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (closed_push),
      .push_data(closed_current),
      .pop      ((rec_go || discard) && !closed_empty),
      .pop_data (closed_head),
      .empty    (closed_empty),
      .full     (closed_full),
      .count    (closed_count)
  );

  // PACKET RECORDS
  logic    rec_empty;
  logic    rec_full;
  ib_pkt_t rec_head;
  closed_t rec_target;
  voq_t    rec_voq;

  gr_fifo #(
      .T    (ib_pkt_t),
      .DEPTH(REC_DEPTH)
  ) u_rec_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (ib_pkt.valid),
      .push_data(ib_pkt),
      .pop      (rec_go || (discard && !rec_empty)),
      .pop_data (rec_head),
      .empty    (rec_empty),
      .full     (rec_full),
      .count    (rec_count)
  );

  // One record per slot, in the first cycle, so the link lands in the second. A
  // record may overtake its last cell while that cell is still held, so an open
  // packet is only taken when no cell is held.
  // Records wait while a flush reads a tail in the same cycle, and are discarded
  // after a reinit.
  assign rec_go = slot_start && !rec_empty && (!closed_empty || (open_q && !hold_valid_q))
      && !flush_tail_slot && !reinit && !discard && !tail_hold_q;
  assign take_open = rec_go && closed_empty;
  assign rec_target = closed_empty ? closed_current : closed_head;
  assign rec_voq = voq_of(rec_head.port, rec_head.vc[VC_IDX_W-1:0]);

  // LINK-TIME DROPS
  // A packet for a fenced output VC or a fenced VOQ is dropped instead of
  // linked, and so is one for the output being flushed.
  logic             rec_fenced;
  logic             rec_flushed;
  logic             rec_drop;
  logic             own_drop;
  gr_pkg::gr_drop_e own_drop_cause;

  assign rec_fenced = ob_fence[rec_head.port][rec_head.vc[VC_IDX_W-1:0]]
      || voq_fence_q[rec_head.port][rec_head.vc[VC_IDX_W-1:0]];
  assign rec_flushed = mask_valid && (rec_head.port == mask_port);
  assign rec_drop = rec_head.drop || rec_fenced || rec_flushed;
  assign own_drop = rec_go && !rec_head.drop && (rec_fenced || rec_flushed);
  assign own_drop_cause = rec_flushed ? GR_DROP_FLUSH : GR_DROP_FENCED;

  // LINK INTO VOQ
  typedef struct packed {
    logic            valid;
    voq_t            voq;
    head_index_t     head_index;
    logic [VC_W-1:0] in_vc;
    addr_t           first_addr;
    addr_t           last_addr;
    desc_t           desc;
  } link_t;

  link_t link_q;
  logic  link_empty;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_q <= '0;
    end else begin
      link_q.valid <= rec_go && !rec_drop && !own_command;
      if (rec_go) begin
        link_q.voq              <= rec_voq;
        link_q.head_index       <= head_index_of(rec_head.port, rec_head.vc[VC_IDX_W-1:0]);
        link_q.in_vc            <= rec_target.in_vc;
        link_q.first_addr       <= rec_target.first_addr;
        link_q.last_addr        <= rec_target.last_addr;
        link_q.desc.cells       <= rec_target.cells;
        link_q.desc.bytes       <= rec_head.bytes;
        link_q.desc.nonmin      <= rec_head.nonmin;
        link_q.desc.inter_group <= rec_head.inter_group;
        link_q.desc.last        <= rec_target.last_addr;
      end
    end
  end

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
  logic       deq3_poison_q;
  logic       deq3_link_lost_q;
  logic       deq1_filler;
  logic       deq_remain;
  logic       release_valid;
  logic       defer_valid;
  logic       deq_first;

  // The VOQ's filler flag is looked up from the registered dequeue. A flag set by the
  // dequeue of the previous slot is already in place by then.
  assign deq1_filler = deq1_q.valid && (head_lost
      || voq_filler_q[deq1_q.head_index[HEAD_W-1:VC_IDX_W]][deq1_q.head_index[VC_IDX_W-1:0]]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deq1_q           <= '0;
      deq2_q           <= '0;
      deq3_q           <= '0;
      deq2_head_q      <= '0;
      deq3_head_q      <= '0;
      deq3_poison_q    <= 1'b0;
      deq3_link_lost_q <= 1'b0;
    end else begin
      deq1_q.valid <= deq.valid;
      deq1_q.voq <= voq_of(deq.port, deq.vc[VC_IDX_W-1:0]);
      deq1_q.head_index <= head_index_of(deq.port, deq.vc[VC_IDX_W-1:0]);
      deq1_q.vc <= deq.vc;
      deq2_q <= deq1_q;
      deq2_q.filler <= deq1_filler;
      deq3_q <= deq2_q;
      deq3_poison_q <= cell_lost;
      deq3_link_lost_q <= link_lost_deq;
      if (deq1_q.valid) begin
        deq2_head_q <= head_rd_data;
      end
      if (deq2_q.valid) begin
        deq3_head_q <= deq2_head_q;
      end
    end
  end

  // The cell tag comes from the head word, so a cell word that cannot be corrected
  // only spoils the data. The first cell of a packet holds the descriptor, so it is
  // freed one cycle after the last cell of the packet.
  assign deq_first = (deq2_head_q.addr == deq2_head_q.first);
  assign cell_rdata.tag.in_vc = deq2_head_q.in_vc;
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
      if (link_err[1]) begin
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
      out_q.data   <= cell_ram_rdata;
      out_q.first  <= deq3_q.filler ? filler_first : (deq3_head_q.addr == deq3_head_q.first);
      out_q.last   <= deq3_q.filler ? filler_last : deq3_head_q.last;
      out_q.poison <= deq3_q.filler || deq3_poison_q || desc_lost;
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

  assign xb_out = xb_q;

  // RAM PORT SCHEDULE
  always_comb begin
    cell_enable = 1'b0;
    cell_write  = 1'b0;
    cell_addr   = alloc_addr;
    cell_wdata  = hold_cell_q.data;
    if (write_go) begin
      cell_enable = 1'b1;
      cell_write  = 1'b1;
    end else if (deq1_q.valid && !deq1_filler) begin
      cell_enable = 1'b1;
      cell_addr   = head_rd_data.addr;
    end
  end

  always_comb begin
    head_rd_en = deq.valid || flush_head_rd_en;
    head_rd_addr = flush_head_rd_en ? head_index_of(flush_mask_port, flush_vc) :
        head_index_of(deq.port, deq.vc[VC_IDX_W-1:0]);
    head_wr_en = 1'b0;
    head_wr_addr = deq2_q.head_index;
    head_wr_data = '{
        addr: link_rd_data.next,
        last: link_rd_data.next_last,
        index: deq2_head_q.last ? '0 : deq2_head_q.index + 1'b1,
        in_vc: link_rd_data.next_in_vc,
        first: deq2_head_q.last ? link_rd_data.next : deq2_head_q.first
    };
    if (deq2_q.valid && !deq2_q.filler && deq_remain && !link_lost_deq) begin
      head_wr_en = 1'b1;
    end else if (link_q.valid && link_empty) begin
      head_wr_en = 1'b1;
      head_wr_addr = link_q.head_index;
      head_wr_data = '{
          addr: link_q.first_addr,
          last: (link_q.desc.cells == cells_t'(1)),
          index: '0,
          in_vc: link_q.in_vc,
          first: link_q.first_addr
      };
    end
  end

  assign tail_wr_en   = link_q.valid;
  assign tail_wr_addr = link_q.voq;
  assign tail_wr_data = link_q.last_addr;

  always_comb begin
    tail_rd_en   = ann_tail_rd_en;
    tail_rd_addr = ann_tail_rd_addr;
    if (rec_go && !rec_head.drop) begin
      tail_rd_en   = 1'b1;
      tail_rd_addr = rec_voq;
    end else if (flush_tail_rd_en) begin
      tail_rd_en   = 1'b1;
      tail_rd_addr = flush_voq;
    end
  end

  always_comb begin
    link_wr_en = 1'b0;
    link_wr_addr = asm_last_q;
    link_wr_data = '{
        next: alloc_addr,
        next_last: hold_cell_q.last,
        next_in_vc: hold_cell_q.in_vc,
        pkt_cells: '0,
        pkt_last: '0
    };
    if (write_go && !hold_cell_q.first) begin
      link_wr_en = 1'b1;
    end else if (link_q.valid && !link_empty && !tail_lost_link) begin
      link_wr_en = 1'b1;
      link_wr_addr = tail_rd_data;
      link_wr_data = '{
          next: link_q.first_addr,
          next_last: (link_q.desc.cells == cells_t'(1)),
          next_in_vc: link_q.in_vc,
          pkt_cells: link_q.desc.cells,
          pkt_last: link_q.last_addr
      };
    end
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
    if (deq1_q.valid && !deq1_filler) begin
      link_rd_en   = 1'b1;
      link_rd_addr = head_rd_data.addr;
    end
  end

  assign desc_wr_en   = link_q.valid;
  assign desc_wr_addr = link_q.first_addr;
  assign desc_wr_data = link_q.desc;
  assign desc_rd_en   = deq2_q.valid && !deq2_q.filler;
  assign desc_rd_addr = deq2_head_q.first;

  // RAMS
  // The dequeue reads the head RAM in the first cycle of a slot and the link RAM in
  // the second, at a fixed latency, so their scrubbers run only in the other cycle.
  // The tail RAM's readers can wait, so its scrubber holds them when it must.
  gr_ram_sp #(
      .DEPTH(CFG.ibuf_cells),
      .WIDTH(CELL_BITS)
  ) u_cell_ram (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(cell_enable),
      .write (cell_write),
      .addr  (cell_addr),
      .wdata (cell_wdata),
      .rdata (cell_ram_rdata),
      .rd_err(cell_err)
  );

  gr_ram_1r1w #(
      .DEPTH(PORTS << VC_IDX_W),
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
      .scrub_en      (cfg.scrub_enable && !slot_start),
      .scrub_interval(cfg.scrub_interval),
      .scrub_err     (head_scrub_err),
      .scrub_hold    (head_hold),
      .init_done     (head_ready)
  );

  gr_ram_1r1w #(
      .DEPTH(VOQS),
      .WIDTH(ADDR_W),
      .SCRUB(1'b1)
  ) u_tail_ram (
      .clk           (clk),
      .rst_n         (rst_n),
      .wr_en         (tail_wr_en),
      .wr_addr       (tail_wr_addr),
      .wr_data       (tail_wr_data),
      .rd_en         (tail_rd_en),
      .rd_addr       (tail_rd_addr),
      .rd_data       (tail_rd_data),
      .rd_err        (tail_err),
      .scrub_en      (cfg.scrub_enable),
      .scrub_interval(cfg.scrub_interval),
      .scrub_err     (tail_scrub_err),
      .scrub_hold    (tail_hold),
      .init_done     (tail_ready)
  );

  gr_ram_1r1w #(
      .DEPTH(CFG.ibuf_cells),
      .WIDTH($bits(link_word_t)),
      .SCRUB(1'b1)
  ) u_link_ram (
      .clk           (clk),
      .rst_n         (rst_n),
      .wr_en         (link_wr_en),
      .wr_addr       (link_wr_addr),
      .wr_data       (link_wr_data),
      .rd_en         (link_rd_en),
      .rd_addr       (link_rd_addr),
      .rd_data       (link_rd_data),
      .rd_err        (link_err),
      .scrub_en      (cfg.scrub_enable && slot_start),
      .scrub_interval(cfg.scrub_interval),
      .scrub_err     (link_scrub_err),
      .scrub_hold    (link_hold),
      .init_done     (link_ready)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  gr_ram_1r1w #(
      .DEPTH(CFG.ibuf_cells),
      .WIDTH($bits(desc_t))
  ) u_desc_ram (
      .clk           (clk),
      .rst_n         (rst_n),
      .wr_en         (desc_wr_en),
      .wr_addr       (desc_wr_addr),
      .wr_data       (desc_wr_data),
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

  // LINK RAM SCRUB GAP
  // After about scrub_interval cycles with a link read in every first cycle of a
  // slot, the announce pick is skipped once, which leaves a first cycle free.
  logic [GR_SCRUB_W-1:0] link_busy_q;
  logic                  link_gap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_busy_q <= '0;
      tail_hold_q <= 1'b0;
    end else begin
      tail_hold_q <= tail_hold;
      if (slot_start) begin
        if (!link_rd_en) begin
          link_busy_q <= '0;
        end else if (link_busy_q < GR_SCRUB_W'(2 ** GR_SCRUB_W - 2)) begin
          link_busy_q <= link_busy_q + GR_SCRUB_W'(2);
        end
      end
    end
  end

  assign link_gap = cfg.scrub_enable && (link_busy_q != '0)
      && (({1'b0, link_busy_q} + (GR_SCRUB_W + 1)'(4)) >= {1'b0, cfg.scrub_interval});

  // ANNOUNCE
  gr_ibuf_announce #(
      .CFG  (CFG),
      .ann_t(ann_t)
  ) u_announce (
      .clk            (clk),
      .rst_n          (rst_n),
      .slot_start     (slot_start),
      .reinit         (reinit),
      .block          (reinit || own_command),
      .mask_valid     (mask_valid),
      .mask_port      (mask_port),
      .pick_hold      (flush_pick_hold || link_gap),
      .fence          (voq_fence_q),
      .query_voq      (flush_voq),
      .query_busy     (flush_voq_busy),
      .clear_valid    (flush_clear),
      .clear_voq      (flush_voq),
      .tail_hold      (tail_hold_q),
      .link_taken     (filler_read),
      .count_voq      (deq3_q.voq),
      .count          (filler_announced),
      .tail_lost      (tail_lost_ann),
      .link_lost      (link_lost_ann),
      .fence_valid    (ann_fence_valid),
      .fence_port     (ann_fence_port),
      .fence_vc       (ann_fence_vc),
      .scrub_en       (cfg.scrub_enable),
      .scrub_interval (cfg.scrub_interval),
      .ptr_corr       (ann_ptr_corr),
      .ptr_uncorr     (ann_ptr_uncorr),
      .ptr_ready      (ann_ptr_ready),
      .link_valid     (link_q.valid),
      .link_voq       (link_q.voq),
      .link_cells     (link_q.desc.cells),
      .link_last      (link_q.last_addr),
      .link_empty     (link_empty),
      .deq_valid      (deq1_q.valid && !deq1_filler),
      .deq_voq        (deq1_q.voq),
      .deq_last       (head_rd_data.last),
      .remain_voq     (deq2_q.voq),
      .remain_last    (deq2_head_q.last),
      .remain         (deq_remain),
      .tail_rd_en     (ann_tail_rd_en),
      .tail_rd_addr   (ann_tail_rd_addr),
      .tail_rd_data   (tail_rd_data),
      .link_rd_en     (ann_link_rd_en),
      .link_rd_addr   (ann_link_rd_addr),
      .link_next_cells(link_rd_data.pkt_cells),
      .link_next_last (link_rd_data.pkt_last),
      .ann            (ann)
  );

  // FREE LIST
  logic [        1:0] free_mem_corr;
  logic [        1:0] free_mem_uncorr;
  logic               lost_free;
  logic               lost_dropped;
  logic               free_rams_ready;
  logic               recycle_valid;
  logic               recycle_dropped;
  logic [   VC_W-1:0] recycle_in_vc;
  logic               free_recycle_valid;
  logic [   VC_W-1:0] free_recycle_in_vc;
  logic [COUNT_W-1:0] free_cells;

  gr_ibuf_free #(
      .CFG(CFG)
  ) u_free (
      .clk            (clk),
      .rst_n          (rst_n),
      .slot_start     (slot_start),
      .port_index     (port_index),
      .cmd_valid      (fl_cmd.valid),
      .cmd_port       (fl_cmd.port),
      .busy           (flush_busy),
      .reinit         (reinit),
      .discard        (discard),
      .drain_done     (drain_done),
      .mask_valid     (flush_mask_valid),
      .mask_port      (flush_mask_port),
      .pick_hold      (flush_pick_hold),
      .tail_slot      (flush_tail_slot),
      .voq            (flush_voq),
      .voq_vc         (flush_vc),
      .voq_busy       (flush_voq_busy),
      .voq_fenced     (voq_fence_q[flush_mask_port][flush_vc]),
      .clear_valid    (flush_clear),
      .tail_rd_en     (flush_tail_rd_en),
      .tail_rd_data   (tail_rd_data),
      .head_rd_en     (flush_head_rd_en),
      .head_addr      (head_rd_data.addr),
      .head_last      (head_rd_data.last),
      .head_in_vc     (head_rd_data.in_vc),
      .head_first     (head_rd_data.first),
      .link_rd_en     (flush_link_rd_en),
      .link_rd_addr   (flush_link_rd_addr),
      .link_next      (link_rd_data.next),
      .link_next_last (link_rd_data.next_last),
      .link_next_in_vc(link_rd_data.next_in_vc),
      .head_lost      (head_err[1]),
      .link_lost      (link_lost_flush),
      .drop_valid     (flush_drop_valid),
      .drop_in_vc     (flush_drop_in_vc),
      .tail_ok        (!tail_hold_q),
      .head_ok        (1'b1),
      .link_ok        (!link_gap && !filler_read),
      .scrub_en       (cfg.scrub_enable),
      .scrub_interval (cfg.scrub_interval),
      .mem_corr       (free_mem_corr),
      .mem_uncorr     (free_mem_uncorr),
      .lost_free      (lost_free),
      .lost_dropped   (lost_dropped),
      .rams_ready     (free_rams_ready),
      .alloc_valid    (alloc_valid),
      .alloc_addr     (alloc_addr),
      .alloc_take     (write_go),
      .pkt_valid      (rec_go),
      .pkt_drop       (rec_drop),
      .pkt_cells      (rec_target.cells),
      .pkt_in_vc      (rec_target.in_vc),
      .deq_ahead      (deq1_q.valid),
      .release_valid  (release_valid),
      .release_addr   (deq2_head_q.addr),
      .defer_valid    (defer_valid),
      .defer_addr     (deq2_head_q.first),
      .defer_in_vc    (deq2_head_q.in_vc),
      .recycle_valid  (free_recycle_valid),
      .recycle_dropped(recycle_dropped),
      .recycle_in_vc  (free_recycle_in_vc),
      .free_cells     (free_cells)
  );


  // HELD CELLS PER ARRIVAL VC
  // The credit module counts every cell held per arrival VC. After a reinit the
  // discarded cells are handed back to it one per cycle, while credits are disabled,
  // so its counts return to an empty buffer without a grant.
  logic [ VCS-1:0][COUNT_W-1:0] held_q;
  logic                         drain_valid;
  logic [VC_W-1:0]              drain_vc;

  always_comb begin
    drain_valid = 1'b0;
    drain_vc    = '0;
    for (int vc = VCS - 1; vc >= 0; vc--) begin
      if (held_q[vc] != '0) begin
        drain_valid = discard && !reinit;
        drain_vc    = VC_W'(vc);
      end
    end
  end

  assign recycle_valid = free_recycle_valid || drain_valid;
  assign recycle_in_vc = drain_valid ? drain_vc : free_recycle_in_vc;
  assign drain_done    = (held_q == '0) && rec_empty && closed_empty;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      for (int vc = 0; vc < VCS; vc++) begin
        held_q[vc] <= held_q[vc] + COUNT_W'(ib_cell.valid && (ib_cell.in_vc == VC_W'(vc)))
            - COUNT_W'(release_valid && (deq2_head_q.in_vc == VC_W'(vc)))
            - COUNT_W'(recycle_valid && (recycle_in_vc == VC_W'(vc)));
      end
    end
  end

  // CREDITS
  logic [COUNT_W-1:0] free_count;
  logic [COUNT_W-1:0] credit_count;
  logic [COUNT_W-1:0] occupied_count;

  gr_ibuf_credit #(
      .CFG      (CFG),
      .crd_t    (crd_t),
      .csr_cfg_t(csr_cfg_t)
  ) u_credit (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot_start    (slot_start),
      .cfg           (cfg),
      .crd_enable    (crd_enable),
      .crd_grant     (crd_grant),
      .crd_release   (crd_release),
      .take_valid    (ib_cell.valid),
      .take_vc       (ib_cell.in_vc),
      .release_valid (release_valid),
      .release_vc    (cell_rdata.tag.in_vc),
      .recycle_valid (recycle_valid),
      .recycle_vc    (recycle_in_vc),
      .free_count    (free_count),
      .credit_count  (credit_count),
      .occupied_count(occupied_count)
  );

  // ACCOUNTING
  // Cells left in a fenced VOQ stay in the queued count. Fenced counts cells whose
  // address was lost, and discarded the cells of a reinit not yet handed back. A
  // free cell lost with its list entry is still free for the credit module, so it
  // is counted once more in lost.
  logic [COUNT_W-1:0] queued_q;
  logic [COUNT_W-1:0] assembly_q;
  logic [COUNT_W-1:0] fenced_q;
  logic [COUNT_W-1:0] lost_q;
  logic [COUNT_W-1:0] discarded_q;
  logic [COUNT_W-1:0] linked_cells;
  logic [COUNT_W-1:0] held_total;

  assign linked_cells = link_q.valid ? COUNT_W'(link_q.desc.cells) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_q    <= '0;
      assembly_q  <= '0;
      fenced_q    <= '0;
      lost_q      <= '0;
      discarded_q <= '0;
    end else if (reinit) begin
      queued_q    <= '0;
      assembly_q  <= '0;
      fenced_q    <= '0;
      lost_q      <= '0;
      discarded_q <= queued_q + assembly_q + fenced_q - lost_q;
    end else begin
      queued_q <= queued_q + linked_cells - COUNT_W'(release_valid)
          - COUNT_W'(free_recycle_valid && !recycle_dropped);
      assembly_q <= assembly_q + COUNT_W'(ib_cell.valid) - linked_cells
          - COUNT_W'(free_recycle_valid && recycle_dropped) - COUNT_W'(lost_dropped);
      fenced_q <= fenced_q + COUNT_W'(lost_free) + COUNT_W'(lost_dropped);
      lost_q <= lost_q + COUNT_W'(lost_free);
      discarded_q <= discarded_q - COUNT_W'(drain_valid);
    end
  end

  always_comb begin
    held_total = '0;
    for (int vc = 0; vc < VCS; vc++) begin
      held_total = held_total + held_q[vc];
    end
  end

  // MEMORY ERRORS
  // Owner of each pointer RAM read, to tell whose data an error belongs to
  logic link_read_ann_q;
  logic link_read_flush_q;
  logic tail_read_ann_q;
  logic tail_read_link_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_read_ann_q   <= 1'b0;
      link_read_flush_q <= 1'b0;
      tail_read_ann_q   <= 1'b0;
      tail_read_link_q  <= 1'b0;
    end else begin
      link_read_ann_q   <= ann_link_rd_en;
      link_read_flush_q <= flush_link_rd_en;
      tail_read_ann_q   <= ann_tail_rd_en;
      tail_read_link_q  <= rec_go && !rec_head.drop;
    end
  end

  assign head_lost       = deq1_q.valid && head_err[1];
  assign link_lost_deq   = deq2_q.valid && !deq2_q.filler && deq_remain && link_err[1];
  assign link_lost_ann   = link_read_ann_q && link_err[1];
  assign link_lost_flush = link_read_flush_q && link_err[1];
  assign tail_lost_ann   = tail_read_ann_q && tail_err[1];
  assign tail_lost_link  = tail_read_link_q && link_q.valid && !link_empty && tail_err[1];
  assign cell_lost       = deq2_q.valid && !deq2_q.filler && cell_err[1];
  assign desc_lost       = deq3_q.valid && !deq3_q.filler && desc_err[1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc <= '0;
    end else begin
      ecc.corr[GR_MEM_CELL] <= cell_err[0] || desc_err[0];
      ecc.uncorr[GR_MEM_CELL] <= cell_err[1] || desc_err[1];
      ecc.corr[GR_MEM_PTR] <= head_err[0] || head_scrub_err[0] || tail_err[0] || tail_scrub_err[0]
          || link_err[0] || link_scrub_err[0] || ann_ptr_corr || (|free_mem_corr);
      ecc.uncorr[GR_MEM_PTR] <= head_err[1] || head_scrub_err[1] || tail_err[1]
          || tail_scrub_err[1] || link_err[1] || link_scrub_err[1] || ann_ptr_uncorr
          || (|free_mem_uncorr);
    end
  end

  // Every pointer RAM is written with valid check bits before traffic starts.
  assign init_done = head_ready && tail_ready && link_ready && ann_ptr_ready && free_rams_ready;

  // FENCES
  // A lost head or link on the dequeue path, or a lost tail under a link, also
  // turns the VOQ's later dequeues into filler. A flush or reinit clears both.
  logic fenced_any_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      voq_fence_q  <= '0;
      voq_filler_q <= '0;
      fenced_any_q <= 1'b0;
    end else begin
      fenced_any_q <= |voq_fence_q;
      if (reinit) begin
        voq_fence_q  <= '0;
        voq_filler_q <= '0;
      end else begin
        if (head_lost) begin
          voq_fence_q[deq1_q.head_index[HEAD_W-1:VC_IDX_W]][deq1_q.head_index[VC_IDX_W-1:0]]  <= 1'b1;
          voq_filler_q[deq1_q.head_index[HEAD_W-1:VC_IDX_W]][deq1_q.head_index[VC_IDX_W-1:0]] <= 1'b1;
        end
        if (link_lost_deq) begin
          voq_fence_q[deq2_q.head_index[HEAD_W-1:VC_IDX_W]][deq2_q.head_index[VC_IDX_W-1:0]]  <= 1'b1;
          voq_filler_q[deq2_q.head_index[HEAD_W-1:VC_IDX_W]][deq2_q.head_index[VC_IDX_W-1:0]] <= 1'b1;
        end
        if (tail_lost_link) begin
          voq_fence_q[link_q.head_index[HEAD_W-1:VC_IDX_W]][link_q.head_index[VC_IDX_W-1:0]]  <= 1'b1;
          voq_filler_q[link_q.head_index[HEAD_W-1:VC_IDX_W]][link_q.head_index[VC_IDX_W-1:0]] <= 1'b1;
        end
        if (ann_fence_valid) begin
          voq_fence_q[ann_fence_port][ann_fence_vc] <= 1'b1;
        end
        if (flush_clear) begin
          voq_fence_q[flush_mask_port][flush_vc]  <= 1'b0;
          voq_filler_q[flush_mask_port][flush_vc] <= 1'b0;
        end
      end
    end
  end

  assign fenced = fenced_any_q;

  // DROPS AND STATISTICS
  // Link-time drops come in the first cycle of a slot and flushed packets in the
  // second, so one record per cycle is enough.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop   <= '0;
      rx_pkt <= '0;
    end else begin
      drop.valid   <= own_drop || flush_drop_valid;
      drop.cause   <= own_drop ? own_drop_cause : GR_DROP_FLUSH;
      drop.cls     <= class_of(own_drop ? rec_target.in_vc : flush_drop_in_vc);
      rx_pkt.valid <= link_q.valid;
      rx_pkt.cls   <= class_of(link_q.in_vc);
      rx_pkt.bytes <= link_q.desc.bytes;
    end
  end

  assign fl_busy = flush_busy;

  // ASSERTIONS
  a_capacity :
  assert property (@(posedge clk) disable iff (!rst_n)
    (free_count - lost_q + queued_q + assembly_q + credit_count + fenced_q + discarded_q)
      == COUNT_W'(CFG.ibuf_cells))
  else $error("gr_ibuf: free + queued + assembly + credits + fenced differs from capacity");

  // A held cell has used its credit but not yet its address.
  a_free_list :
  assert property (@(posedge clk) disable iff (!rst_n)
    (free_cells + lost_q) == (free_count + credit_count + COUNT_W'(hold_valid_q) + discarded_q))
  else $error("gr_ibuf: free list disagrees with free and promised cells");

  a_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n)
    occupied_count == (queued_q + assembly_q + fenced_q - lost_q + discarded_q))
  else $error("gr_ibuf: per-VC occupancy disagrees with queued and assembly cells");

  // The head and link RAMs are scrubbed only in cycles their dequeue reads leave free.
  a_no_scrub_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !head_hold && !link_hold)
  else $error("gr_ibuf: a scrubber held the head or link RAM");

  a_init :
  assert property (@(posedge clk) disable iff (!rst_n)
    !init_done |-> !ib_cell.valid && !ib_pkt.valid && !deq.valid)
  else $error("gr_ibuf: traffic before init_done");

  a_held :
  assert property (@(posedge clk) disable iff (!rst_n) held_total == occupied_count)
  else $error("gr_ibuf: held cells per VC disagree with the credit module");

  a_drain_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) drain_valid |-> !crd_enable)
  else $error("gr_ibuf: reinit cells handed back while credits are enabled");

  a_one_link_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    (2'(ann_link_rd_en) + 2'(flush_link_rd_en) + 2'(filler_read) + 2'(deq1_q.valid && !deq1_filler))
      <= 2'd1)
  else $error("gr_ibuf: two reads of the link RAM in one cycle");

  a_filler_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    filler_track_q.valid |-> (filler_track_q.left < filler_track_q.cells))
  else $error("gr_ibuf: filler count past its packet");

  a_one_drop :
  assert property (@(posedge clk) disable iff (!rst_n) !(own_drop && flush_drop_valid))
  else $error("gr_ibuf: two drop records in one cycle");

  a_quiet_reinit :
  assert property (@(posedge clk) disable iff (!rst_n)
    discard |-> !deq.valid && !ib_cell.valid && !deq1_q.valid && !deq2_q.valid)
  else $error("gr_ibuf: traffic during a reinit");

  a_one_cell_per_slot :
  assert property (@(posedge clk) disable iff (!rst_n) ib_cell.valid |-> !hold_valid_q || write_go)
  else $error("gr_ibuf: two cells in one slot");

  a_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) write_go |-> alloc_valid)
  else $error("gr_ibuf: cell arrived with no free cell");

  a_continuation_open :
  assert property (@(posedge clk) disable iff (!rst_n)
    (write_go && !hold_cell_q.first) |-> open_q && !take_open)
  else $error("gr_ibuf: continuation cell without an open packet");

  a_open_record_drops :
  assert property (@(posedge clk) disable iff (!rst_n) take_open |-> rec_head.drop)
  else $error("gr_ibuf: record for an unfinished packet without drop");

  a_record_cells :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rec_go && !rec_head.drop) |-> (rec_head.cells == rec_target.cells))
  else $error("gr_ibuf: record cell count differs from the cells written");

  a_record_in_vc :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_go |-> rec_head.valid && (rec_head.in_vc == rec_target.in_vc))
  else $error("gr_ibuf: record arrival VC differs from its cells");

  a_record_voq :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rec_go && !rec_head.drop) |-> (rec_head.vc < VC_W'(VCS)))
  else $error("gr_ibuf: record names an output VC out of range");

  a_rec_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) ib_pkt.valid |-> !rec_full)
  else $error("gr_ibuf: packet record queue overflow");

  a_closed_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) closed_push |-> !closed_full)
  else $error("gr_ibuf: closed packet queue overflow");

  a_deq_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    deq.valid |-> slot_start && (deq.vc < VC_W'(VCS)))
  else $error("gr_ibuf: dequeue outside the first cycle of a slot");

  a_head_port :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(deq2_q.valid && deq_remain && link_q.valid && link_empty))
  else $error("gr_ibuf: two head writes in one cycle");

  a_link_port :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(write_go && !hold_cell_q.first && link_q.valid && !link_empty))
  else $error("gr_ibuf: two link writes in one cycle");

  a_cell_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(write_go && deq1_q.valid))
  else $error("gr_ibuf: cell write and read in one cycle");

  a_shared_reads :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(deq1_q.valid && ann_link_rd_en) && !(rec_go && !rec_head.drop && ann_tail_rd_en))
  else $error("gr_ibuf: two reads of one pointer RAM in a cycle");

  a_xb_timing :
  assert property (@(posedge clk) disable iff (!rst_n)
    deq.valid |-> ##(GR_DEQ_LAT) (xb_out.valid && !xb_out.beat) ##1 (xb_out.valid && xb_out.beat))
  else $error("gr_ibuf: dequeued cell missed its crossbar cycles");

endmodule
