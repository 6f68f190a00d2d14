// Cell arrival, packet assembly and records, the link register and the tail RAM of the input buffer.
module gr_ibuf_enq #(
    parameter gr_pkg::gr_cfg_t CFG = gr_pkg::GR_CFG_FULL,
    parameter type ib_cell_t = logic,
    parameter type ib_pkt_t = logic,
    parameter type desc_t = logic,
    parameter type link_word_t = logic,
    parameter type drop_t = logic,
    parameter type st_pkt_t = logic,
    localparam int unsigned PORT_W = gr_pkg::gr_port_w(CFG),
    localparam int unsigned VCS = gr_pkg::gr_vcs(CFG),
    localparam int unsigned VOQ_W = gr_pkg::gr_voq_w(CFG),
    localparam int unsigned ADDR_W = gr_pkg::gr_ibuf_addr_w(CFG),
    localparam int unsigned CELLS_W = gr_pkg::gr_cells_w(CFG),
    localparam int unsigned HEAD_W = PORT_W + gr_pkg::gr_clog2(VCS),
    localparam int unsigned CELL_BITS = gr_pkg::gr_cell_bits(CFG),
    localparam int unsigned VC_W = gr_pkg::GR_VC_W
) (
    input logic clk,
    input logic rst_n,
    input logic slot_start,
    input logic reinit,
    input logic discard,
    input ib_cell_t ib_cell,
    input ib_pkt_t ib_pkt,
    // Link-time drops
    input logic [CFG.ports-1:0] port_en,
    input logic [CFG.ports-1:0][VCS-1:0] ob_fence,
    input logic [CFG.ports-1:0][VCS-1:0] voq_fence,
    input logic mask_valid,
    input logic [PORT_W-1:0] mask_port,
    input logic own_command,
    input logic rec_wait,  // no record taken this cycle
    // Link RAM writes: the chain of a packet and the link of a packet behind the tail
    input logic link_empty,
    output logic link_wr_en,
    output logic [ADDR_W-1:0] link_wr_addr,
    output link_word_t link_wr_data,
    output logic link_tail_lost,  // packet linked behind a lost tail
    // Tail RAM reads of the announce pipeline and the flush walk
    input logic scrub_enable,
    input logic [gr_pkg::GR_SCRUB_W-1:0] scrub_interval,
    input logic ann_tail_rd_en,
    input logic [VOQ_W-1:0] ann_tail_rd_addr,
    input logic flush_tail_rd_en,
    input logic [VOQ_W-1:0] flush_voq,
    output logic [ADDR_W-1:0] tail_rd_data,
    output logic [1:0] tail_err,  // {uncorrectable, corrected}
    output logic [1:0] tail_scrub_err,
    output logic tail_wait,  // scrubber holds the tail RAM this cycle
    output logic tail_ready,
    // Cell write, first cycle of a slot
    input logic alloc_valid,
    input logic [ADDR_W-1:0] alloc_addr,
    output logic hold_valid,
    output logic write_go,
    output logic alloc_take,  // cell written at alloc_addr
    // Cell RAM port: the arriving cell is written in the first cycle of a slot and the
    // dequeued cell read in the second
    input logic deq_read,
    input logic [ADDR_W-1:0] deq_addr,
    output logic cell_enable,
    output logic cell_write,
    output logic [ADDR_W-1:0] cell_addr,
    output logic [CELL_BITS-1:0] cell_wdata,
    // Record taken, first cycle of a slot
    output logic rec_go,
    output logic rec_read,  // tail read for a link
    output logic [VOQ_W-1:0] rec_voq,
    output logic [HEAD_W-1:0] rec_index,
    output logic rec_drop,
    output logic [CELLS_W-1:0] rec_cells,  // cells written
    output logic [CELLS_W-1:0] rec_skipped,  // cells taken without an address
    output logic [VC_W-1:0] rec_in_vc,
    // Drop and packet records, one per cycle
    input logic flush_drop_valid,
    input logic [VC_W-1:0] flush_drop_in_vc,
    output drop_t drop,
    output st_pkt_t rx_pkt,
    output logic idle,  // no packet waits for a record
    // Link, second cycle of a slot
    output logic link_valid,
    output logic [VOQ_W-1:0] link_voq,
    output logic [HEAD_W-1:0] link_head_index,
    output logic [VC_W-1:0] link_in_vc,
    output logic [ADDR_W-1:0] link_first,
    output logic [ADDR_W-1:0] link_last,
    output desc_t link_desc
);

  import gr_pkg::*;

  localparam int unsigned VC_IDX_W = gr_clog2(VCS);
  localparam int unsigned REC_DEPTH = 8;
  localparam int unsigned CLOSED_DEPTH = 8;

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [VOQ_W-1:0] voq_t;
  typedef logic [HEAD_W-1:0] head_index_t;
  typedef logic [CELLS_W-1:0] cells_t;

  // Packet whose cells are all written, waiting for its record
  typedef struct packed {
    addr_t           first_addr;
    addr_t           last_addr;
    cells_t          cells;
    cells_t          skipped;
    logic            lost;
    logic [VC_W-1:0] in_vc;
  } closed_t;

  function automatic voq_t voq_of(logic [PORT_W-1:0] port, logic [VC_IDX_W-1:0] vc);
    return voq_t'(port) * voq_t'(VCS) + voq_t'(vc);
  endfunction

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
  cells_t                               asm_skipped_q;
  logic                                 asm_lost_q;  // a cell found no free address
  logic    [                  VC_W-1:0] asm_in_vc_q;
  logic                                 cell_go;
  logic                                 cell_skip;
  logic                                 take_open;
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
          skipped: asm_skipped_q,
          lost: asm_lost_q,
          in_vc: asm_in_vc_q
      };

  // A cell that finds no free address is not written, and neither is any later cell
  // of its packet, whose link would follow a cell that has none. The packet is
  // dropped at its record.
  assign cell_go = write_go && alloc_valid && (hold_cell_q.first || !asm_lost_q);
  assign cell_skip = write_go && !cell_go;

  // A packet dropped part way has no last cell. It is closed by the next first cell
  // or taken directly by its record.
  assign closed_push = ((write_go && hold_cell_q.first && open_q && !take_open)
      || (!slot_start && complete_q)) && !reinit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q        <= 1'b0;
      complete_q    <= 1'b0;
      asm_first_q   <= '0;
      asm_last_q    <= '0;
      asm_cells_q   <= '0;
      asm_skipped_q <= '0;
      asm_lost_q    <= 1'b0;
      asm_in_vc_q   <= '0;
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
          asm_first_q   <= alloc_addr;
          asm_cells_q   <= cells_t'(cell_go);
          asm_skipped_q <= cells_t'(cell_skip);
          asm_lost_q    <= cell_skip;
          asm_in_vc_q   <= hold_cell_q.in_vc;
        end else begin
          asm_cells_q   <= asm_cells_q + cells_t'(cell_go);
          asm_skipped_q <= asm_skipped_q + cells_t'(cell_skip);
          asm_lost_q    <= asm_lost_q || cell_skip;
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

  gr_fifo #(
      .T            (ib_pkt_t),
      .DEPTH        (REC_DEPTH),
      .HEAD_REGISTER(1'b1)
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
      && !rec_wait && !tail_wait && !reinit && !discard;
  assign take_open = rec_go && closed_empty;
  assign rec_target = closed_empty ? closed_current : closed_head;
  assign rec_voq = voq_of(rec_head.port, rec_head.vc[VC_IDX_W-1:0]);
  assign rec_index = {rec_head.port, rec_head.vc[VC_IDX_W-1:0]};

  // LINK-TIME DROPS
  // A packet for a fenced output VC or a fenced VOQ is dropped instead of linked,
  // and so is a lost packet and one for the output being flushed or disabled. A
  // slow packet routed before its output was disabled can reach us after that
  // output's flush has ended, and must not be queued for it.
  logic             rec_fenced;
  logic             rec_out_fenced;
  logic             rec_voq_fenced;
  logic             rec_flushed;
  logic             rec_disabled;
  logic             own_drop;
  gr_pkg::gr_drop_e own_drop_cause;

  // A VC code past the last VC, which the ingress never passes, reads as no fence, so
  // the read never passes the end of the flags.
  function automatic logic fence_at(logic [CFG.ports-1:0][VCS-1:0] flags, logic [PORT_W-1:0] port,
                                    logic [VC_W-1:0] vc);
    fence_at = 1'b0;
    for (int index = 0; index < VCS; index++) begin
      if (vc == VC_W'(index)) begin
        fence_at = flags[port][index];
      end
    end
  endfunction

  assign rec_out_fenced = fence_at(ob_fence, rec_head.port, rec_head.vc);
  assign rec_voq_fenced = fence_at(voq_fence, rec_head.port, rec_head.vc);
  assign rec_fenced = rec_out_fenced || rec_voq_fenced;
  assign rec_flushed = mask_valid && (rec_head.port == mask_port);
  assign rec_disabled = !port_en[rec_head.port];
  assign rec_drop = rec_head.drop || rec_fenced || rec_flushed || rec_disabled || rec_target.lost;
  assign own_drop       = rec_go && !rec_head.drop
      && (rec_fenced || rec_flushed || rec_disabled || rec_target.lost);

  always_comb begin
    own_drop_cause = GR_DROP_FLUSH;
    if (rec_disabled) begin
      own_drop_cause = GR_DROP_DISABLED;
    end else if (rec_fenced) begin
      own_drop_cause = GR_DROP_FENCED;
    end else if (rec_target.lost) begin
      own_drop_cause = GR_DROP_POISON;
    end
  end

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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_q <= '0;
    end else begin
      link_q.valid <= rec_go && !rec_drop && !own_command;
      if (rec_go) begin
        link_q.voq              <= rec_voq;
        link_q.head_index       <= rec_index;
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

  // TAIL RAM
  // A link reads the tail in the first cycle of a slot and writes it in the second,
  // where the announce pipeline reads it. The flush walk reads it in a first cycle in
  // which no record is taken. Every reader can wait, so the scrubber holds them when it
  // must, a registered cycle late.
  logic tail_rd_en;
  voq_t tail_rd_addr;
  logic tail_hold;

  always_comb begin
    tail_rd_en   = ann_tail_rd_en;
    tail_rd_addr = ann_tail_rd_addr;
    if (rec_read) begin
      tail_rd_en   = 1'b1;
      tail_rd_addr = rec_voq;
    end else if (flush_tail_rd_en) begin
      tail_rd_en   = 1'b1;
      tail_rd_addr = flush_voq;
    end
  end

  gr_ram_1r1w #(
      .DEPTH(gr_voqs(CFG)),
      .WIDTH(ADDR_W),
      .SCRUB(1'b1)
  ) u_tail_ram (
      .clk           (clk),
      .rst_n         (rst_n),
      .wr_en         (link_q.valid),
      .wr_addr       (link_q.voq),
      .wr_data       (link_q.last_addr),
      .rd_en         (tail_rd_en),
      .rd_addr       (tail_rd_addr),
      .rd_data       (tail_rd_data),
      .rd_err        (tail_err),
      .scrub_en      (scrub_enable),
      .scrub_interval(scrub_interval),
      .scrub_err     (tail_scrub_err),
      .scrub_hold    (tail_hold),
      .init_done     (tail_ready)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_wait <= 1'b0;
    end else begin
      tail_wait <= tail_hold;
    end
  end  // DROPS AND STATISTICS
  // Link-time drops come in the first cycle of a slot and flushed packets in the
  // second, so one record per cycle is enough.
  function automatic logic [GR_CLASS_W-1:0] class_of(logic [VC_W-1:0] vc);
    class_of = '0;
    for (int cls = 1; cls < CFG.classes; cls++) begin
      if (vc >= VC_W'(cls * CFG.vcs_per_class)) begin
        class_of = GR_CLASS_W'(cls);
      end
    end
  endfunction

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
  end  // LINK RAM WRITES
  // Within a packet each cell is linked behind the previous one as it is written. A
  // packet is linked behind the old tail in the second cycle of a slot, with its cell
  // count and last cell, unless the tail word was lost.
  logic tail_read_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_read_q <= 1'b0;
    end else begin
      tail_read_q <= rec_read;
    end
  end

  assign link_tail_lost = tail_read_q && link_q.valid && !link_empty && tail_err[1];

  // Cells are written in the first cycle of a slot and packets linked in the second,
  // so the registered link valid steers address and data, and the late link_empty
  // and tail error reach only the enable. A cell that finds no free address still
  // writes the link of the cell before it, which keeps the free list check off the
  // enable. That packet is lost and never linked, so the word is never followed.
  always_comb begin
    link_wr_en = (write_go && !hold_cell_q.first && !asm_lost_q)
        || (link_q.valid && !link_empty && !link_tail_lost);
    link_wr_addr = asm_last_q;
    link_wr_data = '{
        next: alloc_addr,
        next_last: hold_cell_q.last,
        next_in_vc: hold_cell_q.in_vc,
        pkt_cells: '0,
        pkt_last: '0
    };
    if (link_q.valid) begin
      link_wr_addr = tail_rd_data;
      link_wr_data = '{
          next: link_q.first_addr,
          next_last: (link_q.desc.cells == cells_t'(1)),
          next_in_vc: link_q.in_vc,
          pkt_cells: link_q.desc.cells,
          pkt_last: link_q.last_addr
      };
    end
  end

  // CELL RAM PORT
  assign cell_enable     = cell_go || deq_read;
  assign cell_write      = cell_go;
  assign cell_addr       = write_go ? alloc_addr : deq_addr;
  assign cell_wdata      = hold_cell_q.data;

  // OUTPUTS
  assign hold_valid      = hold_valid_q;
  assign alloc_take      = cell_go;
  assign rec_read        = rec_go && !rec_head.drop;
  assign rec_cells       = rec_target.cells;
  assign rec_skipped     = rec_target.skipped;
  assign rec_in_vc       = rec_target.in_vc;
  assign idle            = rec_empty && closed_empty;
  assign link_valid      = link_q.valid;
  assign link_voq        = link_q.voq;
  assign link_head_index = link_q.head_index;
  assign link_in_vc      = link_q.in_vc;
  assign link_first      = link_q.first_addr;
  assign link_last       = link_q.last_addr;
  assign link_desc       = link_q.desc;

  // ASSERTIONS
  a_one_cell_per_slot :
  assert property (@(posedge clk) disable iff (!rst_n) ib_cell.valid |-> !hold_valid_q || write_go)
  else $error("gr_ibuf_enq: two cells in one slot");

  a_write_addressed :
  assert property (@(posedge clk) disable iff (!rst_n) cell_write |-> alloc_valid && write_go)
  else $error("gr_ibuf_enq: cell written without a free address");

  a_link_addressed :
  assert property (@(posedge clk) disable iff (!rst_n)
    (link_wr_en && !link_q.valid) |-> open_q && (asm_cells_q != '0) && !asm_lost_q)
  else $error("gr_ibuf_enq: cell linked behind a cell without an address");

  a_lost_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rec_go && rec_target.lost) |-> rec_drop ##1 !link_q.valid)
  else $error("gr_ibuf_enq: packet with a cell without an address is linked");

  a_skip_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_go |-> (rec_target.lost == (rec_target.skipped != '0)))
  else $error("gr_ibuf_enq: cells without an address disagree with the lost flag");

  a_continuation_open :
  assert property (@(posedge clk) disable iff (!rst_n)
    (write_go && !hold_cell_q.first) |-> open_q && !take_open)
  else $error("gr_ibuf_enq: continuation cell without an open packet");

  a_open_record_drops :
  assert property (@(posedge clk) disable iff (!rst_n) take_open |-> rec_head.drop)
  else $error("gr_ibuf_enq: record for an unfinished packet without drop");

  a_record_cells :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rec_go && !rec_head.drop) |-> (rec_head.cells == rec_target.cells + rec_target.skipped))
  else $error("gr_ibuf_enq: record cell count differs from the cells written");

  a_record_in_vc :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_go |-> rec_head.valid && (rec_head.in_vc == rec_target.in_vc))
  else $error("gr_ibuf_enq: record arrival VC differs from its cells");

  a_record_voq :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rec_go && !rec_head.drop) |-> (rec_head.vc < VC_W'(VCS)))
  else $error("gr_ibuf_enq: record names an output VC out of range");

  a_shared_tail_read :
  assert property (@(posedge clk) disable iff (!rst_n) !(rec_read && ann_tail_rd_en))
  else $error("gr_ibuf_enq: link and announce read the tail RAM in one cycle");

  a_link_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(write_go && link_q.valid))
  else $error("gr_ibuf_enq: cell write in the cycle of a link");

  a_one_drop :
  assert property (@(posedge clk) disable iff (!rst_n) !(own_drop && flush_drop_valid))
  else $error("gr_ibuf_enq: two drop records in one cycle");

  a_rec_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) ib_pkt.valid |-> !rec_full)
  else $error("gr_ibuf_enq: packet record queue overflow");

  a_closed_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) closed_push |-> !closed_full)
  else $error("gr_ibuf_enq: closed packet queue overflow");

endmodule
