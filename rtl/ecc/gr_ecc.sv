// Error collection of the buffer memories: counters and interrupt causes.
module gr_ecc #(
    parameter gr_pkg::gr_cfg_t CFG = gr_pkg::GR_CFG_FULL,
    parameter type ecc_evt_t = logic,
    parameter type reg_req_t = logic,
    parameter type reg_rsp_t = logic,
    localparam int unsigned P = CFG.ports
) (
    input  logic             clk,
    input  logic             rst_n,
    input  ecc_evt_t [P-1:0] ib_ecc,
    input  ecc_evt_t [P-1:0] ob_ecc,
    /* verilator lint_off UNUSEDSIGNAL */
    input  reg_req_t         reg_req,
    /* verilator lint_on UNUSEDSIGNAL */
    output reg_rsp_t         reg_rsp,
    output logic             irq_corr,
    output logic             irq_uncorr
);

  localparam int unsigned KINDS = 8;
  localparam int unsigned COUNT_W = 32;
  localparam int unsigned PORT_W = (P <= 1) ? 1 : $clog2(P);
  localparam int unsigned KIND_W = $clog2(KINDS);

  // A port's pending counts are folded into the RAM at least every 2P cycles,
  // because register requests are at least three cycles apart.
  localparam int unsigned PEND_W = $clog2(2 * P + 1);

  localparam logic [15:0] WINDOW_BASE = 16'h2000;

  typedef logic [KINDS-1:0][COUNT_W-1:0] count_word_t;
  typedef logic [KINDS-1:0][PEND_W-1:0] pend_word_t;

  // EVENTS
  // Kinds in ECC_COUNT order
  logic [P-1:0][KINDS-1:0] events;

  always_comb begin
    for (int unsigned p = 0; p < P; p++) begin
      events[p] = {
        ob_ecc[p].uncorr[gr_pkg::GR_MEM_PTR],
        ob_ecc[p].corr[gr_pkg::GR_MEM_PTR],
        ob_ecc[p].uncorr[gr_pkg::GR_MEM_CELL],
        ob_ecc[p].corr[gr_pkg::GR_MEM_CELL],
        ib_ecc[p].uncorr[gr_pkg::GR_MEM_PTR],
        ib_ecc[p].corr[gr_pkg::GR_MEM_PTR],
        ib_ecc[p].uncorr[gr_pkg::GR_MEM_CELL],
        ib_ecc[p].corr[gr_pkg::GR_MEM_CELL]
      };
    end
  end

  // INTERRUPT CAUSES
  logic any_corr;
  logic any_uncorr;

  always_comb begin
    any_corr   = 1'b0;
    any_uncorr = 1'b0;
    for (int unsigned p = 0; p < P; p++) begin
      for (int unsigned k = 0; k < KINDS; k += 2) begin
        any_corr   = any_corr || events[p][k];
        any_uncorr = any_uncorr || events[p][k+1];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_corr   <= 1'b0;
      irq_uncorr <= 1'b0;
    end else begin
      irq_corr   <= any_corr;
      irq_uncorr <= any_uncorr;
    end
  end

  // REQUEST DECODE
  logic              request_q;
  logic              request_write_q;
  logic              request_mapped_q;
  logic [PORT_W-1:0] request_port_q;
  logic [KIND_W-1:0] request_kind_q;
  logic [      15:0] offset;
  logic              ram_init_done;
  logic              request_take;

  assign offset = reg_req.addr - WINDOW_BASE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_q        <= 1'b0;
      request_write_q  <= 1'b0;
      request_mapped_q <= 1'b0;
      request_port_q   <= '0;
      request_kind_q   <= '0;
    end else if (reg_req.valid) begin
      request_q        <= 1'b1;
      request_write_q  <= reg_req.write;
      request_mapped_q <= (reg_req.addr >= WINDOW_BASE) && (32'(offset) < 32 * P);
      request_port_q   <= PORT_W'(offset >> 5);
      request_kind_q   <= offset[4:2];
    end else if (request_take) begin
      request_q <= 1'b0;
    end
  end

  // COUNTER RAM PIPELINE
  // A mapped request takes the walker's slot for its own port.
  logic                    stage0_valid;
  logic       [PORT_W-1:0] stage0_port;
  logic       [PORT_W-1:0] walk_port_q;

  logic                    stage1_valid_q;
  logic                    stage1_request_q;
  logic                    stage1_write_q;
  logic       [PORT_W-1:0] stage1_port_q;
  logic       [KIND_W-1:0] stage1_kind_q;
  pend_word_t              stage1_pend_q;

  assign request_take = request_q && (ram_init_done || !request_mapped_q);
  assign stage0_valid = ram_init_done;
  assign stage0_port  = (request_q && request_mapped_q) ? request_port_q : walk_port_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_port_q <= '0;
    end else if (ram_init_done && !(request_q && request_mapped_q)) begin
      walk_port_q <= (32'(walk_port_q) == P - 1) ? '0 : walk_port_q + 1'b1;
    end
  end

  // PENDING COUNTS
  // Events of the cycle in which a port's counts are taken stay pending, so
  // a clear and an event in the same cycle leave a count of 1.
  pend_word_t [P-1:0] pend_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q <= '0;
    end else begin
      for (int unsigned p = 0; p < P; p++) begin
        for (int unsigned k = 0; k < KINDS; k++) begin
          if (stage0_valid && (stage0_port == PORT_W'(p))) begin
            pend_q[p][k] <= PEND_W'(events[p][k]);
          end else if (events[p][k] && (pend_q[p][k] != '1)) begin
            pend_q[p][k] <= pend_q[p][k] + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage1_valid_q   <= 1'b0;
      stage1_request_q <= 1'b0;
      stage1_write_q   <= 1'b0;
      stage1_port_q    <= '0;
      stage1_kind_q    <= '0;
      stage1_pend_q    <= '0;
    end else begin
      stage1_valid_q   <= stage0_valid;
      stage1_request_q <= request_take && request_mapped_q;
      stage1_write_q   <= request_write_q && request_mapped_q;
      stage1_port_q    <= stage0_port;
      stage1_kind_q    <= request_kind_q;
      stage1_pend_q    <= pend_q[stage0_port];
    end
  end

  logic pend_full;

  always_comb begin
    pend_full = 1'b0;
    for (int unsigned p = 0; p < P; p++) begin
      for (int unsigned k = 0; k < KINDS; k++) begin
        pend_full = pend_full || (pend_q[p][k] == '1);
      end
    end
  end

  // Stage 1 sum
  count_word_t ram_rdata;
  count_word_t ram_wdata;
  logic        ram_write;

  always_comb begin
    for (int unsigned k = 0; k < KINDS; k++) begin
      logic [COUNT_W:0] sum;
      sum = {1'b0, ram_rdata[k]} + (COUNT_W + 1)'(stage1_pend_q[k]);
      ram_wdata[k] = sum[COUNT_W] ? '1 : sum[COUNT_W-1:0];
      if (stage1_request_q && stage1_write_q && (stage1_kind_q == KIND_W'(k))) begin
        ram_wdata[k] = '0;
      end
    end
  end

  assign ram_write = stage1_valid_q && ((stage1_pend_q != '0) || (stage1_request_q && stage1_write_q));

  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] ram_err;
  logic [1:0] ram_scrub_err;
  logic       ram_scrub_hold;
  /* verilator lint_on UNUSEDSIGNAL */

  // The adders sit in the loop from the RAM output back to its input, so the
  // counters are stored without check bits to keep the decoder off that path.
  gr_ram_1r1w #(
      .DEPTH(P),
      .WIDTH($bits(count_word_t)),
      .ECC  (1'b0),
      .INIT (1'b1)
  ) u_count_ram (
      .clk           (clk),
      .rst_n         (rst_n),
      .wr_en         (ram_write),
      .wr_addr       (stage1_port_q),
      .wr_data       (ram_wdata),
      .rd_en         (stage0_valid),
      .rd_addr       (stage0_port),
      .rd_data       (ram_rdata),
      .rd_err        (ram_err),
      .scrub_en      (1'b0),
      .scrub_interval('0),
      .scrub_err     (ram_scrub_err),
      .scrub_hold    (ram_scrub_hold),
      .init_done     (ram_init_done)
  );

  // RESPONSE
  // A read returns the RAM word plus the counts still pending, so it sees
  // every event up to the cycle its port was taken.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_rsp <= '0;
    end else begin
      reg_rsp <= '0;
      if (stage1_request_q) begin
        reg_rsp.valid <= 1'b1;
        reg_rsp.rdata <= stage1_write_q ? '0 : ram_wdata[stage1_kind_q];
      end else if (request_take && !request_mapped_q) begin
        reg_rsp.valid <= 1'b1;
        reg_rsp.err   <= 1'b1;
      end
    end
  end

  // ASSERTIONS
  a_request_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) reg_req.valid |-> !request_q)
  else $error("gr_ecc: request while one is outstanding");

  a_pending_room :
  assert property (@(posedge clk) disable iff (!rst_n) !pend_full)
  else $error("gr_ecc: pending count saturated");

  a_rsp_once :
  assert property (@(posedge clk) disable iff (!rst_n) reg_rsp.valid |=> !reg_rsp.valid)
  else $error("gr_ecc: response longer than one cycle");

endmodule
