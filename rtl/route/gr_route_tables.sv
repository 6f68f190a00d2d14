// Route table RAMs of one input port in two banks, with the walk, the swap copy and CSR reads.
module gr_route_tables #(
    parameter gr_pkg::gr_cfg_t CFG = gr_pkg::GR_CFG_FULL,
    parameter type rt_wr_t = logic,
    parameter type rt_rd_t = logic,
    parameter type rt_rd_rsp_t = logic,
    localparam int unsigned INDEX_W = gr_pkg::GR_TABLE_INDEX_W,
    localparam int unsigned ENTRY_W = $bits(gr_pkg::gr_route_entry_t),
    localparam int unsigned FIELD_W = gr_pkg::GR_TABLE_PORT_W
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  rt_wr_t                   rt_wr,
    input  logic                     swap,
    output logic                     active,
    output logic                     copy_busy,
    input  rt_rd_t                   rt_rd,
    output rt_rd_rsp_t               rt_rd_rsp,
    input  logic                     lookup_valid,
    input  logic                     lookup_bank,
    input  logic                     lookup_endpoint,  // endpoint table, not switch
    input  logic       [INDEX_W-1:0] lookup_group,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the low bits address the local RAM. The pipeline checks the index against the size.
    input  logic       [INDEX_W-1:0] lookup_local,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [INDEX_W-1:0] lookup_draw,
    output logic       [ENTRY_W-1:0] group_entry,
    output logic       [ENTRY_W-1:0] local_entry,
    output logic       [FIELD_W-1:0] list_group,
    input  logic                     draw_rd_en,
    input  logic                     draw_bank,
    input  logic       [INDEX_W-1:0] draw_group,
    output logic                     draw_valid,
    output logic       [FIELD_W-1:0] draw_primary,
    output logic                     init_done
);

  import gr_pkg::*;

  // SIZES
  // The switch and endpoint tables share the local RAM, the endpoint table in the upper half of
  // each bank. Either table alone stays under the macro limit even with both banks.
  localparam int unsigned RAMS = 3;
  localparam int unsigned RAM_GROUP = 0;
  localparam int unsigned RAM_LOCAL = 1;
  localparam int unsigned RAM_LIST = 2;

  localparam int unsigned GROUP_W = gr_clog2(CFG.group_entries);
  localparam int unsigned LIST_W = gr_clog2(GR_UGAL_LIST);
  localparam int unsigned LOCAL_INDEX_W = gr_clog2(
      (CFG.switch_entries > CFG.endpoint_entries) ? CFG.switch_entries : CFG.endpoint_entries
  );
  localparam int unsigned LOCAL_W = LOCAL_INDEX_W + 1;  // {endpoint table, index}
  localparam int unsigned STEP_W =
      (GROUP_W > LIST_W) ? ((GROUP_W > LOCAL_W) ? GROUP_W : LOCAL_W) :
      ((LIST_W > LOCAL_W) ? LIST_W : LOCAL_W);
  localparam int unsigned CSR_RD_LAT = 8;

  if (STEP_W > INDEX_W) begin : g_bad_entries
    $error("gr_route_tables: a table has more entries than the register index can address");
  end

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [STEP_W-1:0] step_t;
  typedef logic [STEP_W:0] ram_addr_t;  // {bank, word}

  function automatic int unsigned ram_word_w(int unsigned ram);
    case (ram)
      RAM_GROUP: return GROUP_W;
      RAM_LOCAL: return LOCAL_W;
      default:   return LIST_W;
    endcase
  endfunction

  function automatic int unsigned table_entries(gr_table_e table_number);
    case (table_number)
      GR_TABLE_GROUP:  return CFG.group_entries;
      GR_TABLE_SWITCH: return CFG.switch_entries;
      GR_TABLE_UGAL:   return GR_UGAL_LIST;
      default:         return CFG.endpoint_entries;
    endcase
  endfunction

  function automatic logic index_in_range(gr_table_e table_number, index_t index);
    return 32'(index) < table_entries(table_number);
  endfunction

  function automatic int unsigned ram_of(gr_table_e table_number);
    case (table_number)
      GR_TABLE_GROUP: return RAM_GROUP;
      GR_TABLE_UGAL:  return RAM_LIST;
      default:        return RAM_LOCAL;
    endcase
  endfunction

  // Word of a table entry inside one bank of its RAM.
  function automatic step_t word_of(gr_table_e table_number, index_t index);
    case (table_number)
      GR_TABLE_SWITCH:   return step_t'({1'b0, index[LOCAL_INDEX_W-1:0]});
      GR_TABLE_ENDPOINT: return step_t'({1'b1, index[LOCAL_INDEX_W-1:0]});
      default:           return step_t'(index);
    endcase
  endfunction

  // A walk or copy step that lies inside one bank of the RAM.
  function automatic logic step_in_ram(int unsigned ram, step_t step);
    return 32'(step) < (1 << ram_word_w(ram));
  endfunction

  // TABLE RAMS
  // No check bits: only the buffer memories are protected, and the encoder would sit on the
  // write path behind rt_wr and the walk. Every read is used in the cycle after it, so the
  // macros need no read hold. Lookups read the active bank while writes go to the shadow, and
  // the CSR read waits out a table write, so no read meets a write to its word. The bypass is
  // left out and the wrappers assert that the two never collide.
  logic            [RAMS-1:0] ram_rd_en;
  ram_addr_t       [RAMS-1:0] ram_rd_addr;
  gr_route_entry_t [RAMS-1:0] ram_rd_data;
  logic            [RAMS-1:0] ram_wr_en;
  ram_addr_t       [RAMS-1:0] ram_wr_addr;
  gr_route_entry_t [RAMS-1:0] ram_wr_data;

  for (genvar r = 0; r < RAMS; r++) begin : g_ram
    localparam int unsigned WORD_W = ram_word_w(r);

    logic [ENTRY_W-1:0] rd_word;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [        1:0] rd_err;
    logic [        1:0] scrub_err;
    logic               scrub_hold;
    logic               ram_init_done;
    /* verilator lint_on UNUSEDSIGNAL */

    gr_ram_1r1w #(
        .DEPTH (2 << WORD_W),
        .WIDTH (ENTRY_W),
        .ECC   (1'b0),
        .BYPASS(1'b0),
        .HOLD  (1'b0)
    ) u_ram (
        .clk           (clk),
        .rst_n         (rst_n),
        .wr_en         (ram_wr_en[r]),
        .wr_addr       ({ram_wr_addr[r][STEP_W], ram_wr_addr[r][WORD_W-1:0]}),
        .wr_data       (ram_wr_data[r]),
        .rd_en         (ram_rd_en[r]),
        .rd_addr       ({ram_rd_addr[r][STEP_W], ram_rd_addr[r][WORD_W-1:0]}),
        .rd_data       (rd_word),
        .rd_err        (rd_err),
        .scrub_en      (1'b0),
        .scrub_interval('0),
        .scrub_err     (scrub_err),
        .scrub_hold    (scrub_hold),
        .init_done     (ram_init_done)
    );

    assign ram_rd_data[r] = rd_word;
  end

  assign group_entry = ram_rd_data[RAM_GROUP];
  assign local_entry = ram_rd_data[RAM_LOCAL];
  assign list_group  = ram_rd_data[RAM_LIST].primary;

  // DRAW RAM
  // A second copy of the group table's valid bit and primary port, read one cycle after the
  // lookup at the drawn group. It is written with the group RAM and copied from its read data,
  // so its read port serves only the UGAL check.
  typedef struct packed {
    logic               valid;
    logic [FIELD_W-1:0] primary;
  } draw_entry_t;

  ram_addr_t         draw_wr_addr;
  draw_entry_t       draw_wr_data;
  draw_entry_t       draw_rd_data;

  /* verilator lint_off UNUSEDSIGNAL */
  logic        [1:0] draw_rd_err;
  logic        [1:0] draw_scrub_err;
  logic              draw_scrub_hold;
  logic              draw_init_done;
  /* verilator lint_on UNUSEDSIGNAL */

  assign draw_wr_addr = ram_wr_addr[RAM_GROUP];
  assign draw_wr_data = '{
          valid: ram_wr_data[RAM_GROUP].valid,
          primary: ram_wr_data[RAM_GROUP].primary
      };

  gr_ram_1r1w #(
      .DEPTH (2 << GROUP_W),
      .WIDTH ($bits(draw_entry_t)),
      .ECC   (1'b0),
      .BYPASS(1'b0),
      .HOLD  (1'b0)
  ) u_draw_ram (
      .clk           (clk),
      .rst_n         (rst_n),
      .wr_en         (ram_wr_en[RAM_GROUP]),
      .wr_addr       ({draw_wr_addr[STEP_W], draw_wr_addr[GROUP_W-1:0]}),
      .wr_data       (draw_wr_data),
      .rd_en         (draw_rd_en),
      .rd_addr       ({draw_bank, draw_group[GROUP_W-1:0]}),
      .rd_data       (draw_rd_data),
      .rd_err        (draw_rd_err),
      .scrub_en      (1'b0),
      .scrub_interval('0),
      .scrub_err     (draw_scrub_err),
      .scrub_hold    (draw_scrub_hold),
      .init_done     (draw_init_done)
  );

  assign draw_valid   = draw_rd_data.valid;
  assign draw_primary = draw_rd_data.primary;

  // INITIALIZATION WALK
  // One word of every RAM per cycle, both banks, all words including those past a table's size.
  logic      init_active_q;
  ram_addr_t init_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_active_q <= 1'b1;
      init_addr_q   <= '0;
    end else if (init_active_q) begin
      init_addr_q   <= init_addr_q + 1'b1;
      init_active_q <= (init_addr_q != '1);
    end
  end

  assign init_done = !init_active_q;

  // SWAP AND COPY
  // The copy reads the new active bank only in cycles the lookup and the CSR read leave free,
  // and writes the same word of the new shadow bank two cycles later. The read data is
  // registered first, so the RAM output is not on the write path.
  logic                       active_q;
  logic                       copy_active_q;
  step_t                      copy_step_q;
  logic                       copy_data_q;  // copy read data at the RAM outputs
  step_t                      copy_data_step_q;
  logic                       copy_wr_q;
  step_t                      copy_wr_step_q;
  gr_route_entry_t [RAMS-1:0] copy_entry_q;
  logic                       csr_rd_pending_q;
  logic                       copy_rd;

  assign copy_rd = !lookup_valid && !csr_rd_pending_q && copy_active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q         <= 1'b0;
      copy_active_q    <= 1'b0;
      copy_step_q      <= '0;
      copy_data_q      <= 1'b0;
      copy_data_step_q <= '0;
      copy_wr_q        <= 1'b0;
      copy_wr_step_q   <= '0;
    end else begin
      copy_data_q <= copy_rd;
      copy_wr_q   <= copy_data_q;
      if (copy_rd) begin
        copy_data_step_q <= copy_step_q;
      end
      if (copy_data_q) begin
        copy_wr_step_q <= copy_data_step_q;
      end
      if (swap) begin
        active_q      <= !active_q;
        copy_active_q <= 1'b1;
        copy_step_q   <= '0;
      end else if (copy_rd) begin
        copy_active_q <= (copy_step_q != '1);
        copy_step_q   <= copy_step_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (copy_data_q) begin
      copy_entry_q <= ram_rd_data;
    end
  end

  assign active    = active_q;
  assign copy_busy = copy_active_q || copy_data_q || copy_wr_q;

  // CSR READ
  // The read waits for a cycle without a lookup and without a table write, so it never meets
  // the write of its own word and returns the written value. During the walk it reads nothing
  // and answers an invalid entry, which is what the walk writes.
  gr_table_e csr_rd_table_q;
  index_t    csr_rd_index_q;
  logic      csr_rd;
  logic      csr_rd_ram;
  logic      csr_rd_bank;
  logic      csr_rd_data_q;
  gr_table_e csr_rd_data_table_q;
  logic      csr_rd_data_ok_q;

  assign csr_rd      = !lookup_valid && !rt_wr.valid && csr_rd_pending_q;
  assign csr_rd_ram  = csr_rd && !init_active_q && index_in_range(csr_rd_table_q, csr_rd_index_q);

  // While the copy runs the shadow bank is only partly written, so reads are taken from the
  // active bank, which is what the shadow will hold once the copy ends.
  assign csr_rd_bank = copy_active_q ? active_q : !active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_rd_pending_q <= 1'b0;
      csr_rd_data_q    <= 1'b0;
    end else begin
      csr_rd_data_q <= csr_rd;
      if (rt_rd.valid) begin
        csr_rd_pending_q <= 1'b1;
      end else if (csr_rd) begin
        csr_rd_pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rt_rd.valid) begin
      csr_rd_table_q <= rt_rd.table_sel;
      csr_rd_index_q <= rt_rd.index;
    end
    if (csr_rd) begin
      csr_rd_data_table_q <= csr_rd_table_q;
      csr_rd_data_ok_q    <= csr_rd_ram;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rt_rd_rsp <= '0;
    end else begin
      rt_rd_rsp.valid <= csr_rd_data_q;
      if (csr_rd_data_q) begin
        rt_rd_rsp.entry <= csr_rd_data_ok_q ? ram_rd_data[ram_of(csr_rd_data_table_q)] : '0;
      end
    end
  end

  // RAM READ PORTS
  // A lookup reads every RAM, so the table choice stays off all addresses but the local one.
  ram_addr_t [RAMS-1:0] lookup_addr;

  assign lookup_addr[RAM_GROUP] = {lookup_bank, step_t'(lookup_group)};
  assign lookup_addr[RAM_LOCAL] = {
    lookup_bank, step_t'({lookup_endpoint, lookup_local[LOCAL_INDEX_W-1:0]})
  };
  assign lookup_addr[RAM_LIST] = {lookup_bank, step_t'(lookup_draw)};

  always_comb begin
    for (int r = 0; r < RAMS; r++) begin
      ram_rd_en[r]   = 1'b0;
      ram_rd_addr[r] = '0;
      if (lookup_valid) begin
        ram_rd_en[r]   = 1'b1;
        ram_rd_addr[r] = lookup_addr[r];
      end else if (csr_rd) begin
        ram_rd_en[r]   = csr_rd_ram && (ram_of(csr_rd_table_q) == r);
        ram_rd_addr[r] = {csr_rd_bank, word_of(csr_rd_table_q, csr_rd_index_q)};
      end else if (copy_rd) begin
        ram_rd_en[r]   = step_in_ram(r, copy_step_q);
        ram_rd_addr[r] = {active_q, copy_step_q};
      end
    end
  end

  // RAM WRITE PORTS
  always_comb begin
    for (int r = 0; r < RAMS; r++) begin
      ram_wr_en[r]   = 1'b0;
      ram_wr_addr[r] = '0;
      ram_wr_data[r] = '0;
      if (init_active_q) begin
        ram_wr_en[r]   = step_in_ram(r, init_addr_q[STEP_W-1:0]);
        ram_wr_addr[r] = init_addr_q;
      end else if (copy_wr_q) begin
        ram_wr_en[r]   = step_in_ram(r, copy_wr_step_q);
        ram_wr_addr[r] = {!active_q, copy_wr_step_q};
        ram_wr_data[r] = copy_entry_q[r];
      end else if (rt_wr.valid && (ram_of(rt_wr.table_sel) == r)) begin
        ram_wr_en[r]   = index_in_range(rt_wr.table_sel, rt_wr.index);
        ram_wr_addr[r] = {!active_q, word_of(rt_wr.table_sel, rt_wr.index)};
        ram_wr_data[r] = rt_wr.entry;
      end
    end
  end

  // ASSERTIONS
  a_rd_single :
  assert property (@(posedge clk) disable iff (!rst_n)
    rt_rd.valid |-> !csr_rd_pending_q && !csr_rd_data_q)
  else $error("gr_route_tables: table read while one is outstanding");

  a_rd_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    rt_rd.valid |-> ##[1:CSR_RD_LAT] rt_rd_rsp.valid)
  else $error("gr_route_tables: table read not answered in time");

  a_rd_port_single_user :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({lookup_valid, csr_rd, copy_rd}))
  else $error("gr_route_tables: two users on the table read port");

  a_wr_port_single_user :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {init_active_q, copy_wr_q, rt_wr.valid}
  ))
  else $error("gr_route_tables: two users on the table write port");

  a_copy_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) copy_active_q |-> init_done)
  else $error("gr_route_tables: copy during the initialization walk");

  a_lookup_active_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    lookup_valid |-> (lookup_bank == (swap ? !active_q : active_q)))
  else $error("gr_route_tables: lookup outside the bank a swap leaves active");

  a_draw_active_bank :
  assert property (@(posedge clk) disable iff (!rst_n) draw_rd_en |-> (draw_bank == active_q))
  else $error("gr_route_tables: draw read outside the active bank");

  a_rd_known :
  assert property (@(posedge clk) disable iff (!rst_n) rt_rd_rsp.valid |-> !$isunknown(
      rt_rd_rsp.entry
  ))
  else $error("gr_route_tables: unknown table read data");

endmodule
