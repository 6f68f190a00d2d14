// Output buffer free list: a bump pointer, then a FIFO RAM of returned cells.
module gr_obuf_free #(
    parameter gr_pkg::gr_cfg_t CFG = gr_pkg::GR_CFG_FULL,
    localparam int unsigned CELLS = CFG.obuf_cells,
    localparam int unsigned ADDR_W = gr_pkg::gr_obuf_addr_w(CFG),
    localparam int unsigned COUNT_W = gr_pkg::gr_obuf_count_w(CFG)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    output logic                          alloc_valid,
    output logic [            ADDR_W-1:0] alloc_addr,
    input  logic                          take,
    input  logic                          release_valid,
    input  logic [            ADDR_W-1:0] release_addr,
    input  logic                          clear,
    output logic [           COUNT_W-1:0] free_count,
    output logic [gr_pkg::GR_DEPTH_W-1:0] depth,
    output logic                          lost,            // a FIFO entry was uncorrectable
    input  logic                          scrub_en,
    input  logic [gr_pkg::GR_SCRUB_W-1:0] scrub_interval,
    output logic [                   1:0] rd_err,
    output logic [                   1:0] scrub_err,
    output logic                          init_done
);

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [COUNT_W-1:0] count_t;

  if (CELLS != (1 << ADDR_W)) begin : g_cells_check
    $fatal(1, "gr_obuf_free: obuf_cells must be a power of two for the depth shift");
  end

  function automatic addr_t next_addr(addr_t addr);
    return (addr == addr_t'(CELLS - 1)) ? '0 : addr + 1'b1;
  endfunction

  // STATE
  count_t bump_q;  // cells never handed out are bump_q and up
  addr_t  fifo_head_q;
  addr_t  fifo_tail_q;
  count_t fifo_count_q;
  logic   fetch_q;  // FIFO read in flight into the allocation registers
  logic   alloc_valid_q;
  addr_t  alloc_addr_q;
  logic   spare_valid_q;  // next address behind the allocation register
  addr_t  spare_addr_q;
  count_t free_count_q;

  // REFILL DECISION
  // Two addresses are kept ready and refilled as they are taken, so a cell
  // arriving every slot always finds one, even when a FIFO entry turns out
  // uncorrectable and is dropped. With the list empty, a returned cell goes
  // straight to the registers, because the scheduler may admit a cell as soon
  // as it sees the return. That choice looks only at the registers before this
  // cycle's take, which keeps the arrival off the FIFO write enable.
  logic   kept_valid;
  addr_t  kept_addr;
  logic   kept_spare;
  logic   incoming;
  addr_t  incoming_addr;
  logic   need;
  logic   from_bump;
  logic   from_fifo;
  logic   from_release;
  logic   fifo_push;
  addr_t  fifo_rdata;
  logic   fetched;
  logic   list_empty;
  logic   both_full;  // allocation and spare registers before this cycle's take

  assign list_empty   = (bump_q == count_t'(CELLS)) && (fifo_count_q == '0);
  assign both_full    = alloc_valid_q && spare_valid_q;

  assign kept_valid   = take ? spare_valid_q : alloc_valid_q;
  assign kept_addr    = take ? spare_addr_q : alloc_addr_q;
  assign kept_spare   = spare_valid_q && !take;
  assign need         = !(kept_valid && kept_spare) && !fetch_q;
  assign from_bump    = need && (bump_q != count_t'(CELLS));
  assign from_fifo    = need && !from_bump && (fifo_count_q != '0);
  assign from_release = release_valid && list_empty && !fetch_q && !both_full;
  assign fifo_push    = release_valid && !from_release;

  // FIFO RAM
  // The FIFO is never read on two cycles in a row (fetch_q blocks the next
  // read), so the scrubber always finds a free cycle and scrub_hold stays low.
  logic scrub_hold;

  gr_ram_1r1w #(
      .DEPTH(CELLS),
      .WIDTH(ADDR_W),
      .SCRUB(1'b1)
  ) u_fifo_ram (
      .clk           (clk),
      .rst_n         (rst_n),
      .wr_en         (fifo_push),
      .wr_addr       (fifo_tail_q),
      .wr_data       (release_addr),
      .rd_en         (from_fifo),
      .rd_addr       (fifo_head_q),
      .rd_data       (fifo_rdata),
      .rd_err        (rd_err),
      .scrub_en      (scrub_en),
      .scrub_interval(scrub_interval),
      .scrub_err     (scrub_err),
      .scrub_hold    (scrub_hold),
      .init_done     (init_done)
  );

  // An uncorrectable entry is not handed out, so its cell leaves use.
  assign fetched = fetch_q && !rd_err[1];
  assign lost    = fetch_q && rd_err[1];

  assign incoming = fetched || from_bump || from_release;

  always_comb begin
    incoming_addr = release_addr;
    if (fetched) begin
      incoming_addr = fifo_rdata;
    end else if (from_bump) begin
      incoming_addr = addr_t'(bump_q);
    end
  end

  // POINTERS AND COUNTS
  // The take comes from the arrival decode and the loss from the FIFO RAM
  // decode, both late, so they select between counts formed ahead.
  count_t fifo_count_stay;
  count_t fifo_count_fetch;
  count_t free_count_kept;
  count_t free_count_less;
  count_t free_count_less_two;

  assign fifo_count_stay     = fifo_push ? fifo_count_q + 1'b1 : fifo_count_q;
  assign fifo_count_fetch    = fifo_push ? fifo_count_q : fifo_count_q - 1'b1;
  assign free_count_kept     = free_count_q + count_t'(release_valid);
  assign free_count_less     = free_count_kept - count_t'(1);
  assign free_count_less_two = free_count_kept - count_t'(2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bump_q        <= '0;
      fifo_head_q   <= '0;
      fifo_tail_q   <= '0;
      fifo_count_q  <= '0;
      fetch_q       <= 1'b0;
      alloc_valid_q <= 1'b0;
      alloc_addr_q  <= '0;
      spare_valid_q <= 1'b0;
      spare_addr_q  <= '0;
      free_count_q  <= count_t'(CELLS);
    end else if (clear) begin
      bump_q        <= '0;
      fifo_head_q   <= '0;
      fifo_tail_q   <= '0;
      fifo_count_q  <= '0;
      fetch_q       <= 1'b0;
      alloc_valid_q <= 1'b0;
      alloc_addr_q  <= '0;
      spare_valid_q <= 1'b0;
      spare_addr_q  <= '0;
      free_count_q  <= count_t'(CELLS);
    end else begin
      fetch_q <= from_fifo;

      if (from_bump) begin
        bump_q <= bump_q + 1'b1;
      end

      if (from_fifo) begin
        fifo_head_q <= next_addr(fifo_head_q);
      end

      if (fifo_push) begin
        fifo_tail_q <= next_addr(fifo_tail_q);
      end

      fifo_count_q <= from_fifo ? fifo_count_fetch : fifo_count_stay;
      free_count_q  <= (take && lost) ? free_count_less_two
          : (take || lost) ? free_count_less : free_count_kept;

      alloc_valid_q <= kept_valid || incoming;
      alloc_addr_q <= kept_valid ? kept_addr : incoming_addr;
      spare_valid_q <= kept_spare || (kept_valid && incoming);
      if (!kept_spare) begin
        spare_addr_q <= incoming_addr;
      end
    end
  end

  assign alloc_valid = alloc_valid_q;
  assign alloc_addr  = alloc_addr_q;
  assign free_count  = free_count_q;

  // DEPTH
  // Occupancy times 16 over the buffer size, saturated at 15.
  localparam int unsigned SCALED_W = COUNT_W + gr_pkg::GR_DEPTH_W;

  count_t                          occupancy;
  logic   [          SCALED_W-1:0] scaled;
  logic   [gr_pkg::GR_DEPTH_W-1:0] depth_q;

  assign occupancy = count_t'(CELLS) - free_count_q;
  assign scaled    = (SCALED_W'(occupancy) << gr_pkg::GR_DEPTH_W) >> ADDR_W;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      depth_q <= '0;
    end else if (scaled > SCALED_W'((1 << gr_pkg::GR_DEPTH_W) - 1)) begin
      depth_q <= '1;
    end else begin
      depth_q <= scaled[gr_pkg::GR_DEPTH_W-1:0];
    end
  end

  assign depth = depth_q;

  // ASSERTIONS
  a_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> alloc_valid_q)
  else $error("gr_obuf_free: allocation from an empty free list");

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    release_valid |-> (free_count_q < count_t'(CELLS)))
  else $error("gr_obuf_free: more cells returned than exist");

  a_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
    (COUNT_W + 1)'(free_count_q) == (COUNT_W + 1)'(CELLS) - (COUNT_W + 1)'(bump_q)
      + (COUNT_W + 1)'(fifo_count_q) + (COUNT_W + 1)'(alloc_valid_q)
      + (COUNT_W + 1)'(spare_valid_q) + (COUNT_W + 1)'(fetch_q))
  else $error("gr_obuf_free: free count disagrees with the list");

  a_never_held :
  assert property (@(posedge clk) disable iff (!rst_n) !scrub_hold)
  else $error("gr_obuf_free: scrub hold raised although reads are never back to back");

  a_release_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> init_done)
  else $error("gr_obuf_free: cell returned before the FIFO was initialized");

  a_ctrl_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({take, release_valid, clear}))
  else $error("gr_obuf_free: unknown control");

  a_release_known :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> !$isunknown(release_addr))
  else $error("gr_obuf_free: unknown returned address");

  a_spare_behind :
  assert property (@(posedge clk) disable iff (!rst_n) spare_valid_q |-> alloc_valid_q)
  else $error("gr_obuf_free: spare address without an allocation address");

  a_incoming_room :
  assert property (@(posedge clk) disable iff (!rst_n) incoming |-> !(kept_valid && kept_spare))
  else $error("gr_obuf_free: address arrived with both registers full");

  a_alloc_known :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid_q |-> !$isunknown(alloc_addr_q))
  else $error("gr_obuf_free: unknown free address");

endmodule
