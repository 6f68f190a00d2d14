// Input buffer credit policy: reserves, the shared pool and per arrival VC occupancy.
module gr_ibuf_credit #(
    parameter gr_pkg::gr_cfg_t CFG = gr_pkg::GR_CFG_FULL,
    parameter type crd_t = logic,
    parameter type csr_cfg_t = logic,
    localparam int unsigned VCS = gr_pkg::gr_vcs(CFG),
    localparam int unsigned VC_IDX_W = gr_pkg::gr_clog2(VCS),
    localparam int unsigned COUNT_W = gr_pkg::gr_ibuf_count_w(CFG),
    localparam int unsigned VC_W = gr_pkg::GR_VC_W
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   slot_start,     // first cycle of a slot
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the input alpha codes of the shared configuration are read.
    input  csr_cfg_t               cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   crd_enable,
    output crd_t                   crd_grant,
    input  crd_t                   crd_release,    // unused credits given back by the sender
    input  logic                   take_valid,     // cell presented, uses a credit
    input  logic     [   VC_W-1:0] take_vc,
    input  logic                   release_valid,  // cell freed after dequeue
    input  logic     [   VC_W-1:0] release_vc,
    input  logic                   recycle_valid,  // deferred or dropped cell freed
    input  logic     [   VC_W-1:0] recycle_vc,
    input  logic                   fence_valid,    // held cells leave use
    input  logic     [   VC_W-1:0] fence_vc,
    input  logic     [COUNT_W-1:0] fence_cells,
    input  logic                   lost_free,      // one free cell leaves use
    input  logic                   restore,        // own port reinitialized, cells come back
    output logic     [COUNT_W-1:0] free_count,
    output logic     [COUNT_W-1:0] debt_count,     // lost cells that no free cell covered
    output logic     [COUNT_W-1:0] credit_count,
    output logic     [COUNT_W-1:0] occupied_count
);

  import gr_pkg::*;

  localparam int unsigned CRD_W = GR_CRD_COUNT_W;
  localparam logic [COUNT_W-1:0] RESERVE = COUNT_W'(CFG.vc_reserve);
  localparam logic [COUNT_W-1:0] POOL = COUNT_W'(CFG.ibuf_cells - VCS * CFG.vc_reserve);
  localparam logic [COUNT_W-1:0] CRD_MAX = COUNT_W'(GR_CRD_MAX);
  // Shared grants need this many free shared cells in the registered count, which is two
  // cycles old. Up to three grants a cycle in those two cycles and the current one can
  // never take the pool below zero.
  localparam logic [COUNT_W-1:0] SHARED_MARGIN = COUNT_W'(9);
  localparam int unsigned SCALED_W = COUNT_W + 8;  // alpha scaled by 8, codes up to 7

  if (CFG.ibuf_cells < VCS * CFG.vc_reserve + 9) begin : g_pool_check
    $error("gr_ibuf_credit: the shared pool is smaller than its grant margin");
  end

  // PER VC STATE
  logic [     VCS-1:0][COUNT_W-1:0] occupied_q;  // cells held
  logic [     VCS-1:0][COUNT_W-1:0] outstanding_q;  // credits at the sender
  logic [     VCS-1:0][COUNT_W-1:0] owed_q;  // credits decided, not yet sent
  logic [     VCS-1:0][COUNT_W-1:0] used_q;  // the three above, kept as one count
  logic [     VCS-1:0][COUNT_W-1:0] over_q;  // used_q less the reserve, modulo
  logic [   COUNT_W:0]              free_q;  // below zero while lost cells are owed
  logic [ COUNT_W-1:0]              credit_q;  // outstanding plus owed, all VCs
  logic [ COUNT_W-1:0]              owed_total_q;
  logic [ COUNT_W-1:0]              occupied_total_q;
  logic                             enable_seen_q;
  logic [VC_IDX_W-1:0]              rr_pointer_q;

  // EVENTS PER VC
  logic [     VCS-1:0]              taken;
  logic [     VCS-1:0]              departed;
  logic [     VCS-1:0]              recycled;
  logic [     VCS-1:0]              released;
  logic [     VCS-1:0][COUNT_W-1:0] given_back;
  logic [     VCS-1:0][COUNT_W-1:0] fenced;
  logic                             link_rise;

  assign link_rise = crd_enable && !enable_seen_q;

  // DEBT
  // A free cell lost while every free cell is promised takes the free count below zero, and
  // freed cells pay that debt before any of them earns a credit. A loss can also take the
  // cell of an event judged in the next cycle, so nothing is earned in that cycle either.
  // Credits never exceed the free cells (a_free_cover), so the count goes below zero only
  // in the cycle after a loss and stays there only from a debt of the cycle before.
  // debt_recent_q therefore already covers in_debt, and the grants take it alone, which
  // keeps the free count's subtraction of earned_q off them (a_debt_recent).
  logic in_debt;
  logic debt_recent_q;
  logic debt_hold;

  assign in_debt   = free_q[COUNT_W];
  assign debt_hold = debt_recent_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      debt_recent_q <= 1'b0;
    end else begin
      debt_recent_q <= in_debt || lost_free;
    end
  end

  always_comb begin
    for (int vc = 0; vc < VCS; vc++) begin
      taken[vc] = take_valid && (take_vc == VC_W'(vc));
      released[vc] = release_valid && (release_vc == VC_W'(vc));
      recycled[vc] = recycle_valid && (recycle_vc == VC_W'(vc));
      departed[vc] = released[vc] || recycled[vc];
      given_back[vc] = (crd_enable && crd_release.valid && (crd_release.vc == VC_W'(vc))) ?
          COUNT_W'(crd_release.count) : '0;
      fenced[vc] = (fence_valid && (fence_vc == VC_W'(vc))) ? fence_cells : '0;
    end
  end

  // GRANT DECISIONS
  // Each arrival and each departure of a VC may earn it one credit: always while its
  // cells, credits and owed credits stay within the reserve, and otherwise while its
  // shared use is below alpha times the free shared space. A VC whose used count is
  // below the reserve after those grants for any other reason (a link rise, a release, a
  // fence) is topped up to the reserve. While reserve grants are held, a departure below
  // the reserve still earns its one credit, because the cell it frees pays for it.
  logic [        VCS-1:0][ COUNT_W-1:0] earned;

  // The limit per class (free shared space scaled by alpha and by 8) is registered with
  // the free space, so a decision is two compares. The shared use of a VC above its
  // reserve is kept in over_q beside used_q, so it is compared without a subtraction.
  logic [CFG.classes-1:0][SCALED_W-1:0] limit_q;
  logic                                 shared_open_q;
  logic                                 reserve_open;

  function automatic logic shared_room(logic [COUNT_W-1:0] over, logic below,
                                       logic [SCALED_W-1:0] limit, logic reserve_ok,
                                       logic shared_ok);
    return below ? reserve_ok : (shared_ok && ((SCALED_W'(over) << 3) < limit));
  endfunction

  // The events are registered and judged a cycle later against the counts they have
  // already changed, which keeps the late event inputs off the owed counters.
  logic [VCS-1:0] taken_q;
  logic [VCS-1:0] departed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q    <= '0;
      departed_q <= '0;
    end else begin
      taken_q    <= taken;
      departed_q <= departed;
    end
  end

  // Both grants of a cycle are judged in parallel, the second at one more used cell, and
  // the used count after them is picked from precomputed sums.
  logic [VCS-1:0][COUNT_W-1:0] used_next;
  logic [VCS-1:0][COUNT_W-1:0] over_next;

  for (genvar vc = 0; vc < VCS; vc++) begin : g_earn
    logic [COUNT_W-1:0] used;
    logic               room;
    logic               room_next;
    logic               first_grant;
    logic               second_grant;
    logic               below;
    logic               below_first;
    logic               below_second;
    logic               top_up;

    logic [COUNT_W-1:0] over;
    logic [COUNT_W-1:0] over_one;

    assign used = used_q[vc];
    assign over = over_q[vc];
    assign over_one = over + 1'b1;
    assign room = shared_room(
        over, below, limit_q[vc/CFG.vcs_per_class], reserve_open || departed_q[vc], shared_open_q
    );
    assign room_next = shared_room(
        over_one, below_first, limit_q[vc/CFG.vcs_per_class], reserve_open, shared_open_q
    );
    assign first_grant = !link_rise && !debt_hold && (taken_q[vc] || departed_q[vc]) && room;
    assign second_grant = !link_rise && !debt_hold && taken_q[vc] && departed_q[vc] && room &&
        room_next;

    // Below the reserve after the event grants, compared against constants beside them
    assign below = used < RESERVE;
    assign below_first = used < RESERVE - 1'b1;
    assign below_second = used < RESERVE - COUNT_W'(2);
    assign top_up = reserve_open && !debt_hold &&
        (second_grant ? below_second : (first_grant ? below_first : below));

    // The cells that left are taken off each outcome beside the grant decision
    logic [COUNT_W-1:0] left;
    logic [COUNT_W-1:0] used_none;
    logic [COUNT_W-1:0] used_one;
    logic [COUNT_W-1:0] used_two;
    logic [COUNT_W-1:0] used_full;

    assign left      = COUNT_W'(departed[vc]) + given_back[vc] + fenced[vc];
    assign used_none = used - left;
    assign used_one  = used + 1'b1 - left;
    assign used_two  = used + COUNT_W'(2) - left;
    assign used_full = RESERVE - left;

    logic [COUNT_W-1:0] over_none;
    logic [COUNT_W-1:0] over_plus;
    logic [COUNT_W-1:0] over_two;

    assign over_none = over - left;
    assign over_plus = over_one - left;
    assign over_two  = over + COUNT_W'(2) - left;

    always_comb begin
      if (!crd_enable) begin
        earned[vc]    = '0;
        used_next[vc] = used_none;
        over_next[vc] = over_none;
      end else if (top_up) begin
        earned[vc]    = RESERVE - used;
        used_next[vc] = used_full;
        over_next[vc] = '0 - left;
      end else begin
        earned[vc]    = COUNT_W'(first_grant) + COUNT_W'(second_grant);
        used_next[vc] = second_grant ? used_two : (first_grant ? used_one : used_none);
        over_next[vc] = second_grant ? over_two : (first_grant ? over_plus : over_none);
      end
    end
  end

  // GRANT
  // The grant is picked in the second cycle of a slot and sent in the first, which keeps
  // the arbiter off the counter updates. Owed counts only grow in between while
  // crd_enable stays high, so the picked count is still owed when it is sent.
  logic [     VCS-1:0] owed_any;
  logic                grant_any;
  /* verilator lint_off UNUSEDSIGNAL */
  // The grant is used by index.
  logic [     VCS-1:0] grant_onehot;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [VC_IDX_W-1:0] grant_vc;
  logic [VC_IDX_W-1:0] grant_next_pointer;
  logic                grant_go;
  logic [ COUNT_W-1:0] grant_count;
  logic                pick_valid_q;
  logic [VC_IDX_W-1:0] pick_vc_q;
  logic [VC_IDX_W-1:0] pick_next_q;
  logic [ COUNT_W-1:0] pick_count_q;

  always_comb begin
    for (int vc = 0; vc < VCS; vc++) begin
      owed_any[vc] = (owed_q[vc] != '0);
    end
  end

  // The arbiter index is read through constant compares, so it never passes the last VC.
  logic [COUNT_W-1:0] grant_owed;

  always_comb begin
    grant_owed = '0;
    for (int vc = 0; vc < VCS; vc++) begin
      if (grant_vc == VC_IDX_W'(vc)) begin
        grant_owed = owed_q[vc];
      end
    end
  end

  gr_rr_arb #(
      .N(VCS)
  ) u_grant_arb (
      .request     (owed_any),
      .pointer     (rr_pointer_q),
      .valid       (grant_any),
      .grant       (grant_onehot),
      .index       (grant_vc),
      .next_pointer(grant_next_pointer)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
      pick_vc_q    <= '0;
      pick_next_q  <= '0;
      pick_count_q <= '0;
    end else if (!slot_start) begin
      pick_valid_q <= grant_any && !in_debt && !lost_free;
      pick_vc_q    <= grant_vc;
      pick_next_q  <= grant_next_pointer;
      pick_count_q <= (grant_owed > CRD_MAX) ? CRD_MAX : grant_owed;
    end
  end

  assign grant_count = pick_count_q;
  assign grant_go    = slot_start && crd_enable && enable_seen_q && pick_valid_q;

  // A grant registered just before crd_enable falls is voided with the rest, so it is
  // not shown.
  crd_t grant_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_q      <= '0;
      rr_pointer_q <= '0;
    end else begin
      grant_q.valid <= grant_go;
      grant_q.vc    <= VC_W'(pick_vc_q);
      grant_q.count <= CRD_W'(grant_count);
      if (grant_go) begin
        rr_pointer_q <= pick_next_q;
      end
    end
  end

  assign crd_grant = crd_enable ? grant_q : '0;

  // PER VC UPDATE
  logic [VCS-1:0] granted;

  always_comb begin
    for (int vc = 0; vc < VCS; vc++) begin
      granted[vc] = grant_go && (pick_vc_q == VC_IDX_W'(vc));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupied_q    <= '0;
      outstanding_q <= '0;
      owed_q        <= '0;
      used_q        <= '0;
      over_q        <= {VCS{COUNT_W'(0) - RESERVE}};
      enable_seen_q <= 1'b0;
    end else begin
      enable_seen_q <= crd_enable;
      for (int vc = 0; vc < VCS; vc++) begin
        occupied_q[vc] <= occupied_q[vc] + COUNT_W'(taken[vc]) - COUNT_W'(departed[vc]) -
            fenced[vc];
        if (!crd_enable) begin
          outstanding_q[vc] <= '0;
          owed_q[vc] <= '0;
          used_q[vc] <= occupied_q[vc] + COUNT_W'(taken[vc]) - COUNT_W'(departed[vc]) - fenced[vc];
          over_q[vc] <= occupied_q[vc] + COUNT_W'(taken[vc]) - COUNT_W'(departed[vc]) - fenced[vc]
              - RESERVE;
        end else begin
          used_q[vc] <= used_next[vc];
          over_q[vc] <= over_next[vc];
          outstanding_q[vc] <= outstanding_q[vc] - COUNT_W'(taken[vc]) - given_back[vc] +
              (granted[vc] ? grant_count : '0);
          owed_q[vc] <= owed_q[vc] + earned[vc] - (granted[vc] ? grant_count : '0);
        end
      end
    end
  end

  // TOTALS
  logic [COUNT_W-1:0] departed_cells;
  logic [COUNT_W-1:0] voided_cells;
  logic [  COUNT_W:0] free_adjust;
  logic [COUNT_W-1:0] returned_cells;
  logic [COUNT_W-1:0] earned_cells;
  logic [COUNT_W-1:0] fenced_cells;
  logic [COUNT_W-1:0] shared_used;
  logic [VCS-1:0][COUNT_W-1:0] shared_use_q;

  always_comb begin
    returned_cells = '0;
    earned_cells   = '0;
    shared_used    = '0;
    for (int vc = 0; vc < VCS; vc++) begin
      returned_cells = returned_cells + given_back[vc];
      earned_cells   = earned_cells + earned[vc];
      shared_used    = shared_used + shared_use_q[vc];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shared_use_q <= '0;
    end else begin
      for (int vc = 0; vc < VCS; vc++) begin
        shared_use_q[vc] <= (used_q[vc] > RESERVE) ? used_q[vc] - RESERVE : '0;
      end
    end
  end

  // The credits earned in a cycle are registered in earned_q and added to the totals a
  // cycle later, which keeps the sum over the VCs off the total adders. Each total is
  // the register plus or minus earned_q, so free_q, credit_q and owed_total_q keep the
  // values and timing of plain counters.
  logic [COUNT_W-1:0] earned_q;
  logic [  COUNT_W:0] free_part_q;
  logic [COUNT_W-1:0] credit_part_q;
  logic [COUNT_W-1:0] owed_part_q;

  assign free_q       = free_part_q - (COUNT_W + 1)'(earned_q);
  assign credit_q     = credit_part_q + earned_q;
  assign owed_total_q = owed_part_q + earned_q;

  // Cells out of use are neither free nor held. They shrink the shared pool, so the VCs
  // they left keep their reserves.
  logic [COUNT_W-1:0] out_of_use_q;
  logic [COUNT_W-1:0] pool_q;
  logic [COUNT_W-1:0] shrink_cells;
  logic [COUNT_W-1:0] shared_free;
  logic [COUNT_W-1:0] restored_cells;

  assign fenced_cells   = fence_valid ? fence_cells : '0;
  assign shrink_cells   = fenced_cells + COUNT_W'(lost_free);
  assign shared_free    = (shared_used > pool_q) ? '0 : pool_q - shared_used;
  assign departed_cells = COUNT_W'(release_valid) + COUNT_W'(recycle_valid);
  assign voided_cells   = crd_enable ? '0 : credit_q - COUNT_W'(take_valid);

  // The voided credits are credit_part_q and earned_q less a take, and the free count takes
  // earned_q off, so earned_q cancels while crd_enable is low.
  assign free_adjust = crd_enable ? (COUNT_W + 1)'(0) - (COUNT_W + 1)'(earned_q)
      : (COUNT_W + 1)'(credit_part_q) - (COUNT_W + 1)'(take_valid);
  assign restored_cells = restore ? out_of_use_q : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      earned_q         <= '0;
      free_part_q      <= (COUNT_W + 1)'(CFG.ibuf_cells);
      credit_part_q    <= '0;
      occupied_total_q <= '0;
      out_of_use_q     <= '0;
      pool_q           <= POOL;
      shared_open_q    <= 1'b1;
      limit_q          <= '0;
    end else begin
      earned_q <= earned_cells;
      free_part_q <= free_part_q + (COUNT_W + 1)'(departed_cells) + (COUNT_W + 1)'(returned_cells) +
          (COUNT_W + 1)'(restored_cells) + free_adjust - (COUNT_W + 1)'(lost_free);
      credit_part_q <= crd_enable ? credit_part_q - COUNT_W'(take_valid) - returned_cells + earned_q :
          '0;
      occupied_total_q <= occupied_total_q + COUNT_W'(take_valid) - departed_cells - fenced_cells;
      if (restore) begin
        out_of_use_q <= '0;
        pool_q       <= POOL;
      end else begin
        out_of_use_q <= out_of_use_q + shrink_cells;
        pool_q       <= (pool_q < shrink_cells) ? '0 : pool_q - shrink_cells;
      end
      shared_open_q <= (shared_free >= SHARED_MARGIN);
      for (int cls = 0; cls < CFG.classes; cls++) begin
        limit_q[cls] <= SCALED_W'(shared_free) << cfg.ibuf_alpha[cls];
      end
    end
  end

  // RESERVE HOLD
  // A shrink takes all its cells off the pool but only the VC's cells above its reserve off
  // the shared use, so a shrink near a full pool leaves the shared use above the pool. The
  // cells a VC below its reserve would be granted are then held by other VCs, so reserve
  // grants wait until departures bring the shared use back within the pool. The shared use
  // follows a shrink three cycles late, counting the grants of the stale open flag, so
  // reserve grants also wait for those cycles. More cells out of use than the pool leave
  // too few cells for the reserves, so reserve grants then wait for the restore.
  logic [2:0] shrink_recent_q;
  logic       overdrawn_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shrink_recent_q <= '0;
      overdrawn_q     <= 1'b0;
    end else begin
      shrink_recent_q <= {shrink_recent_q[1:0], (shrink_cells != '0) && !restore};
      overdrawn_q     <= (shared_used > pool_q) || (out_of_use_q > POOL);
    end
  end

  assign reserve_open = !overdrawn_q && (shrink_recent_q == '0);

  // Owed credits are reported as free cells, because the sender does not hold them yet.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_part_q <= '0;
    end else begin
      owed_part_q <= crd_enable ? owed_part_q + earned_q - (grant_go ? grant_count : '0) : '0;
    end
  end

  // The free count is shown as zero while in debt, and the debt beside it. earned_q
  // cancels in the sums of free and owed cells and of credits less owed ones, so the
  // outputs add the registers alone.
  logic [COUNT_W-1:0] free_plain;
  logic [COUNT_W-1:0] debt_plain;

  assign free_plain     = in_debt ? '0 : free_q[COUNT_W-1:0];
  assign debt_plain     = in_debt ? '0 - free_q[COUNT_W-1:0] : '0;
  assign free_count     = in_debt ? owed_total_q : free_part_q[COUNT_W-1:0] + owed_part_q;
  assign debt_count     = debt_plain;
  assign credit_count   = credit_part_q - owed_part_q;
  assign occupied_count = occupied_total_q;

  // ASSERTIONS
  logic [COUNT_W-1:0] credit_sum;
  logic [COUNT_W-1:0] owed_sum;
  logic [COUNT_W-1:0] occupied_sum;

  always_comb begin
    credit_sum   = '0;
    owed_sum     = '0;
    occupied_sum = '0;
    for (int vc = 0; vc < VCS; vc++) begin
      credit_sum   = credit_sum + outstanding_q[vc] + owed_q[vc];
      owed_sum     = owed_sum + owed_q[vc];
      occupied_sum = occupied_sum + occupied_q[vc];
    end
  end

  for (genvar vc = 0; vc < VCS; vc++) begin : g_over_check
    a_over :
    assert property (@(posedge clk) disable iff (!rst_n) over_q[vc] == used_q[vc] - RESERVE)
    else $error("gr_ibuf_credit: shared use copy differs from the used count");
  end

  a_take_has_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_valid |-> (take_vc < VC_W'(VCS)) && (outstanding_q[take_vc[VC_IDX_W-1:0]] != '0))
  else $error("gr_ibuf_credit: cell without an outstanding credit");

  a_release_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    release_valid |-> (release_vc < VC_W'(VCS)) && (occupied_q[release_vc[VC_IDX_W-1:0]] != '0))
  else $error("gr_ibuf_credit: release of a VC with no cells");

  a_recycle_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    recycle_valid |-> (recycle_vc < VC_W'(VCS)) && (occupied_q[recycle_vc[VC_IDX_W-1:0]] != '0))
  else $error("gr_ibuf_credit: recycle of a VC with no cells");

  a_release_phases :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(release_valid && recycle_valid && (release_vc == recycle_vc)))
  else $error("gr_ibuf_credit: two releases of one VC in a cycle");

  a_given_back_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
    crd_release.valid && crd_enable |-> (crd_release.vc < VC_W'(VCS)) &&
        (COUNT_W'(crd_release.count) + COUNT_W'(taken[crd_release.vc[VC_IDX_W-1:0]]) <=
         outstanding_q[crd_release.vc[VC_IDX_W-1:0]]))
  else $error("gr_ibuf_credit: credits given back that were not outstanding");

  a_grant_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant_go |-> (grant_count != '0) && (grant_count <= owed_q[pick_vc_q]))
  else $error("gr_ibuf_credit: grant of credits that are not owed");

  a_grant_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    crd_grant.valid |-> (crd_grant.count != '0) && (crd_grant.count <= CRD_W'(GR_CRD_MAX)))
  else $error("gr_ibuf_credit: grant count out of range");

  a_free_cover :
  assert property (@(posedge clk) disable iff (!rst_n)
    ({1'b0, free_plain} + {1'b0, departed_cells} + {1'b0, voided_cells} +
     {1'b0, returned_cells} + {1'b0, restored_cells}) >= {1'b0, earned_cells})
  else $error("gr_ibuf_credit: credits promised beyond the free cells");

  a_debt_no_credit :
  assert property (@(posedge clk) disable iff (!rst_n) debt_hold |-> (earned_cells == '0))
  else $error("gr_ibuf_credit: credit earned while a lost cell is owed");

  a_debt_recent :
  assert property (@(posedge clk) disable iff (!rst_n) in_debt |-> debt_recent_q)
  else $error("gr_ibuf_credit: debt without a loss or a debt in the cycle before");

  a_debt_lost :
  assert property (@(posedge clk) disable iff (!rst_n) debt_plain <= out_of_use_q)
  else $error("gr_ibuf_credit: debt above the cells out of use");

  a_capacity :
  assert property (@(posedge clk) disable iff (!rst_n)
    ({2'b0, free_plain} + {2'b0, occupied_total_q} + {2'b0, credit_q} + {2'b0, out_of_use_q}) ==
        (COUNT_W + 2)'(CFG.ibuf_cells) + {2'b0, debt_plain})
  else
    $error("gr_ibuf_credit: free + held + owed + outstanding + out of use differs from capacity");

  a_fence_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    fence_valid |-> (fence_vc < VC_W'(VCS)) &&
        ({1'b0, fence_cells} + {1'b0, COUNT_W'(departed[fence_vc[VC_IDX_W-1:0]])} <=
         {1'b0, occupied_q[fence_vc[VC_IDX_W-1:0]]} +
         {1'b0, COUNT_W'(taken[fence_vc[VC_IDX_W-1:0]])}))
  else $error("gr_ibuf_credit: more cells fenced than the VC holds");

  a_credit_total :
  assert property (@(posedge clk) disable iff (!rst_n) credit_sum == credit_q)
  else $error("gr_ibuf_credit: outstanding and owed credits disagree with their total");

  a_owed_total :
  assert property (@(posedge clk) disable iff (!rst_n) owed_sum == owed_total_q)
  else $error("gr_ibuf_credit: owed credits disagree with their total");

  a_occupied_sum :
  assert property (@(posedge clk) disable iff (!rst_n) occupied_sum == occupied_total_q)
  else $error("gr_ibuf_credit: occupancy disagrees with its total");

  for (genvar vc = 0; vc < VCS; vc++) begin : g_used_check
    a_used_sum :
    assert property (@(posedge clk) disable iff (!rst_n)
      used_q[vc] == occupied_q[vc] + outstanding_q[vc] + owed_q[vc])
    else $error("gr_ibuf_credit: used count of VC %0d disagrees with its parts", vc);
  end

  a_restore_alone :
  assert property (@(posedge clk) disable iff (!rst_n) restore |-> !fence_valid && !lost_free)
  else $error("gr_ibuf_credit: cells leave use in the cycle of a restore");

  a_pool :
  assert property (@(posedge clk) disable iff (!rst_n) shared_used <= POOL)
  else $error("gr_ibuf_credit: shared use above the pool");

endmodule
