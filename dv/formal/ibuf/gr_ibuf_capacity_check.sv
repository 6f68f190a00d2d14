// Capacity checker of the input buffer credits: free, held, out of use and upstream credits against the buffer size.
module gr_ibuf_capacity_check #(
    parameter gr_pkg::gr_cfg_t CFG = gr_pkg::GR_CFG_FULL,
    parameter type crd_t = logic,
    localparam int unsigned VCS = gr_pkg::gr_vcs(CFG),
    localparam int unsigned COUNT_W = gr_pkg::gr_ibuf_count_w(CFG),
    localparam int unsigned VC_W = gr_pkg::GR_VC_W,
    localparam int unsigned WIDE = COUNT_W + 3
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         crd_enable,
    input  crd_t                         crd_grant,
    input  crd_t                         crd_release,
    input  logic                         take_valid,
    input  logic [   VC_W-1:0]           take_vc,
    input  logic                         release_valid,
    input  logic [   VC_W-1:0]           release_vc,
    input  logic                         recycle_valid,
    input  logic [   VC_W-1:0]           recycle_vc,
    input  logic                         fence_valid,
    input  logic [   VC_W-1:0]           fence_vc,
    input  logic [COUNT_W-1:0]           fence_cells,
    input  logic                         lost_free,
    input  logic                         restore,
    input  logic [COUNT_W-1:0]           free_count,
    input  logic [COUNT_W-1:0]           debt_count,
    input  logic [COUNT_W-1:0]           credit_count,
    input  logic [COUNT_W-1:0]           occupied_count,
    output logic [    VCS-1:0][WIDE-1:0] upstream,        // credits at the sender or on the wire
    output logic [    VCS-1:0][WIDE-1:0] held,            // cells presented and not yet freed
    output logic [   WIDE-1:0]           out_of_use,
    output logic [   WIDE-1:0]           unpaid,          // lost cells not yet paid back
    output logic                         rules_met,
    output logic [        7:0]           holds
);

  localparam logic [WIDE-1:0] CAPACITY = WIDE'(CFG.ibuf_cells);
  localparam logic [WIDE-1:0] RESERVE = WIDE'(CFG.vc_reserve);
  localparam logic [WIDE-1:0] POOL = WIDE'(CFG.ibuf_cells - VCS * CFG.vc_reserve);

  // EVENTS PER VC
  logic [VCS-1:0]           taken;
  logic [VCS-1:0]           released;
  logic [VCS-1:0]           recycled;
  logic [VCS-1:0][WIDE-1:0] granted;
  logic [VCS-1:0][WIDE-1:0] given_back;
  logic [VCS-1:0][WIDE-1:0] fenced;

  always_comb begin
    for (int vc = 0; vc < VCS; vc++) begin
      taken[vc] = take_valid && (take_vc == VC_W'(vc));
      released[vc] = release_valid && (release_vc == VC_W'(vc));
      recycled[vc] = recycle_valid && (recycle_vc == VC_W'(vc));
      granted[vc] = (crd_grant.valid && (crd_grant.vc == VC_W'(vc))) ? WIDE'(crd_grant.count) : '0;
      given_back[vc] = (crd_enable && crd_release.valid && (crd_release.vc == VC_W'(vc))) ?
          WIDE'(crd_release.count) : '0;
      fenced[vc] = (fence_valid && (fence_vc == VC_W'(vc))) ? WIDE'(fence_cells) : '0;
    end
  end

  // SHADOW COUNTS
  // The sender holds every credit shown on crd_grant from the next cycle on, until it
  // sends a cell or gives the credit back. All its credits are void after a cycle with
  // crd_enable low. A grant decided in the last cycle before crd_enable falls is never
  // shown, so in the first cycle with crd_enable low the module still counts credits
  // that the sender never sees.
  logic [ VCS-1:0][WIDE-1:0] upstream_q;
  logic [ VCS-1:0][WIDE-1:0] held_q;
  logic [WIDE-1:0]           out_of_use_q;
  logic [WIDE-1:0]           unpaid_q;
  logic [WIDE-1:0]           short_q;  // lost while every cell was held, granted or out of use
  logic [WIDE-1:0]           paid;
  logic                      lost_short;
  logic                      enable_seen_q;
  logic [     1:0]           debt_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upstream_q    <= '0;
      held_q        <= '0;
      out_of_use_q  <= '0;
      unpaid_q      <= '0;
      short_q       <= '0;
      enable_seen_q <= 1'b0;
      debt_seen_q   <= '0;
    end else begin
      for (int vc = 0; vc < VCS; vc++) begin
        upstream_q[vc] <= crd_enable ? upstream[vc] - WIDE'(taken[vc]) - given_back[vc] : '0;
        held_q[vc] <= held_q[vc] + WIDE'(taken[vc]) - WIDE'(released[vc]) -
            WIDE'(recycled[vc]) - fenced[vc];
      end
      out_of_use_q <= restore ? '0 :
          out_of_use_q + (fence_valid ? WIDE'(fence_cells) : '0) + WIDE'(lost_free);
      enable_seen_q <= crd_enable;
      debt_seen_q <= {debt_seen_q[0], debt_count != '0};

      // Every freed cell and every credit given back may pay a lost cell
      if (restore) begin
        unpaid_q <= '0;
      end else begin
        unpaid_q <= (unpaid_q + WIDE'(lost_free) > paid) ? unpaid_q + WIDE'(lost_free) - paid : '0;
      end
      if (restore || !crd_enable) begin
        short_q <= '0;
      end else begin
        short_q <= ((short_q > paid) ? short_q - paid : '0) + WIDE'(lost_short);
      end
    end
  end

  always_comb begin
    paid = '0;
    for (int vc = 0; vc < VCS; vc++) begin
      paid = paid + WIDE'(released[vc]) + WIDE'(recycled[vc]) + given_back[vc];
    end
  end

  assign unpaid = unpaid_q;

  // A loss leaves a credit without a cell when the cells held, granted and out of use after
  // this cycle's events already fill the buffer
  logic [WIDE-1:0] taken_after;

  always_comb begin
    taken_after = out_of_use_q + (fence_valid ? WIDE'(fence_cells) : '0);
    for (int vc = 0; vc < VCS; vc++) begin
      taken_after = taken_after + held_q[vc] + WIDE'(taken[vc]) - WIDE'(released[vc]) -
          WIDE'(recycled[vc]) - fenced[vc] + upstream[vc] - WIDE'(taken[vc]) - given_back[vc];
    end
  end

  assign lost_short = lost_free && (taken_after >= CAPACITY);

  always_comb begin
    for (int vc = 0; vc < VCS; vc++) begin
      upstream[vc] = upstream_q[vc] + granted[vc];
      held[vc] = held_q[vc];
    end
  end

  assign out_of_use = out_of_use_q;

  // RULES OF THE NEIGHBOURS
  // A cell comes only against a credit, a freed or fenced cell is held, a release names at
  // most the credits left after this cycle's cell, and a free list entry is lost only while
  // some cell is neither held nor out of use.
  logic take_ok;
  logic free_ok;
  logic fence_ok;
  logic give_back_ok;
  logic restore_ok;
  logic lost_ok;
  logic [WIDE-1:0] held_cells;

  always_comb begin
    take_ok = !take_valid || ((32'(take_vc) < VCS) && (upstream[take_vc] != '0));
    free_ok = !(release_valid && recycle_valid && (release_vc == recycle_vc));
    free_ok = free_ok && (!release_valid || ((32'(release_vc) < VCS) && (held_q[release_vc] != '0)));
    free_ok = free_ok && (!recycle_valid || ((32'(recycle_vc) < VCS) && (held_q[recycle_vc] != '0)));
    fence_ok = !fence_valid || ((32'(fence_vc) < VCS) &&
        (WIDE'(fence_cells) + WIDE'(released[fence_vc]) + WIDE'(recycled[fence_vc]) <=
         held_q[fence_vc] + WIDE'(taken[fence_vc])));
    give_back_ok = !(crd_enable && crd_release.valid) || ((32'(crd_release.vc) < VCS) &&
        (WIDE'(crd_release.count) + WIDE'(taken[crd_release.vc]) <= upstream[crd_release.vc]));
    restore_ok = !restore || (!fence_valid && !lost_free);
    held_cells = '0;
    for (int vc = 0; vc < VCS; vc++) begin
      held_cells = held_cells + held_q[vc];
    end
    lost_ok = !lost_free || (held_cells + out_of_use_q < CAPACITY);
  end

  assign rules_met = take_ok && free_ok && fence_ok && give_back_ok && restore_ok && lost_ok;

  // PROPERTIES
  logic [WIDE-1:0] held_sum;
  logic [WIDE-1:0] upstream_sum;
  logic [WIDE-1:0] shared_sum;
  logic [WIDE-1:0] credits;
  logic            settled;
  logic            capacity_ok;
  logic            credits_ok;
  logic            held_ok;
  logic            within_ok;
  logic            shared_ok;
  logic            grant_ok;
  logic            debt_ok;
  logic            debt_hold_ok;

  always_comb begin
    held_sum     = '0;
    upstream_sum = '0;
    shared_sum   = '0;
    for (int vc = 0; vc < VCS; vc++) begin
      held_sum = held_sum + held_q[vc];
      upstream_sum = upstream_sum + upstream[vc];
      shared_sum   = shared_sum + ((held_q[vc] + upstream[vc] > RESERVE) ?
          held_q[vc] + upstream[vc] - RESERVE : '0);
    end
  end

  // Only in the first cycle with crd_enable low may the module count more credits than
  // the sender holds, by one grant that it never showed. The sum is then taken with the
  // module's own count, which it voids at the end of that cycle.
  assign settled = crd_enable || !enable_seen_q;
  assign credits = settled ? upstream_sum : WIDE'(credit_count);

  // The sum is compared at the width of the module's counts, which shows every cell or
  // credit gained or lost by an event. A lost cell that no free cell covered is a debt
  // beside the free count. That the counts stay in range is shown by the bounds below.
  assign capacity_ok = COUNT_W'(WIDE'(free_count) + held_sum + credits + out_of_use_q) ==
      COUNT_W'(CAPACITY + WIDE'(debt_count));
  assign credits_ok = settled ? (credit_count == COUNT_W'(upstream_sum)) :
      (credit_count - COUNT_W'(upstream_sum) <= COUNT_W'(gr_pkg::GR_CRD_MAX));
  assign held_ok = occupied_count == COUNT_W'(held_sum);
  assign within_ok = held_sum + upstream_sum + out_of_use_q <= CAPACITY + short_q;
  assign shared_ok = shared_sum <= POOL;
  assign grant_ok = !crd_grant.valid || (crd_enable && (32'(crd_grant.vc) < VCS) &&
      (crd_grant.count != '0) && (32'(crd_grant.count) <= gr_pkg::GR_CRD_MAX));
  assign debt_ok = WIDE'(debt_count) <= unpaid_q;
  // A grant picked before the debt arose can still be shown in the next two cycles
  assign debt_hold_ok = !(crd_grant.valid && debt_seen_q[1]);

  // The proof reads these bits, because its front end takes no implication.
  assign holds = {
    debt_hold_ok, debt_ok, grant_ok, shared_ok, within_ok, held_ok, credits_ok, capacity_ok
  };

  // ASSERTIONS
  a_rules :
  assert property (@(posedge clk) !rst_n || rules_met)
  else $error("gr_ibuf_capacity_check: a neighbour broke the credit rules");

  a_capacity :
  assert property (@(posedge clk) !rst_n || capacity_ok)
  else
    $error(
        "gr_ibuf_capacity_check: free, held, out of use and upstream credits differ from capacity"
    );

  a_credits :
  assert property (@(posedge clk) !rst_n || credits_ok)
  else $error("gr_ibuf_capacity_check: credit count differs from the credits at the sender");

  a_held :
  assert property (@(posedge clk) !rst_n || held_ok)
  else $error("gr_ibuf_capacity_check: occupancy differs from the cells presented and not freed");

  a_within :
  assert property (@(posedge clk) !rst_n || within_ok)
  else
    $error(
        "gr_ibuf_capacity_check: held cells, upstream credits and cells out of use above capacity"
    );

  a_shared :
  assert property (@(posedge clk) !rst_n || shared_ok)
  else $error("gr_ibuf_capacity_check: shared use above the pool");

  a_grant :
  assert property (@(posedge clk) !rst_n || grant_ok)
  else $error("gr_ibuf_capacity_check: grant out of range or while credits are disabled");

  a_debt :
  assert property (@(posedge clk) !rst_n || debt_ok)
  else $error("gr_ibuf_capacity_check: debt above the lost cells not yet paid back");

  a_debt_hold :
  assert property (@(posedge clk) !rst_n || debt_hold_ok)
  else $error("gr_ibuf_capacity_check: grant shown while a lost cell is owed");

endmodule
