// Configuration and shadowed registers of the register file, and the swap.
module gr_csr_regs #(
    parameter gr_pkg::gr_cfg_t CFG = gr_pkg::GR_CFG_FULL,
    parameter type csr_cfg_t = logic,
    parameter type csr_shadow_t = logic,
    localparam int unsigned P = CFG.ports,
    localparam int unsigned CLASS_W = gr_pkg::gr_clog2(CFG.classes),
    localparam int unsigned PORT_W = gr_pkg::gr_port_w(CFG)
) (
    input  logic                           clk,
    // The assertions' disable iff reads rst_n, which lint counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                           rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                           swap_request,     // SWAP written with 1
    input  logic                           rt_swap_busy,
    input  logic                           ctrl_write,       // one enable per register
    input  logic                           identity_write,
    input  logic                           strict_write,
    input  logic                           release_write,
    input  logic                           scrub_write,
    input  logic                           threshold_write,
    input  logic                           ecn_write,
    input  logic                           port_write,
    input  logic                           profile_write,
    input  logic                           quantum_write,
    input  logic                           count_write,
    input  logic        [CLASS_W-1:0]      write_class,
    input  logic        [ PORT_W-1:0]      write_port,
    /* verilator lint_off UNUSEDSIGNAL */
    // Reserved register bits are dropped.
    input  logic        [       31:0]      write_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output csr_cfg_t                       cfg,
    output logic        [        1:0]      iterations,       // as written, 0 kept
    output logic        [      P-1:0][1:0] pace,             // as written, 3 kept
    output logic                           rt_swap,
    output logic                           swap_busy,
    output logic                           active_bank,
    output csr_shadow_t [        1:0]      shadow,
    output csr_shadow_t                    shadow_incoming,  // the bank the next swap makes active
    output csr_shadow_t                    profile
);

  import gr_pkg::*;

  // SIZES
  localparam int unsigned CLASSES = CFG.classes;
  localparam int unsigned SWAP_GUARD = 2;  // cycles after rt_swap before rt_swap_busy is trusted
  localparam int unsigned GUARD_W = $clog2(SWAP_GUARD + 1);

  // RESET VALUES
  localparam logic [GR_IDLE_W-1:0] RELEASE_IDLE_RESET = 16'h1000;
  localparam logic [GR_CRD_COUNT_W-1:0] RELEASE_KEEP_RESET = 5'd16;
  localparam logic [GR_SCRUB_W-1:0] SCRUB_INTERVAL_RESET = 16'h0100;
  localparam logic [GR_SCHED_QUANTUM_W-1:0] SCHED_QUANTUM_RESET = 8'h10;
  localparam logic [GR_EGRESS_QUANTUM_W-1:0] EGRESS_QUANTUM_RESET = 16'h0800;
  localparam logic [GR_UGAL_COUNT_W-1:0] UGAL_COUNT_RESET = 9'd1;

  // CONFIGURATION REGISTERS
  csr_cfg_t              cfg_q;
  logic     [  1:0]      iterations_q;
  logic     [P-1:0][1:0] pace_q;

  // Pacing codes 2 and 3 both select 25 Gb/s; the register keeps the code as written.
  function automatic gr_pace_e pace_of(logic [1:0] code);
    return (code == 2'd3) ? GR_PACE_25G : gr_pace_e'(code);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q                <= '0;
      cfg_q.iterations     <= 2'd1;
      cfg_q.class_strict   <= CLASSES'(1);
      cfg_q.release_idle   <= RELEASE_IDLE_RESET;
      cfg_q.release_keep   <= RELEASE_KEEP_RESET;
      cfg_q.scrub_enable   <= 1'b1;
      cfg_q.scrub_interval <= SCRUB_INTERVAL_RESET;
      for (int cls = 0; cls < CLASSES; cls++) begin
        cfg_q.ibuf_alpha[cls]    <= GR_ALPHA_ONE;
        cfg_q.obuf_alpha[cls]    <= GR_ALPHA_ONE;
        cfg_q.ecn_threshold[cls] <= '1;
      end
      iterations_q <= 2'd1;
      pace_q       <= '0;
    end else if (ctrl_write) begin
      iterations_q     <= write_data[1:0];
      cfg_q.iterations <= (write_data[1:0] == 2'd0) ? 2'd1 : write_data[1:0];
    end else if (identity_write) begin
      cfg_q.own_group  <= write_data[7:0];
      cfg_q.own_switch <= write_data[13:8];
    end else if (strict_write) begin
      cfg_q.class_strict <= write_data[CLASSES-1:0];
    end else if (release_write) begin
      cfg_q.release_idle <= write_data[15:0];
      cfg_q.release_keep <= write_data[20:16];
    end else if (scrub_write) begin
      cfg_q.scrub_enable   <= write_data[0];
      cfg_q.scrub_interval <= write_data[31:16];
    end else if (threshold_write) begin
      cfg_q.ibuf_alpha[write_class] <= write_data[2:0];
      cfg_q.obuf_alpha[write_class] <= write_data[10:8];
    end else if (ecn_write) begin
      cfg_q.ecn_threshold[write_class] <= write_data[GR_ECN_W-1:0];
    end else if (port_write) begin
      cfg_q.port_en[write_port]   <= write_data[0];
      cfg_q.port_type[write_port] <= write_data[2:1];
      cfg_q.port_pace[write_port] <= pace_of(write_data[5:4]);
      pace_q[write_port]          <= write_data[5:4];
    end
  end

  assign cfg        = cfg_q;
  assign iterations = iterations_q;
  assign pace       = pace_q;

  // SLOT PHASE
  logic slot_phase_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_phase_q <= 1'b0;
    end else begin
      slot_phase_q <= ~slot_phase_q;
    end
  end

  // SWAP
  // The pulse is registered from the second cycle of a slot, so it lands on the first
  // cycle of the next one. Banks flip at the end of the pulse cycle, as in the route units.
  logic               swap_pending_q;
  logic               rt_swap_q;
  logic               swap_next;
  logic [GUARD_W-1:0] swap_guard_q;
  logic               active_bank_q;

  assign swap_next = (swap_pending_q || swap_request) && slot_phase_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swap_pending_q <= 1'b0;
      rt_swap_q      <= 1'b0;
      swap_guard_q   <= '0;
      active_bank_q  <= 1'b0;
    end else begin
      rt_swap_q <= (swap_pending_q || swap_request) && slot_phase_q;
      if (slot_phase_q) begin
        swap_pending_q <= 1'b0;
      end else if (swap_request) begin
        swap_pending_q <= 1'b1;
      end
      if (rt_swap_q) begin
        swap_guard_q  <= GUARD_W'(SWAP_GUARD);
        active_bank_q <= !active_bank_q;
      end else if (swap_guard_q != '0) begin
        swap_guard_q <= swap_guard_q - 1'b1;
      end
    end
  end

  assign rt_swap     = rt_swap_q;
  assign active_bank = active_bank_q;
  assign swap_busy   = swap_pending_q || rt_swap_q || (swap_guard_q != '0) || rt_swap_busy;

  // SHADOWED REGISTERS
  // Writes reach the shadow bank. At the end of the pulse cycle the old active bank takes a
  // copy of the new one, so software edits a copy of the profiles in force.
  csr_shadow_t [1:0] shadow_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int bank = 0; bank < 2; bank++) begin
        shadow_q[bank]            <= '0;
        shadow_q[bank].ugal_count <= UGAL_COUNT_RESET;
        for (int cls = 0; cls < CLASSES; cls++) begin
          shadow_q[bank].sched_quantum[cls]  <= SCHED_QUANTUM_RESET;
          shadow_q[bank].egress_quantum[cls] <= EGRESS_QUANTUM_RESET;
        end
      end
    end else if (rt_swap_q) begin
      shadow_q[active_bank_q] <= shadow_q[!active_bank_q];
    end else if (profile_write) begin
      shadow_q[!active_bank_q].class_profile[write_class] <= gr_class_profile_t'(write_data[2:0]);
      shadow_q[!active_bank_q].ugal_bias[write_class]     <= write_data[7:4];
    end else if (quantum_write) begin
      shadow_q[!active_bank_q].sched_quantum[write_class]  <= write_data[7:0];
      shadow_q[!active_bank_q].egress_quantum[write_class] <= write_data[31:16];
    end else if (count_write) begin
      shadow_q[!active_bank_q].ugal_count <= write_data[GR_UGAL_COUNT_W-1:0];
    end
  end

  assign shadow          = shadow_q;
  assign shadow_incoming = shadow_q[!active_bank_q];

  // ACTIVE PROFILE
  // Loaded at the edge that starts the pulse cycle, so the scheduler and the egresses see the
  // new bank in the same cycle as a route request that latches it.
  csr_shadow_t profile_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      profile_q            <= '0;
      profile_q.ugal_count <= UGAL_COUNT_RESET;
      for (int cls = 0; cls < CLASSES; cls++) begin
        profile_q.sched_quantum[cls]  <= SCHED_QUANTUM_RESET;
        profile_q.egress_quantum[cls] <= EGRESS_QUANTUM_RESET;
      end
    end else if (swap_next) begin
      profile_q <= shadow_incoming;
    end
  end

  assign profile = profile_q;

  // ASSERTIONS
  a_swap_slot :
  assert property (@(posedge clk) disable iff (!rst_n) rt_swap |-> !slot_phase_q)
  else $error("gr_csr_regs: swap pulse outside the first cycle of a slot");

  a_swap_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rt_swap |=> !rt_swap)
  else $error("gr_csr_regs: swap longer than one cycle");

  a_shadow_quiet_at_swap :
  assert property (@(posedge clk) disable iff (!rst_n) rt_swap |-> $stable(shadow_incoming))
  else $error("gr_csr_regs: shadow bank written in the cycle before a swap");

  a_write_single :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {
        ctrl_write,
        identity_write,
        strict_write,
        release_write,
        scrub_write,
        threshold_write,
        ecn_write,
        port_write,
        profile_write,
        quantum_write,
        count_write
      }
  ))
  else $error("gr_csr_regs: more than one register written in a cycle");

endmodule
