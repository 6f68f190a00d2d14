// Output buffer egress reads: cell addresses, filler after a fence, and the returned beats.
module gr_obuf_read #(
    parameter gr_pkg::gr_cfg_t CFG = gr_pkg::GR_CFG_FULL,
    parameter type cell_beat_t = logic,
    parameter type ob_rd_t = logic,
    parameter type desc_t = logic,
    parameter type cell_word_t = logic,
    localparam int unsigned VCS = gr_pkg::gr_vcs(CFG),
    localparam int unsigned ADDR_W = gr_pkg::gr_obuf_addr_w(CFG),
    localparam int unsigned CELLS_W = gr_pkg::gr_cells_w(CFG)
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    reinit,
    input  ob_rd_t                  rd,
    input  logic       [   VCS-1:0] shown_valid,
    input  desc_t      [   VCS-1:0] shown_desc,
    input  logic       [   VCS-1:0] fence,
    // LINK RAM
    input  logic       [ADDR_W-1:0] link_rdata,
    input  logic                    link_error,
    output logic                    read_link,        // a rd's link is read this cycle
    output logic       [ADDR_W-1:0] read_link_addr,
    output logic       [   VCS-1:0] read_link_error,
    // READ DECISION
    output logic       [   VCS-1:0] rd_select,
    output logic       [   VCS-1:0] read_first,       // rd starts the head packet of its VC
    output logic                    read_cell,
    output logic       [ADDR_W-1:0] read_addr,
    // CELL RAM
    input  logic                    cell_read,
    input  cell_word_t              cell_rdata,
    input  logic                    cell_error,
    output cell_beat_t              rd_beat
);

  localparam int unsigned BEAT_W = CFG.beat_bits;

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [CELLS_W-1:0] cells_t;
  typedef logic [gr_pkg::GR_VC_W-1:0] vc_t;
  typedef logic [BEAT_W-1:0] data_t;

  // EGRESS READ
  // A rd with nothing started on its VC starts the head packet. The next cell
  // of a started packet comes from read_ptr_q, or straight from the link RAM
  // when its link was read in the previous cycle. A rd on a fenced VC, or on
  // one whose link has just come back uncorrectable, returns poisoned filler.
  cells_t [VCS-1:0] read_left_q;  // cells of the started packet not yet read
  addr_t  [VCS-1:0] read_ptr_q;
  logic   [VCS-1:0] read_link_select_q;
  logic             read_link_q;
  addr_t            read_link_addr_q;
  logic             read_link_done_q;  // that link is on link_rdata this cycle
  logic             read_fill;
  cells_t           read_left_next;
  logic             read_mark;

  assign read_link_error = (read_link_done_q && link_error) ? read_link_select_q : '0;

  // Each VC's own count says whether a rd starts its head packet, so the queue pops
  // need no VC select.
  logic read_started;

  for (genvar vc = 0; vc < VCS; vc++) begin : g_read_first
    assign read_first[vc] = rd_select[vc] && (read_left_q[vc] == '0);
  end

  // The VC's state is picked by one-hot AND-OR so no index reads past the last VC.
  always_comb begin
    cells_t left;
    addr_t  pointer;
    desc_t  first;
    logic   bypass;
    left    = '0;
    pointer = '0;
    first   = '0;
    bypass  = 1'b0;
    for (int vc = 0; vc < VCS; vc++) begin
      rd_select[vc] = rd.valid && (rd.vc == vc_t'(vc));
      if (rd_select[vc]) begin
        left |= read_left_q[vc];
        pointer |= read_ptr_q[vc];
        first |= shown_desc[vc];
        bypass |= read_link_done_q && read_link_select_q[vc];
      end
    end
    read_started   = (left != '0);
    read_fill      = |(rd_select & (fence | read_link_error));
    read_cell      = rd.valid && !read_fill;
    read_addr      = bypass ? link_rdata : pointer;
    read_left_next = left - 1'b1;
    read_mark      = 1'b0;
    if (!read_started) begin
      read_addr      = first.pid;
      read_left_next = first.info.cells - 1'b1;
      read_mark      = first.info.mark;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_left_q        <= '0;
      read_ptr_q         <= '0;
      read_link_q        <= 1'b0;
      read_link_addr_q   <= '0;
      read_link_done_q   <= 1'b0;
      read_link_select_q <= '0;
    end else if (reinit) begin
      read_left_q      <= '0;
      read_link_q      <= 1'b0;
      read_link_done_q <= 1'b0;
    end else begin
      read_link_q      <= read_cell && (read_left_next != '0);
      read_link_done_q <= read_link_q;
      if (rd.valid) begin
        read_link_addr_q   <= read_addr;
        read_link_select_q <= rd_select;
      end
      for (int vc = 0; vc < VCS; vc++) begin
        if (rd_select[vc]) begin
          read_left_q[vc] <= read_left_next;
        end
        if (read_link_done_q && read_link_select_q[vc]) begin
          read_ptr_q[vc] <= link_rdata;
        end
      end
    end
  end


  assign read_link      = read_link_q;
  assign read_link_addr = read_link_addr_q;

  // READ DATA
  // The cell RAM has a register after its decoder, so the whole cell word is in
  // flops two cycles after the read and beat 0 leaves from it at once. The stage
  // holds for beat 1, because the next read is two cycles on and lands in the
  // stage a cycle after beat 1. The uncorrectable flag comes with beat 0 only
  // and is kept for beat 1. The ECN mark of a packet rides on its first cell.
  var type (rd_beat.sb) fill_sb;
  var type (rd_beat.sb) cell_sb;
  logic                 fill_q;
  logic                 fill_due_q;
  logic                 fill_last_q;
  vc_t                  fill_vc_q;
  logic                 mark_q;
  logic                 mark_due_q;
  logic                 beat0_due_q;
  logic                 beat1_due_q;
  logic                 out_valid_q;
  logic                 out_beat_q;
  logic                 out_fill_q;
  var type (rd_beat.sb) out_fill_sb_q;
  logic                 out_mark_q;
  logic                 out_error_q;  // uncorrectable cell word, for beat 1
  data_t                cell_data;

  always_comb begin
    fill_sb        = '0;
    fill_sb.last   = fill_last_q;
    fill_sb.vc     = fill_vc_q;
    fill_sb.poison = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q      <= 1'b0;
      fill_due_q  <= 1'b0;
      beat0_due_q <= 1'b0;
      beat1_due_q <= 1'b0;
      out_valid_q <= 1'b0;
      out_beat_q  <= 1'b0;
      out_fill_q  <= 1'b0;
      out_error_q <= 1'b0;
    end else begin
      fill_q      <= rd.valid && read_fill;
      fill_due_q  <= fill_q;
      beat0_due_q <= cell_read || fill_q;
      beat1_due_q <= beat0_due_q;
      out_valid_q <= beat0_due_q || beat1_due_q;
      out_beat_q  <= beat1_due_q;
      if (beat0_due_q) begin
        out_fill_q <= fill_due_q;
      end
      if (out_valid_q && !out_beat_q) begin
        out_error_q <= cell_error;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rd.valid) begin
      mark_q      <= read_mark;
      fill_last_q <= (read_left_next == '0);
      fill_vc_q   <= rd.vc;
    end
    mark_due_q <= mark_q;
    if (beat0_due_q) begin
      out_mark_q    <= mark_due_q;
      out_fill_sb_q <= fill_sb;
    end
  end

  // Filler data is zeroed and its sideband chosen after the registers, so the
  // filler select is not behind the cell RAM decode.
  always_comb begin
    cell_sb        = cell_rdata.sb;
    cell_sb.poison = cell_sb.poison | (out_beat_q ? out_error_q : cell_error);
    cell_data      = out_beat_q ? cell_rdata.beat1 : cell_rdata.beat0;
  end

  always_comb begin
    rd_beat         = '0;
    rd_beat.valid   = out_valid_q;
    rd_beat.beat    = out_beat_q;
    rd_beat.data    = out_fill_q ? '0 : cell_data;
    rd_beat.sb      = out_fill_q ? out_fill_sb_q : cell_sb;
    rd_beat.sb.mark = out_mark_q;
  end

  // ASSERTIONS
  a_rd_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(rd.valid))
  else $error("gr_obuf_read: unknown rd");

  a_rd_vc_range :
  assert property (@(posedge clk) disable iff (!rst_n) rd.valid |-> (!$isunknown(
      rd.vc
  ) && (rd.vc < vc_t'(VCS))))
  else $error("gr_obuf_read: rd for a missing VC");

  a_rd_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) rd.valid |=> !rd.valid)
  else $error("gr_obuf_read: rd on consecutive cycles");

  a_rd_has_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rd.valid && !read_started) |-> |(rd_select & shown_valid))
  else $error("gr_obuf_read: rd with no packet to start");

  a_fill_started :
  assert property (@(posedge clk) disable iff (!rst_n) (rd.valid && read_fill) |-> read_started)
  else $error("gr_obuf_read: rd starts a packet on a fenced VC");

  a_read_link_known :
  assert property (@(posedge clk) disable iff (!rst_n) read_link_done_q |-> !$isunknown(link_rdata))
  else $error("gr_obuf_read: unwritten link followed by a read");

  a_rd_beat_known :
  assert property (@(posedge clk) disable iff (!rst_n) rd_beat.valid |-> !$isunknown(
      {rd_beat.beat, rd_beat.sb}
  ))
  else $error("gr_obuf_read: read returned an unwritten cell");

endmodule
