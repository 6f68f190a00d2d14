// Capacity checker of the output buffer: open, reserved, stored, returning and out of use cells against the buffer size.
module gr_obuf_capacity_check #(
    parameter gr_pkg::gr_cfg_t CFG = gr_pkg::GR_CFG_FULL,
    parameter type desc_t = logic,
    localparam int unsigned VCS = gr_pkg::gr_vcs(CFG),
    localparam int unsigned FRONT = 2,
    localparam int unsigned COUNT_W = gr_pkg::gr_obuf_count_w(CFG),
    localparam int unsigned CELLS_W = gr_pkg::gr_cells_w(CFG),
    localparam int unsigned VC_W = gr_pkg::GR_VC_W,
    localparam int unsigned WIDE = COUNT_W + 3
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          reinit,
    input  logic                          admit_valid,
    input  logic  [   VC_W-1:0]           admit_vc,
    input  logic  [CELLS_W-1:0]           admit_cells,
    input  logic                          take,
    input  logic                          store,
    input  logic  [    VCS-1:0]           arrival_select,
    input  logic                          splice_valid,
    input  logic  [   VC_W-1:0]           splice_vc,
    input  logic  [CELLS_W-1:0]           splice_cells,
    input  logic                          splice_fenced,
    input  logic                          to_drop_queue,
    input  logic                          read_cell,
    input  logic  [    VCS-1:0]           rd_select,
    input  logic                          walk_active,
    input  logic                          walk_step,
    input  logic                          walk_error,
    input  logic  [   VC_W-1:0]           walk_vc,
    input  logic  [CELLS_W-1:0]           walk_left,
    input  logic  [    VCS-1:0]           fence_new,
    input  desc_t [  FRONT-1:0]           drop_front,
    input  logic  [  FRONT-1:0]           drop_front_valid,
    input  logic                          drop_refill_error,
    input  logic                          free_lost,
    input  logic                          release_valid,      // cell on its way to the free list
    input  logic  [COUNT_W-1:0]           free_count,
    input  logic  [COUNT_W-1:0]           out_of_use,
    output logic  [    VCS-1:0][WIDE-1:0] reassembly,
    output logic  [    VCS-1:0][WIDE-1:0] queued,
    output logic  [    VCS-1:0][WIDE-1:0] dropping,
    output logic  [    VCS-1:0][WIDE-1:0] reserved,
    output logic  [   WIDE-1:0]           open,
    output logic  [   WIDE-1:0]           free,
    output logic  [   WIDE-1:0]           fenced,
    output logic                          rules_met,
    output logic                          admit_rules_met,
    output logic  [        6:0]           holds
);

  localparam logic [WIDE-1:0] CAPACITY = WIDE'(CFG.obuf_cells);

  typedef logic [WIDE-1:0] wide_t;

  // SHADOW COUNTS
  wide_t [VCS-1:0] reassembly_q;
  wide_t [VCS-1:0] queued_q;
  wide_t [VCS-1:0] dropping_q;
  wide_t [VCS-1:0] reserved_q;  // cells of admitted packets still to arrive
  wide_t           free_q;
  wide_t           open_q;  // free cells that no admission holds
  wide_t           fenced_q;
  logic            releasing_q;

  // Counts after this cycle's arrival, splice, read and walk
  wide_t [VCS-1:0] reassembly_after;
  wide_t [VCS-1:0] queued_after;
  wide_t [VCS-1:0] dropping_after;
  wide_t [VCS-1:0] reserved_after;
  wide_t           admitted;
  logic            unused;  // an arrival of a fenced VC, whose reserved cell stays free
  wide_t [VCS-1:0] kept;  // drop queue cells the front, the walker and a splice still hold
  wide_t [VCS-1:0] lost;
  wide_t           leaving;  // cells out of use from this cycle

  always_comb begin
    leaving = wide_t'(free_lost) + wide_t'(take && !store) + (walk_error ? wide_t'(walk_left) : '0);
    admitted = admit_valid ? wide_t'(admit_cells) : '0;
    unused = (arrival_select != '0) && !take;
    for (int v = 0; v < VCS; v++) begin
      logic  splice_here;
      logic  walk_here;
      wide_t spliced;
      splice_here = splice_valid && (splice_vc == VC_W'(v)) && !splice_fenced;
      walk_here = walk_vc == VC_W'(v);
      spliced = splice_here ? wide_t'(splice_cells) : '0;
      reassembly_after[v] = reassembly_q[v] - spliced + wide_t'(store && arrival_select[v]);
      reserved_after[v] = reserved_q[v] + ((admit_vc == VC_W'(v)) ? admitted : '0) -
          wide_t'(arrival_select[v]);
      queued_after[v] = queued_q[v] + (to_drop_queue ? '0 : spliced) -
          wide_t'(read_cell && rd_select[v]);
      dropping_after[v] = dropping_q[v] + (to_drop_queue ? spliced : '0) -
          wide_t'(walk_step && walk_here) - ((walk_error && walk_here) ? wide_t'(walk_left) : '0);

      kept[v] = to_drop_queue ? spliced : '0;
      for (int k = 0; k < FRONT; k++) begin
        if (drop_front_valid[k] && (drop_front[k].info.vc == VC_W'(v))) begin
          kept[v] = kept[v] + wide_t'(drop_front[k].info.cells);
        end
      end
      if (walk_active && !walk_error && walk_here) begin
        kept[v] = kept[v] + wide_t'(walk_left) - wide_t'(walk_step);
      end
      lost[v] = drop_refill_error ? dropping_after[v] - kept[v] : '0;

      leaving = leaving + lost[v] + (fence_new[v] ? reassembly_after[v] + queued_after[v] : '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reassembly_q <= '0;
      queued_q     <= '0;
      dropping_q   <= '0;
      reserved_q   <= '0;
      free_q       <= CAPACITY;
      open_q       <= CAPACITY;
      fenced_q     <= '0;
      releasing_q  <= 1'b0;
    end else if (reinit) begin
      reassembly_q <= '0;
      queued_q     <= '0;
      dropping_q   <= '0;
      reserved_q   <= '0;
      free_q       <= CAPACITY;
      open_q       <= CAPACITY;
      fenced_q     <= '0;
      releasing_q  <= 1'b0;
    end else begin
      for (int v = 0; v < VCS; v++) begin
        reassembly_q[v] <= fence_new[v] ? '0 : reassembly_after[v];
        queued_q[v]     <= fence_new[v] ? '0 : queued_after[v];
        dropping_q[v]   <= dropping_after[v] - lost[v];
        reserved_q[v]   <= reserved_after[v];
      end
      free_q      <= free_q - wide_t'(take) + wide_t'(releasing_q) - wide_t'(free_lost);
      open_q      <= open_q - admitted + wide_t'(unused) + wide_t'(releasing_q) -
          wide_t'(free_lost);
      fenced_q    <= fenced_q + leaving;
      releasing_q <= read_cell || walk_step;
    end
  end

  assign reassembly = reassembly_q;
  assign queued     = queued_q;
  assign dropping   = dropping_q;
  assign reserved   = reserved_q;
  assign free       = free_q;
  assign open       = open_q;
  assign fenced     = fenced_q;

  // RULES OF THE NEIGHBOURS
  // A cell arrives only into a free cell, a cell taken without a store fences its VC, a
  // splice carries cells that arrived, and a read, a walker step or a walker error takes
  // only cells its queue holds. The drop queue's front and walker hold at most its cells.
  // An admission names a VC and 1 to the largest packet's cells, and a cell arrives only
  // for a VC with cells reserved, counting an admission of the same cycle.
  logic admit_ok;
  logic arrival_ok;
  logic splice_ok;
  logic release_ok;
  logic refill_ok;

  always_comb begin
    arrival_ok = ((arrival_select & (arrival_select - 1'b1)) == '0) &&
        (!take || (arrival_select != '0)) &&
        (!store || take) && (!take || (free_q != '0)) &&
        (!take || store || ((fence_new & arrival_select) != '0));
    splice_ok = !splice_valid || (32'(splice_vc) < VCS);
    release_ok = !(read_cell && walk_step) && (!read_cell || ((rd_select != '0) && ((rd_select & (rd_select - 1'b1)) == '0))) &&
        (!(walk_step || walk_error || walk_active) || (32'(walk_vc) < VCS));
    refill_ok = 1'b1;
    admit_ok = !admit_valid || ((32'(admit_vc) < VCS) && (admit_cells != '0) &&
        (32'(admit_cells) <= CFG.max_pkt_cells));
    for (int v = 0; v < VCS; v++) begin
      admit_ok = admit_ok && !reserved_after[v][WIDE-1];
      if (splice_valid && (splice_vc == VC_W'(v)) && !splice_fenced) begin
        splice_ok = splice_ok && (wide_t'(splice_cells) <= reassembly_q[v]);
      end
      release_ok = release_ok && !queued_after[v][WIDE-1] && !dropping_after[v][WIDE-1];
      refill_ok  = refill_ok && (!drop_refill_error || (kept[v] <= dropping_after[v]));
    end
  end

  assign rules_met = arrival_ok && splice_ok && release_ok && refill_ok;
  assign admit_rules_met = admit_ok;

  // PROPERTIES
  wide_t stored;
  wide_t reserved_total;
  logic  cells_ok;
  logic  reserve_ok;
  logic  capacity_ok;
  logic  free_ok;
  logic  fenced_ok;
  logic  release_seen_ok;
  logic  enough_ok;  // the free list takes and loses only cells it has

  always_comb begin
    stored = '0;
    reserved_total = '0;
    for (int v = 0; v < VCS; v++) begin
      stored = stored + reassembly_q[v] + queued_q[v] + dropping_q[v];
      reserved_total = reserved_total + reserved_q[v];
    end
  end

  assign cells_ok = free_q + stored + wide_t'(releasing_q) + fenced_q == CAPACITY;
  assign reserve_ok = open_q + reserved_total == free_q;
  assign capacity_ok = open_q + reserved_total + stored + wide_t'(releasing_q) + fenced_q == CAPACITY;
  assign free_ok = free_count == COUNT_W'(free_q);
  assign fenced_ok = out_of_use == COUNT_W'(fenced_q);
  assign release_seen_ok = release_valid == releasing_q;
  assign enough_ok = free_q >= wide_t'(take) + wide_t'(free_lost);

  // The proof reads these bits, because its front end takes no implication.
  assign holds = {capacity_ok, reserve_ok, enough_ok, release_seen_ok, fenced_ok, free_ok, cells_ok};

  // ASSERTIONS
  a_rules :
  assert property (@(posedge clk) !rst_n || reinit || rules_met)
  else $error("gr_obuf_capacity_check: a neighbour broke the cell rules");

  a_admit_rules :
  assert property (@(posedge clk) !rst_n || reinit || admit_rules_met)
  else $error("gr_obuf_capacity_check: a cell arrived with no cell reserved for its VC");

  a_cells :
  assert property (@(posedge clk) !rst_n || cells_ok)
  else $error("gr_obuf_capacity_check: free, stored, returning and out of use cells differ from capacity");

  a_capacity :
  assert property (@(posedge clk) !rst_n || capacity_ok)
  else
    $error(
        "gr_obuf_capacity_check: open, reserved, stored, returning and out of use cells differ from capacity"
    );

  a_reserve :
  assert property (@(posedge clk) !rst_n || reserve_ok)
  else $error("gr_obuf_capacity_check: open and reserved cells differ from the free cells");

  a_free :
  assert property (@(posedge clk) !rst_n || free_ok)
  else $error("gr_obuf_capacity_check: free count differs from the free cells");

  a_fenced :
  assert property (@(posedge clk) !rst_n || fenced_ok)
  else $error("gr_obuf_capacity_check: cells out of use differ from the cells that left use");

  a_enough :
  assert property (@(posedge clk) !rst_n || reinit || enough_ok)
  else $error("gr_obuf_capacity_check: more cells taken or lost than are free");

  a_release :
  assert property (@(posedge clk) !rst_n || release_seen_ok)
  else
    $error(
        "gr_obuf_capacity_check: return to the free list differs from the cells read and walked"
    );

endmodule
