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
    input  csr_cfg_t                                            cfg,
    input  crd_t                                                crd_release,
    input  logic       [CFG.ports-1:0][gr_pkg::gr_vcs(CFG)-1:0] ob_fence,
    input  fl_cmd_t                                             fl_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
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
  localparam int unsigned REC_DEPTH = 8;
  localparam int unsigned CLOSED_DEPTH = 8;

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [VOQ_W-1:0] voq_t;
  typedef logic [CELLS_W-1:0] cells_t;

  // Stored beside each cell
  typedef struct packed {
    logic            first;
    logic            last;
    logic [VC_W-1:0] in_vc;
    addr_t           first_addr;  // descriptor index
  } cell_tag_t;

  typedef struct packed {
    cell_tag_t            tag;
    logic [CELL_BITS-1:0] data;
  } cell_word_t;

  // Packet descriptor, indexed by the first cell address
  typedef struct packed {
    cells_t                cells;
    logic [GR_LEN_W-1:0]   bytes;
    logic                  nonmin;
    logic [GR_GROUP_W-1:0] inter_group;
  } desc_t;

  // VOQ head: the cell and whether it ends its packet
  typedef struct packed {
    addr_t addr;
    logic  last;
  } head_t;

  // Link word. The packet fields are written only where one packet meets the next.
  typedef struct packed {
    addr_t  next;
    logic   next_last;
    cells_t pkt_cells;
    addr_t  pkt_last;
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

  // SLOT PHASE AND INIT
  // Nothing in this unit reads a RAM word before writing it, so no walk is needed.
  logic phase_q;
  logic slot_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q   <= 1'b0;
      init_done <= 1'b0;
    end else begin
      phase_q   <= !phase_q;
      init_done <= 1'b1;
    end
  end

  assign slot_start = !phase_q;

  // RAM PORTS
  logic       cell_enable;
  logic       cell_write;
  addr_t      cell_addr;
  cell_word_t cell_wdata;
  cell_word_t cell_rdata;

  logic       head_wr_en;
  voq_t       head_wr_addr;
  head_t      head_wr_data;
  logic       head_rd_en;
  voq_t       head_rd_addr;
  head_t      head_rd_data;

  logic       tail_wr_en;
  voq_t       tail_wr_addr;
  addr_t      tail_wr_data;
  logic       tail_rd_en;
  voq_t       tail_rd_addr;
  addr_t      tail_rd_data;

  logic       link_wr_en;
  addr_t      link_wr_addr;
  link_word_t link_wr_data;
  logic       link_rd_en;
  addr_t      link_rd_addr;
  link_word_t link_rd_data;

  logic       desc_wr_en;
  addr_t      desc_wr_addr;
  desc_t      desc_wr_data;
  logic       desc_rd_en;
  addr_t      desc_rd_addr;
  desc_t      desc_rd_data;

  // Requests from the announce pipeline
  logic       ann_tail_rd_en;
  voq_t       ann_tail_rd_addr;
  logic       ann_link_rd_en;
  addr_t      ann_link_rd_addr;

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
  assign closed_push = (write_go && hold_cell_q.first && open_q && !take_open)
      || (!slot_start && complete_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q      <= 1'b0;
      complete_q  <= 1'b0;
      asm_first_q <= '0;
      asm_last_q  <= '0;
      asm_cells_q <= '0;
      asm_in_vc_q <= '0;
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
      .pop      (rec_go && !closed_empty),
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
      .pop      (rec_go),
      .pop_data (rec_head),
      .empty    (rec_empty),
      .full     (rec_full),
      .count    (rec_count)
  );

  // One record per slot, in the first cycle, so the link lands in the second. A
  // record may overtake its last cell while that cell is still held, so an open
  // packet is only taken when no cell is held.
  assign rec_go = slot_start && !rec_empty && (!closed_empty || (open_q && !hold_valid_q));
  assign take_open  = rec_go && closed_empty;
  assign rec_target = closed_empty ? closed_current : closed_head;
  assign rec_voq    = voq_of(rec_head.port, rec_head.vc[VC_IDX_W-1:0]);

  // LINK INTO VOQ
  typedef struct packed {
    logic  valid;
    voq_t  voq;
    addr_t first_addr;
    addr_t last_addr;
    desc_t desc;
  } link_t;

  link_t link_q;
  logic  link_empty;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_q <= '0;
    end else begin
      link_q.valid <= rec_go && !rec_head.drop;
      if (rec_go) begin
        link_q.voq              <= rec_voq;
        link_q.first_addr       <= rec_target.first_addr;
        link_q.last_addr        <= rec_target.last_addr;
        link_q.desc.cells       <= rec_target.cells;
        link_q.desc.bytes       <= rec_head.bytes;
        link_q.desc.nonmin      <= rec_head.nonmin;
        link_q.desc.inter_group <= rec_head.inter_group;
      end
    end
  end

  // DEQUEUE PIPELINE
  // Cycle 0 reads the head, 1 reads the cell and its link and counts a finished
  // packet, 2 writes the new head and reads the descriptor, 3 stages the cell,
  // 4 loads beat 0, which is at xb_out in cycle 5.
  typedef struct packed {
    logic            valid;
    voq_t            voq;
    logic [VC_W-1:0] vc;
  } deq_stage_t;

  deq_stage_t            deq1_q;
  deq_stage_t            deq2_q;
  logic                  deq3_valid_q;
  logic       [VC_W-1:0] deq3_vc_q;
  head_t                 deq2_head_q;
  cell_tag_t             deq3_tag_q;
  logic                  deq_remain;
  logic                  release_valid;
  logic                  defer_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deq1_q       <= '0;
      deq2_q       <= '0;
      deq3_valid_q <= 1'b0;
      deq3_vc_q    <= '0;
      deq2_head_q  <= '0;
      deq3_tag_q   <= '0;
    end else begin
      deq1_q.valid <= deq.valid;
      deq1_q.voq   <= voq_of(deq.port, deq.vc[VC_IDX_W-1:0]);
      deq1_q.vc    <= deq.vc;
      deq2_q       <= deq1_q;
      deq3_valid_q <= deq2_q.valid;
      deq3_vc_q    <= deq2_q.vc;
      if (deq1_q.valid) begin
        deq2_head_q <= head_rd_data;
      end
      if (deq2_q.valid) begin
        deq3_tag_q <= cell_rdata.tag;
      end
    end
  end

  // The first cell of a packet holds the descriptor, so it is freed one cycle after
  // the last cell of the packet.
  assign release_valid = deq2_q.valid && (!cell_rdata.tag.first || cell_rdata.tag.last);
  assign defer_valid   = deq2_q.valid && cell_rdata.tag.last && !cell_rdata.tag.first;

  // CROSSBAR OUTPUT
  typedef struct packed {
    logic [CELL_BITS-1:0] data;
    cell_tag_t            tag;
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
      out_valid_q <= deq3_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (deq3_valid_q) begin
      out_q.data <= cell_rdata.data;
      out_q.tag  <= deq3_tag_q;
      out_q.desc <= desc_rd_data;
      out_q.vc   <= deq3_vc_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xb_q <= '0;
    end else if (slot_start) begin
      xb_q.valid          <= out_valid_q;
      xb_q.beat           <= 1'b0;
      xb_q.data           <= out_q.data[0+:BEAT_BITS];
      xb_q.sb.first       <= out_q.tag.first;
      xb_q.sb.last        <= out_q.tag.last;
      xb_q.sb.pkt_cells   <= out_q.desc.cells;
      xb_q.sb.pkt_bytes   <= out_q.desc.bytes;
      xb_q.sb.vc          <= out_q.vc;
      xb_q.sb.src         <= port_index;
      xb_q.sb.nonmin      <= out_q.desc.nonmin;
      xb_q.sb.inter_group <= out_q.desc.inter_group;
      xb_q.sb.mark        <= 1'b0;
      xb_q.sb.poison      <= 1'b0;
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
    cell_write = 1'b0;
    cell_addr = alloc_addr;
    cell_wdata = '{
        tag: '{
            first: hold_cell_q.first,
            last: hold_cell_q.last,
            in_vc: hold_cell_q.in_vc,
            first_addr: hold_cell_q.first ? alloc_addr : asm_first_q
        },
        data: hold_cell_q.data
    };
    if (write_go) begin
      cell_enable = 1'b1;
      cell_write  = 1'b1;
    end else if (deq1_q.valid) begin
      cell_enable = 1'b1;
      cell_addr   = head_rd_data.addr;
    end
  end

  always_comb begin
    head_rd_en   = deq.valid;
    head_rd_addr = voq_of(deq.port, deq.vc[VC_IDX_W-1:0]);
    head_wr_en   = 1'b0;
    head_wr_addr = deq2_q.voq;
    head_wr_data = '{addr: link_rd_data.next, last: link_rd_data.next_last};
    if (deq2_q.valid && deq_remain) begin
      head_wr_en = 1'b1;
    end else if (link_q.valid && link_empty) begin
      head_wr_en   = 1'b1;
      head_wr_addr = link_q.voq;
      head_wr_data = '{addr: link_q.first_addr, last: (link_q.desc.cells == cells_t'(1))};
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
    end
  end

  always_comb begin
    link_wr_en   = 1'b0;
    link_wr_addr = asm_last_q;
    link_wr_data = '{next: alloc_addr, next_last: hold_cell_q.last, pkt_cells: '0, pkt_last: '0};
    if (write_go && !hold_cell_q.first) begin
      link_wr_en = 1'b1;
    end else if (link_q.valid && !link_empty) begin
      link_wr_en = 1'b1;
      link_wr_addr = tail_rd_data;
      link_wr_data = '{
          next: link_q.first_addr,
          next_last: (link_q.desc.cells == cells_t'(1)),
          pkt_cells: link_q.desc.cells,
          pkt_last: link_q.last_addr
      };
    end
    link_rd_en   = ann_link_rd_en;
    link_rd_addr = ann_link_rd_addr;
    if (deq1_q.valid) begin
      link_rd_en   = 1'b1;
      link_rd_addr = head_rd_data.addr;
    end
  end

  assign desc_wr_en   = link_q.valid;
  assign desc_wr_addr = link_q.first_addr;
  assign desc_wr_data = link_q.desc;
  assign desc_rd_en   = deq2_q.valid;
  assign desc_rd_addr = cell_rdata.tag.first_addr;

  // RAMS
  gr_ram_sp #(
      .DEPTH(CFG.ibuf_cells),
      .WIDTH($bits(cell_word_t))
  ) u_cell_ram (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(cell_enable),
      .write (cell_write),
      .addr  (cell_addr),
      .wdata (cell_wdata),
      .rdata (cell_rdata)
  );

  gr_ram_1r1w #(
      .DEPTH(VOQS),
      .WIDTH($bits(head_t))
  ) u_head_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (head_wr_en),
      .wr_addr(head_wr_addr),
      .wr_data(head_wr_data),
      .rd_en  (head_rd_en),
      .rd_addr(head_rd_addr),
      .rd_data(head_rd_data)
  );

  gr_ram_1r1w #(
      .DEPTH(VOQS),
      .WIDTH(ADDR_W)
  ) u_tail_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (tail_wr_en),
      .wr_addr(tail_wr_addr),
      .wr_data(tail_wr_data),
      .rd_en  (tail_rd_en),
      .rd_addr(tail_rd_addr),
      .rd_data(tail_rd_data)
  );

  gr_ram_1r1w #(
      .DEPTH(CFG.ibuf_cells),
      .WIDTH($bits(link_word_t))
  ) u_link_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (link_wr_en),
      .wr_addr(link_wr_addr),
      .wr_data(link_wr_data),
      .rd_en  (link_rd_en),
      .rd_addr(link_rd_addr),
      .rd_data(link_rd_data)
  );

  gr_ram_1r1w #(
      .DEPTH(CFG.ibuf_cells),
      .WIDTH($bits(desc_t))
  ) u_desc_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (desc_wr_en),
      .wr_addr(desc_wr_addr),
      .wr_data(desc_wr_data),
      .rd_en  (desc_rd_en),
      .rd_addr(desc_rd_addr),
      .rd_data(desc_rd_data)
  );

  // ANNOUNCE
  gr_ibuf_announce #(
      .CFG  (CFG),
      .ann_t(ann_t)
  ) u_announce (
      .clk            (clk),
      .rst_n          (rst_n),
      .slot_start     (slot_start),
      .link_valid     (link_q.valid),
      .link_voq       (link_q.voq),
      .link_cells     (link_q.desc.cells),
      .link_last      (link_q.last_addr),
      .link_empty     (link_empty),
      .deq_valid      (deq1_q.valid),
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
  logic               recycle_valid;
  logic               recycle_dropped;
  logic [   VC_W-1:0] recycle_in_vc;
  logic [COUNT_W-1:0] free_cells;

  gr_ibuf_free #(
      .CFG(CFG)
  ) u_free (
      .clk            (clk),
      .rst_n          (rst_n),
      .slot_start     (slot_start),
      .alloc_valid    (alloc_valid),
      .alloc_addr     (alloc_addr),
      .alloc_take     (write_go),
      .pkt_valid      (rec_go),
      .pkt_drop       (rec_head.drop),
      .pkt_cells      (rec_target.cells),
      .pkt_in_vc      (rec_target.in_vc),
      .deq_ahead      (deq1_q.valid),
      .release_valid  (release_valid),
      .release_addr   (deq2_head_q.addr),
      .defer_valid    (defer_valid),
      .defer_addr     (cell_rdata.tag.first_addr),
      .defer_in_vc    (cell_rdata.tag.in_vc),
      .recycle_valid  (recycle_valid),
      .recycle_dropped(recycle_dropped),
      .recycle_in_vc  (recycle_in_vc),
      .free_cells     (free_cells)
  );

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
  logic [COUNT_W-1:0] queued_q;
  logic [COUNT_W-1:0] assembly_q;
  logic [COUNT_W-1:0] linked_cells;

  assign linked_cells = link_q.valid ? COUNT_W'(link_q.desc.cells) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_q   <= '0;
      assembly_q <= '0;
    end else begin
      queued_q <= queued_q + linked_cells - COUNT_W'(release_valid)
          - COUNT_W'(recycle_valid && !recycle_dropped);
      assembly_q <= assembly_q + COUNT_W'(ib_cell.valid) - linked_cells
          - COUNT_W'(recycle_valid && recycle_dropped);
    end
  end

  // SHARED CREDITS, FENCES, FLUSH AND STATISTICS
  // Tied off until these features land.
  assign fl_busy = 1'b0;
  assign drop    = '0;
  assign rx_pkt  = '0;
  assign ecc     = '0;
  assign fenced  = 1'b0;

  // ASSERTIONS
  a_capacity :
  assert property (@(posedge clk) disable iff (!rst_n)
    (free_count + queued_q + assembly_q + credit_count) == COUNT_W'(CFG.ibuf_cells))
  else $error("gr_ibuf: free + queued + assembly + credits differs from capacity");

  // A held cell has used its credit but not yet its address.
  a_free_list :
  assert property (@(posedge clk) disable iff (!rst_n)
    free_cells == (free_count + credit_count + COUNT_W'(hold_valid_q)))
  else $error("gr_ibuf: free list disagrees with free and promised cells");

  a_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n) occupied_count == (queued_q + assembly_q))
  else $error("gr_ibuf: per-VC occupancy disagrees with queued and assembly cells");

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
