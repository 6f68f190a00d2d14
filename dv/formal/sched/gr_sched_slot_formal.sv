// Proof harness of the slot form of the scheduling bound, on the whole scheduler.
`include "gr_typedef.svh"

module gr_sched_slot_formal (
    input  logic          clk,
    input  logic [1023:0] free,            // a free value in every cycle
    input  logic [   1:0] watch_in,        // a free constant
    input  logic [   1:0] watch_out,       // a free constant
    input  logic          watch_vc,        // a free constant
    output logic          started,
    output logic          rules_met,
    output logic          units_met,
    output logic          link_units_met,
    output logic          slot_rules_met,  // conditions of the slot form
    output logic          link_holds,
    output logic          slot_holds
);

  localparam gr_pkg::gr_cfg_t CFG = gr_pkg::GR_CFG_FORMAL;
  localparam int unsigned P = CFG.ports;
  localparam int unsigned C = CFG.classes;
  localparam int unsigned K = CFG.vcs_per_class;
  localparam int unsigned PW = gr_pkg::gr_port_w(CFG);
  localparam int unsigned SLOT_W = 8;

  // WHOLE SCHEDULER
  logic [3:0] holds;

  gr_sched_total_formal u_total (
      .clk           (clk),
      .free          (free),
      .started       (started),
      .rules_met     (rules_met),
      .units_met     (units_met),
      .holds         (holds),
      .helpers_met   (),
      .quiet_met     (),
      .sum_met       (),
      .booked_met    (),
      .pending_met   (),
      .link_units_met(link_units_met),
      .link_holds    (link_holds)
  );

  logic rst_n;

  assign rst_n = started;

  // BOUND
  // Every quantum 1 and one iteration, with no strict class, give S_c = 1 and
  // N = K * P * 2, so W = 2 * P * N + I + 2 slots.
  localparam int unsigned N = K * P * 2;
  localparam int unsigned W = 2 * P * N + 1 + 2;

  // CONDITIONS
  // The configuration holds these values, the VOQ holds a cell with room for 2 * I + 1
  // largest packets on its VC, and no request appears at the output that was not there
  // in the slot before, as at a saturated output.
  logic                   waiting;
  logic [P-1:0][C-1:0]    requests;
  logic [P-1:0][C-1:0]    requests_q;
  logic                   dequeued;

  always_comb begin
    requests = '0;
    for (int out = 0; out < P; out++) begin
      if (PW'(out) == watch_out) begin
        requests = u_total.u_base.u_sched.col_req[out];
      end
    end
    waiting = (u_total.u_base.u_check.packets_q[watch_in][watch_out][watch_vc] != '0) &&
        u_total.room_spec[watch_out][watch_vc];
    dequeued = u_total.u_base.deq[watch_in].valid &&
        (u_total.u_base.deq[watch_in].port == watch_out) &&
        (u_total.u_base.deq[watch_in].vc == 4'(watch_vc));
  end

  logic [SLOT_W-1:0] slots_q;
  logic              counting_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slots_q    <= '0;
      counting_q <= 1'b0;
      requests_q <= '0;
    end else begin
      requests_q <= requests;
      if (dequeued || !waiting) begin
        slots_q    <= '0;
        counting_q <= 1'b0;
      end else begin
        counting_q <= 1'b1;
        if (u_total.u_base.u_sched.accept_phase && (slots_q != '1)) begin
          slots_q <= slots_q + 1'b1;
        end
      end
    end
  end

  assign slot_rules_met = (u_total.u_base.cfg.class_strict == '0) &&
      (u_total.u_base.cfg.iterations == 2'd1) &&
      (u_total.u_base.profile.sched_quantum == {C{gr_pkg::GR_SCHED_QUANTUM_W'(1)}}) &&
      (!counting_q || ((requests & ~requests_q) == '0));

  assign slot_holds = int'(slots_q) <= W;

endmodule
