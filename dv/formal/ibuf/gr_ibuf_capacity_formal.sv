// Proof harness of the input buffer capacity at the FORMAL build, with the rest of the buffer and the sender as models.
`include "gr_typedef.svh"

module gr_ibuf_capacity_formal (
    input  logic          clk,
    input  logic [1023:0] free,       // a free value in every cycle
    output logic          started,
    output logic          rules_met,
    output logic [  14:0] holds,
    output logic [   6:0] rules
);

  localparam gr_pkg::gr_cfg_t CFG = gr_pkg::GR_CFG_FORMAL;
  localparam int unsigned VCS = gr_pkg::gr_vcs(CFG);
  localparam int unsigned COUNT_W = gr_pkg::gr_ibuf_count_w(CFG);
  localparam int unsigned VC_W = gr_pkg::GR_VC_W;
  localparam int unsigned WIDE = COUNT_W + 3;
  localparam logic [COUNT_W-1:0] RESERVE = COUNT_W'(CFG.vc_reserve);

  `GR_TYPEDEF_ALL(CFG)

  // RESET AND SLOT PHASE
  logic started_q = 1'b0;
  logic rst_n;
  logic slot_phase_q;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_phase_q <= 1'b0;
    end else begin
      slot_phase_q <= !slot_phase_q;
    end
  end

  // FREE INPUTS
  csr_cfg_t               cfg;
  logic                   crd_enable;
  crd_t                   crd_release;
  logic                   take_valid;
  logic     [   VC_W-1:0] take_vc;
  logic                   release_valid;
  logic     [   VC_W-1:0] release_vc;
  logic                   recycle_valid;
  logic     [   VC_W-1:0] recycle_vc;
  logic                   fence_valid;
  logic     [   VC_W-1:0] fence_vc;
  logic     [COUNT_W-1:0] fence_cells;
  logic                   lost_free;
  logic                   restore;

  localparam int unsigned FREE_W = $bits(
      csr_cfg_t
  ) + 1 + $bits(
      crd_t
  ) + 4 * (1 + VC_W) + COUNT_W + 2;

  assign {cfg, crd_enable, crd_release, take_valid, take_vc, release_valid, release_vc,
          recycle_valid, recycle_vc, fence_valid, fence_vc, fence_cells, lost_free,
          restore} = free[FREE_W-1:0];

  // DESIGN
  crd_t               crd_grant;
  logic [COUNT_W-1:0] free_count;
  logic [COUNT_W-1:0] debt_count;
  logic [COUNT_W-1:0] credit_count;
  logic [COUNT_W-1:0] occupied_count;

  gr_ibuf_credit #(
      .CFG      (CFG),
      .crd_t    (crd_t),
      .csr_cfg_t(csr_cfg_t)
  ) u_credit (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot_start    (!slot_phase_q),
      .cfg           (cfg),
      .crd_enable    (crd_enable),
      .crd_grant     (crd_grant),
      .crd_release   (crd_release),
      .take_valid    (take_valid),
      .take_vc       (take_vc),
      .release_valid (release_valid),
      .release_vc    (release_vc),
      .recycle_valid (recycle_valid),
      .recycle_vc    (recycle_vc),
      .fence_valid   (fence_valid),
      .fence_vc      (fence_vc),
      .fence_cells   (fence_cells),
      .lost_free     (lost_free),
      .restore       (restore),
      .free_count    (free_count),
      .debt_count    (debt_count),
      .credit_count  (credit_count),
      .occupied_count(occupied_count)
  );

  // CHECKER
  logic [ VCS-1:0][WIDE-1:0] upstream;
  logic [ VCS-1:0][WIDE-1:0] held;
  logic [WIDE-1:0]           out_of_use;
  logic [WIDE-1:0]           unpaid;
  logic [     7:0]           check_holds;

  gr_ibuf_capacity_check #(
      .CFG  (CFG),
      .crd_t(crd_t)
  ) u_check (
      .clk           (clk),
      .rst_n         (rst_n),
      .crd_enable    (crd_enable),
      .crd_grant     (crd_grant),
      .crd_release   (crd_release),
      .take_valid    (take_valid),
      .take_vc       (take_vc),
      .release_valid (release_valid),
      .release_vc    (release_vc),
      .recycle_valid (recycle_valid),
      .recycle_vc    (recycle_vc),
      .fence_valid   (fence_valid),
      .fence_vc      (fence_vc),
      .fence_cells   (fence_cells),
      .lost_free     (lost_free),
      .restore       (restore),
      .free_count    (free_count),
      .debt_count    (debt_count),
      .credit_count  (credit_count),
      .occupied_count(occupied_count),
      .upstream      (upstream),
      .held          (held),
      .out_of_use    (out_of_use),
      .unpaid        (unpaid),
      .rules_met     (rules_met),
      .holds         (check_holds)
  );

  // HELPERS
  // Invariants of the unit that the induction needs: its redundant counts agree with the
  // counts they are kept beside.
  logic [COUNT_W-1:0] credit_sum;
  logic [COUNT_W-1:0] owed_sum;
  logic [COUNT_W-1:0] occupied_sum;
  logic               copies_agree;

  always_comb begin
    credit_sum   = '0;
    owed_sum     = '0;
    occupied_sum = '0;
    copies_agree = 1'b1;
    for (int vc = 0; vc < VCS; vc++) begin
      credit_sum = credit_sum + u_credit.outstanding_q[vc] + u_credit.owed_q[vc];
      owed_sum = owed_sum + u_credit.owed_q[vc];
      occupied_sum = occupied_sum + u_credit.occupied_q[vc];
      copies_agree = copies_agree && (u_credit.over_q[vc] == u_credit.used_q[vc] - RESERVE) &&
          (u_credit.used_q[vc] == u_credit.occupied_q[vc] + u_credit.outstanding_q[vc] +
           u_credit.owed_q[vc]);
    end
  end

  logic totals_agree;
  logic shadows_agree;
  logic sum_agrees;

  assign totals_agree = (credit_sum == u_credit.credit_q) &&
      (owed_sum == u_credit.owed_total_q) && (occupied_sum == u_credit.occupied_total_q);

  // The module's counts against the shadows of the checker, at the width of the counts
  always_comb begin
    shadows_agree = (u_credit.out_of_use_q == COUNT_W'(out_of_use)) &&
        (u_credit.enable_seen_q == u_check.enable_seen_q) &&
        (u_credit.enable_seen_q || ((u_credit.credit_q == '0) && (u_credit.owed_total_q == '0)));
    for (int vc = 0; vc < VCS; vc++) begin
      shadows_agree = shadows_agree && (u_credit.occupied_q[vc] == COUNT_W'(held[vc])) &&
          (u_credit.enable_seen_q || ((u_credit.outstanding_q[vc] == '0) &&
                                      (u_credit.owed_q[vc] == '0) && (upstream[vc] == '0))) &&
          (!crd_enable || !u_credit.enable_seen_q ||
           (u_credit.outstanding_q[vc] == COUNT_W'(upstream[vc])));
    end
  end

  // A picked grant is one that crd_grant can carry
  logic pick_in_range;

  assign pick_in_range = (u_credit.pick_count_q <= COUNT_W'(gr_pkg::GR_CRD_MAX)) &&
      (!u_credit.pick_valid_q || (u_credit.pick_count_q != '0));

  // The signed free count and the debt it holds
  logic [COUNT_W:0] free_signed;
  logic             debt_within;

  assign free_signed = u_credit.free_q;
  assign sum_agrees = COUNT_W'(free_signed) + u_credit.occupied_total_q + u_credit.credit_q +
      u_credit.out_of_use_q == COUNT_W'(CFG.ibuf_cells);
  assign debt_within = !free_signed[COUNT_W] ||
      ((COUNT_W + 1)'(0) - free_signed <= (COUNT_W + 1)'(u_credit.out_of_use_q));

  // The module's counts against the checker's, without the per-VC counts
  logic links_agree;

  always_comb begin
    links_agree = (u_credit.out_of_use_q == COUNT_W'(out_of_use)) &&
        (u_credit.enable_seen_q == u_check.enable_seen_q) &&
        (u_credit.enable_seen_q || ((u_credit.credit_q == '0) && (u_credit.owed_total_q == '0) &&
                                    !u_credit.grant_q.valid)) &&
        (!u_credit.grant_q.valid || ((u_credit.grant_q.count != '0) &&
                                     (u_credit.grant_q.count <= 5'(gr_pkg::GR_CRD_MAX))));
    // A debt voids the pick made in its cycle, so the grant two cycles on
    links_agree = links_agree && !(u_check.debt_seen_q[0] && !slot_phase_q && u_credit.pick_valid_q) &&
        !(u_check.debt_seen_q[1] && u_credit.grant_q.valid);
    for (int vc = 0; vc < VCS; vc++) begin
      links_agree = links_agree && (u_credit.enable_seen_q || (u_check.upstream_q[vc] == '0));
    end
  end

  // The VC ranges alone, implied by the rules, for the proofs that need no more
  logic ranges_ok;

  assign ranges_ok = (!take_valid || (take_vc < VC_W'(VCS))) &&
      (!release_valid || (release_vc < VC_W'(VCS))) &&
      (!recycle_valid || (recycle_vc < VC_W'(VCS))) &&
      !(release_valid && recycle_valid && (release_vc == recycle_vc)) &&
      (!fence_valid || (fence_vc < VC_W'(VCS))) &&
      (!(crd_enable && crd_release.valid) || (crd_release.vc < VC_W'(VCS)));
  assign rules = {
    ranges_ok,
    u_check.lost_ok,
    u_check.restore_ok,
    u_check.give_back_ok,
    u_check.fence_ok,
    u_check.free_ok,
    u_check.take_ok
  };
  assign started = started_q;
  assign holds = {
    links_agree,
    debt_within,
    pick_in_range,
    sum_agrees,
    shadows_agree,
    totals_agree,
    copies_agree,
    check_holds
  };

endmodule
