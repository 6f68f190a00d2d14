// Per-port, per-class 64-bit counters and the port disable sequence.
module gr_stats #(
    parameter gr_pkg::gr_cfg_t CFG = gr_pkg::GR_CFG_FULL,
    parameter type st_upd_t = logic,
    parameter type reg_req_t = logic,
    parameter type reg_rsp_t = logic,
    parameter type fl_cmd_t = logic,
    localparam int unsigned P = CFG.ports
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic     [P-1:0] port_en,
    output logic     [P-1:0] port_active,
    output fl_cmd_t          fl_cmd,
    input  logic             fl_busy,
    input  st_upd_t  [P-1:0] in_upd,
    input  st_upd_t  [P-1:0] out_upd,
    /* verilator lint_off UNUSEDSIGNAL */
    input  reg_req_t         reg_req,
    /* verilator lint_on UNUSEDSIGNAL */
    output reg_rsp_t         reg_rsp,
    output logic     [P-1:0] disable_busy,
    output logic     [P-1:0] disable_flushed,
    output logic             disable_done,
    output logic             init_done
);

  localparam int unsigned CLASSES = CFG.classes;
  localparam int unsigned PORT_W = gr_pkg::gr_port_w(CFG);
  localparam int unsigned COUNT_W = 64;
  localparam int unsigned SIDES = 2;  // 0 input slice, 1 output slice
  localparam int unsigned IN_KINDS = 3;
  localparam int unsigned OUT_KINDS = 5;
  localparam int unsigned BANK_DEPTH = CLASSES * OUT_KINDS;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_DEPTH);

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [BANK_ADDR_W-1:0] bank_addr_t;

  // Counter kind to side and word of the port's bank
  function automatic logic side_of(gr_pkg::gr_stat_e kind);
    return !(kind inside {gr_pkg::GR_STAT_RX_PKTS, gr_pkg::GR_STAT_RX_BYTES,
                          gr_pkg::GR_STAT_RX_DROPS});
  endfunction

  function automatic bank_addr_t bank_addr(gr_pkg::gr_stat_e kind, int unsigned cls);
    int unsigned local_kind;
    case (kind)
      gr_pkg::GR_STAT_RX_PKTS, gr_pkg::GR_STAT_TX_PKTS:   local_kind = 0;
      gr_pkg::GR_STAT_RX_BYTES, gr_pkg::GR_STAT_TX_BYTES: local_kind = 1;
      gr_pkg::GR_STAT_RX_DROPS, gr_pkg::GR_STAT_TX_DROPS: local_kind = 2;
      gr_pkg::GR_STAT_ECN:                                local_kind = 3;
      default:                                            local_kind = 4;
    endcase
    return bank_addr_t'(cls * (side_of(kind) ? OUT_KINDS : IN_KINDS) + local_kind);
  endfunction

  // REGISTER REQUEST
  // Only the low word reads the RAM. It waits for a cycle in which the bank
  // has no update, which every slice leaves once per flush round.
  logic                    request_q;
  logic                    request_error_q;
  logic                    request_high_q;
  logic       [PORT_W-1:0] request_port_q;
  logic                    request_side_q;
  bank_addr_t              request_addr_q;
  logic                    request_issue;
  logic       [       3:0] offset_kind;
  logic       [       1:0] offset_cls;
  logic       [       5:0] offset_port;
  logic                    offset_mapped;
  logic                    init_done_q;

  // The window starts at 0x8000, so bit 15 selects it and the bits below
  // give the port, class, kind and word.
  assign offset_kind = reg_req.addr[6:3];
  assign offset_cls = reg_req.addr[8:7];
  assign offset_port = reg_req.addr[14:9];
  assign offset_mapped = reg_req.addr[15] && !reg_req.write && !offset_kind[3]
      && (32'(offset_cls) < CLASSES) && (32'(offset_port) < P);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_q       <= 1'b0;
      request_error_q <= 1'b0;
      request_high_q  <= 1'b0;
      request_port_q  <= '0;
      request_side_q  <= 1'b0;
      request_addr_q  <= '0;
    end else if (reg_req.valid) begin
      request_q       <= 1'b1;
      request_error_q <= !offset_mapped;
      request_high_q  <= reg_req.addr[2];
      request_port_q  <= PORT_W'(offset_port);
      request_side_q  <= side_of(gr_pkg::gr_stat_e'(offset_kind));
      request_addr_q  <= bank_addr(gr_pkg::gr_stat_e'(offset_kind), 32'(offset_cls));
    end else if (request_issue || (request_q && (request_error_q || request_high_q))) begin
      request_q <= 1'b0;
    end
  end

  // COUNTER BANKS
  // The wrapper returns the word being written to a read of the same
  // address, which covers back-to-back updates of one counter.
  logic   [P-1:0][SIDES-1:0] bank_init_done;
  count_t [P-1:0][SIDES-1:0] bank_rdata;
  logic   [P-1:0][SIDES-1:0] bank_busy;

  for (genvar p = 0; p < P; p++) begin : g_port
    for (genvar s = 0; s < SIDES; s++) begin : g_side
      localparam int unsigned DEPTH = CLASSES * ((s == 0) ? IN_KINDS : OUT_KINDS);
      localparam int unsigned ADDR_W = $clog2(DEPTH);

      st_upd_t                             upd;
      logic                                read_here;
      logic                                rd_en;
      logic    [               ADDR_W-1:0] rd_addr;
      logic                                stage1_valid_q;
      logic    [               ADDR_W-1:0] stage1_addr_q;
      logic    [gr_pkg::GR_STAT_ACC_W-1:0] stage1_value_q;
      logic                                stage2_valid_q;
      logic    [               ADDR_W-1:0] stage2_addr_q;
      logic    [                     32:0] stage2_low_q;
      logic    [                     31:0] stage2_high_q;
      count_t                              sum;
      /* verilator lint_off UNUSEDSIGNAL */
      logic    [                      1:0] rd_err;
      logic    [                      1:0] scrub_err;
      logic                                scrub_hold;
      /* verilator lint_on UNUSEDSIGNAL */

      assign upd = (s == 0) ? in_upd[p] : out_upd[p];
      assign bank_busy[p][s] = upd.valid;
      assign read_here      = request_issue && (request_port_q == PORT_W'(p))
          && (request_side_q == 1'(s));
      assign rd_en = upd.valid || read_here;
      assign rd_addr = ADDR_W'(upd.valid ? bank_addr(upd.kind, 32'(upd.cls)) : request_addr_q);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          stage1_valid_q <= 1'b0;
          stage1_addr_q  <= '0;
          stage1_value_q <= '0;
        end else begin
          stage1_valid_q <= upd.valid && bank_init_done[p][s];
          stage1_addr_q  <= rd_addr;
          stage1_value_q <= upd.value;
        end
      end

      // The add is split at bit 32 over two stages, so no 64-bit carry chain
      // sits between the RAM output and its input. A counter is flushed once
      // per round, so no update meets its own write-back.
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          stage2_valid_q <= 1'b0;
          stage2_addr_q  <= '0;
        end else begin
          stage2_valid_q <= stage1_valid_q;
          stage2_addr_q  <= stage1_addr_q;
        end
      end

      always_ff @(posedge clk) begin
        if (stage1_valid_q) begin
          stage2_low_q  <= {1'b0, bank_rdata[p][s][31:0]} + 33'(stage1_value_q);
          stage2_high_q <= bank_rdata[p][s][63:32];
        end
      end

      assign sum = {stage2_high_q + 32'(stage2_low_q[32]), stage2_low_q[31:0]};

      // Statistics are not among the protected memories, so the words carry
      // no check bits.
      gr_ram_1r1w #(
          .DEPTH(DEPTH),
          .WIDTH(COUNT_W),
          .ECC  (1'b0),
          .INIT (1'b1)
      ) u_count_ram (
          .clk           (clk),
          .rst_n         (rst_n),
          .wr_en         (stage2_valid_q),
          .wr_addr       (stage2_addr_q),
          .wr_data       (sum),
          .rd_en         (rd_en),
          .rd_addr       (rd_addr),
          .rd_data       (bank_rdata[p][s]),
          .rd_err        (rd_err),
          .scrub_en      (1'b0),
          .scrub_interval('0),
          .scrub_err     (scrub_err),
          .scrub_hold    (scrub_hold),
          .init_done     (bank_init_done[p][s])
      );
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= &bank_init_done;
    end
  end

  assign init_done = init_done_q;

  // REGISTER RESPONSE
  // A low-word read latches the high word of the same RAM word, so a
  // low-then-high pair never tears.
  logic                read_q;
  logic   [PORT_W-1:0] read_port_q;
  logic                read_side_q;
  logic   [      31:0] high_q;
  count_t              read_word;

  assign request_issue = request_q && !request_error_q && !request_high_q && init_done_q
      && !bank_busy[request_port_q][request_side_q];
  assign read_word = bank_rdata[read_port_q][read_side_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q      <= 1'b0;
      read_port_q <= '0;
      read_side_q <= 1'b0;
      high_q      <= '0;
      reg_rsp     <= '0;
    end else begin
      read_q  <= request_issue;
      reg_rsp <= '0;
      if (request_issue) begin
        read_port_q <= request_port_q;
        read_side_q <= request_side_q;
      end
      if (read_q) begin
        reg_rsp.valid <= 1'b1;
        reg_rsp.rdata <= read_word[31:0];
        high_q        <= read_word[63:32];
      end else if (request_q && request_error_q) begin
        reg_rsp.valid <= 1'b1;
        reg_rsp.err   <= 1'b1;
      end else if (request_q && request_high_q) begin
        reg_rsp.valid <= 1'b1;
        reg_rsp.rdata <= high_q;
      end
    end
  end

  // DISABLE SEQUENCE
  // Every unit raises its busy within two cycles of fl_cmd and gr_core adds a
  // register, so fl_busy is first looked at four cycles after the command.
  localparam int unsigned RISE_CYCLES = 4;
  localparam int unsigned WAIT_W = $clog2(gr_pkg::GR_DRAIN_CYCLES + RISE_CYCLES + 1);

  typedef enum logic [1:0] {
    SEQ_IDLE,
    SEQ_DRAIN,
    SEQ_RISE,
    SEQ_FLUSH
  } seq_state_e;

  seq_state_e              state_q;
  logic       [WAIT_W-1:0] wait_q;
  logic       [PORT_W-1:0] seq_port_q;
  logic       [     P-1:0] active_q;
  logic       [     P-1:0] queued_q;
  logic       [     P-1:0] busy_q;
  logic       [     P-1:0] flushed_q;
  logic       [     P-1:0] start;
  logic       [PORT_W-1:0] next_port;
  logic                    next_valid;

  assign start = active_q & ~port_en;

  // Lowest queued port first
  always_comb begin
    next_port  = '0;
    next_valid = 1'b0;
    for (int p = P - 1; p >= 0; p--) begin
      if (queued_q[p]) begin
        next_port  = PORT_W'(p);
        next_valid = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= SEQ_IDLE;
      wait_q       <= '0;
      seq_port_q   <= '0;
      active_q     <= '0;
      queued_q     <= '0;
      busy_q       <= '0;
      flushed_q    <= '0;
      fl_cmd       <= '0;
      disable_done <= 1'b0;
    end else begin
      fl_cmd       <= '0;
      disable_done <= 1'b0;
      active_q     <= port_en & ~busy_q & ~start;
      busy_q       <= busy_q | start;
      queued_q     <= queued_q | start;
      flushed_q    <= (flushed_q & ~(port_en & ~busy_q)) & ~start;

      case (state_q)
        SEQ_IDLE: begin
          if (next_valid) begin
            state_q             <= SEQ_DRAIN;
            seq_port_q          <= next_port;
            wait_q              <= WAIT_W'(gr_pkg::GR_DRAIN_CYCLES - 1);
            queued_q[next_port] <= 1'b0;
          end
        end
        SEQ_DRAIN: begin
          if (wait_q == '0) begin
            state_q      <= SEQ_RISE;
            wait_q       <= WAIT_W'(RISE_CYCLES - 1);
            fl_cmd.valid <= 1'b1;
            fl_cmd.port  <= seq_port_q;
          end else begin
            wait_q <= wait_q - 1'b1;
          end
        end
        SEQ_RISE: begin
          if (wait_q == '0) begin
            state_q <= SEQ_FLUSH;
          end else begin
            wait_q <= wait_q - 1'b1;
          end
        end
        default: begin
          if (!fl_busy) begin
            state_q               <= SEQ_IDLE;
            busy_q[seq_port_q]    <= 1'b0;
            flushed_q[seq_port_q] <= 1'b1;
            disable_done          <= 1'b1;
          end
        end
      endcase
    end
  end

  assign port_active     = active_q;
  assign disable_busy    = busy_q;
  assign disable_flushed = flushed_q;

  // ASSERTIONS
  a_request_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) reg_req.valid |-> !request_q)
  else $error("gr_stats: request while one is outstanding");

  a_rsp_once :
  assert property (@(posedge clk) disable iff (!rst_n) reg_rsp.valid |=> !reg_rsp.valid)
  else $error("gr_stats: response longer than one cycle");

  for (genvar p = 0; p < P; p++) begin : g_port_check
    for (genvar s = 0; s < SIDES; s++) begin : g_side_check
      a_no_update_hazard :
      assert property (@(posedge clk) disable iff (!rst_n)
        g_port[p].g_side[s].upd.valid |->
          !(g_port[p].g_side[s].stage1_valid_q
            && (g_port[p].g_side[s].stage1_addr_q == g_port[p].g_side[s].rd_addr))
          && !(g_port[p].g_side[s].stage2_valid_q
            && (g_port[p].g_side[s].stage2_addr_q == g_port[p].g_side[s].rd_addr)))
      else $error("gr_stats: counter updated again before its write-back");
    end
  end

  a_fl_cmd_once :
  assert property (@(posedge clk) disable iff (!rst_n) fl_cmd.valid |=> !fl_cmd.valid)
  else $error("gr_stats: flush command longer than one cycle");

  a_masked_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (active_q & busy_q) == '0)
  else $error("gr_stats: port active during its disable sequence");

  a_one_sequence :
  assert property (@(posedge clk) disable iff (!rst_n) (state_q != SEQ_IDLE) |-> busy_q[seq_port_q])
  else $error("gr_stats: sequence runs for a port that is not busy");

endmodule
