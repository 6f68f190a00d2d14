// Drop walker of the output buffer: frees the cells of dropped packets along their links.
module gr_obuf_walk #(
    parameter gr_pkg::gr_cfg_t CFG = gr_pkg::GR_CFG_FULL,
    parameter type desc_t = logic,
    localparam int unsigned ADDR_W = gr_pkg::gr_obuf_addr_w(CFG),
    localparam int unsigned CELLS_W = gr_pkg::gr_cells_w(CFG),
    localparam int unsigned VC_W = gr_pkg::GR_VC_W
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                reinit,
    input  logic                head_valid,   // drop queue
    input  desc_t               head_desc,
    input  logic                rd_valid,
    input  logic                read_link,    // a rd's link is read this cycle
    input  logic  [ ADDR_W-1:0] link_rdata,
    input  logic                link_error,
    output logic                walk_start,
    output logic                walk_step,
    output logic                walk_read,
    output logic                walk_error,
    output logic                walk_active,
    output logic  [ ADDR_W-1:0] walk_ptr,
    output logic  [CELLS_W-1:0] walk_left,
    output logic  [   VC_W-1:0] walk_vc
);

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [CELLS_W-1:0] cells_t;
  typedef logic [VC_W-1:0] vc_t;

  // It steps only where neither the previous cycle read the link RAM nor this
  // cycle's rd will read it next cycle, so it frees at most one cell every two
  // cycles.
  logic   link_rd_q;
  logic   walk_active_q;
  logic   walk_fetch_q;  // the walker's link read is on link_rdata
  addr_t  walk_ptr_q;
  cells_t walk_left_q;
  vc_t    walk_vc_q;
  logic   walk_last;

  assign walk_step  = walk_active_q && !walk_fetch_q && !rd_valid && !read_link && !link_rd_q;
  assign walk_last  = walk_step && (walk_left_q == cells_t'(1));
  assign walk_read  = walk_step && !walk_last;
  assign walk_error = walk_fetch_q && link_error;
  assign walk_start = head_valid && (!walk_active_q || walk_last) && !reinit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_rd_q <= 1'b0;
    end else begin
      link_rd_q <= read_link || walk_read;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_active_q <= 1'b0;
      walk_fetch_q  <= 1'b0;
      walk_ptr_q    <= '0;
      walk_left_q   <= '0;
      walk_vc_q     <= '0;
    end else if (reinit) begin
      walk_active_q <= 1'b0;
      walk_fetch_q  <= 1'b0;
    end else begin
      walk_fetch_q <= walk_read;
      if (walk_start) begin
        walk_active_q <= 1'b1;
        walk_ptr_q    <= head_desc.pid;
        walk_left_q   <= head_desc.info.cells;
        walk_vc_q     <= head_desc.info.vc;
      end else begin
        if (walk_last || walk_error) begin
          walk_active_q <= 1'b0;
        end
        if (walk_step) begin
          walk_left_q <= walk_left_q - 1'b1;
        end
        if (walk_fetch_q) begin
          walk_ptr_q <= link_rdata;
        end
      end
    end
  end

  assign walk_active = walk_active_q;
  assign walk_ptr    = walk_ptr_q;
  assign walk_left   = walk_left_q;
  assign walk_vc     = walk_vc_q;

  // ASSERTIONS
  a_walk_link_known :
  assert property (@(posedge clk) disable iff (!rst_n) walk_fetch_q |-> !$isunknown(link_rdata))
  else $error("gr_obuf_walk: unwritten link followed by the drop walker");

endmodule
