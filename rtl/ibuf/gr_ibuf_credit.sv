// Input buffer credit policy and per arrival VC occupancy.
module gr_ibuf_credit #(
    parameter gr_pkg::gr_cfg_t CFG = gr_pkg::GR_CFG_FULL,
    parameter type crd_t = logic,
    localparam int unsigned VCS = gr_pkg::gr_vcs(CFG),
    localparam int unsigned VC_IDX_W = gr_pkg::gr_clog2(VCS),
    localparam int unsigned COUNT_W = gr_pkg::gr_ibuf_count_w(CFG),
    localparam int unsigned VC_W = gr_pkg::GR_VC_W
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               slot_start,     // first cycle of a slot
    input  logic               crd_enable,
    output crd_t               crd_grant,
    input  logic               take_valid,     // cell presented, uses a credit
    input  logic [   VC_W-1:0] take_vc,
    input  logic               release_valid,  // cell freed after dequeue
    input  logic [   VC_W-1:0] release_vc,
    input  logic               recycle_valid,  // deferred or dropped cell freed
    input  logic [   VC_W-1:0] recycle_vc,
    output logic [COUNT_W-1:0] free_count,
    output logic [COUNT_W-1:0] credit_count,
    output logic [COUNT_W-1:0] occupied_count
);

  import gr_pkg::*;

  localparam int unsigned CRD_W = GR_CRD_COUNT_W;
  localparam logic [COUNT_W-1:0] RESERVE = COUNT_W'(CFG.vc_reserve);
  localparam logic [COUNT_W-1:0] CRD_MAX = COUNT_W'(GR_CRD_MAX);

  // PER VC STATE
  logic [     VCS-1:0][COUNT_W-1:0] occupied_q;
  logic [     VCS-1:0][COUNT_W-1:0] outstanding_q;
  logic [     VCS-1:0][COUNT_W-1:0] room_q;
  logic [     VCS-1:0]              room_valid;
  logic [VC_IDX_W-1:0]              rr_pointer_q;

  // Grant selection
  logic                             grant_any;
  /* verilator lint_off UNUSEDSIGNAL */
  // The grant is used by index.
  logic [     VCS-1:0]              grant_onehot;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [VC_IDX_W-1:0]              grant_vc;
  logic [VC_IDX_W-1:0]              grant_next_pointer;
  logic                             grant_go;
  logic [ COUNT_W-1:0]              grant_count;
  logic [ COUNT_W-1:0]              grant_room;

  // Totals
  logic [ COUNT_W-1:0]              free_q;
  logic [ COUNT_W-1:0]              credit_q;
  logic [ COUNT_W-1:0]              occupied_total_q;
  logic [ COUNT_W-1:0]              released_cells;
  logic [ COUNT_W-1:0]              voided_cells;

  // ROOM PER VC
  // The room is registered a cycle ahead of the grant, which only goes out in the
  // first cycle of a slot, so a grant always sees its own previous grant.
  logic [     VCS-1:0][COUNT_W-1:0] used;

  always_comb begin
    for (int vc = 0; vc < VCS; vc++) begin
      used[vc] = occupied_q[vc] + outstanding_q[vc];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room_q <= '0;
    end else begin
      for (int vc = 0; vc < VCS; vc++) begin
        room_q[vc] <= (used[vc] < RESERVE) ? RESERVE - used[vc] : '0;
      end
    end
  end

  always_comb begin
    for (int vc = 0; vc < VCS; vc++) begin
      room_valid[vc] = (room_q[vc] != '0);
    end
  end

  // GRANT
  gr_rr_arb #(
      .N(VCS)
  ) u_grant_arb (
      .request     (room_valid),
      .pointer     (rr_pointer_q),
      .valid       (grant_any),
      .grant       (grant_onehot),
      .index       (grant_vc),
      .next_pointer(grant_next_pointer)
  );

  always_comb begin
    grant_room  = room_q[grant_vc];
    grant_count = grant_room;
    if (grant_count > CRD_MAX) begin
      grant_count = CRD_MAX;
    end
    if (grant_count > free_q) begin
      grant_count = free_q;
    end
  end

  assign grant_go = slot_start && crd_enable && grant_any && (free_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crd_grant    <= '0;
      rr_pointer_q <= '0;
    end else begin
      crd_grant.valid <= grant_go;
      crd_grant.vc    <= VC_W'(grant_vc);
      crd_grant.count <= CRD_W'(grant_count);
      if (grant_go) begin
        rr_pointer_q <= grant_next_pointer;
      end
    end
  end

  // OCCUPANCY AND OUTSTANDING CREDITS
  logic [VCS-1:0] taken;
  logic [VCS-1:0] granted;
  logic [VCS-1:0] released;
  logic [VCS-1:0] recycled;

  always_comb begin
    for (int vc = 0; vc < VCS; vc++) begin
      taken[vc]    = take_valid && (take_vc == VC_W'(vc));
      granted[vc]  = grant_go && (grant_vc == VC_IDX_W'(vc));
      released[vc] = release_valid && (release_vc == VC_W'(vc));
      recycled[vc] = recycle_valid && (recycle_vc == VC_W'(vc));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupied_q    <= '0;
      outstanding_q <= '0;
    end else begin
      for (int vc = 0; vc < VCS; vc++) begin
        occupied_q[vc] <= occupied_q[vc] + COUNT_W'(taken[vc]) - COUNT_W'(released[vc])
            - COUNT_W'(recycled[vc]);
        if (!crd_enable) begin
          outstanding_q[vc] <= '0;
        end else begin
          outstanding_q[vc] <= outstanding_q[vc] - COUNT_W'(taken[vc])
              + (granted[vc] ? grant_count : '0);
        end
      end
    end
  end

  // TOTALS
  assign released_cells = COUNT_W'(release_valid) + COUNT_W'(recycle_valid);
  assign voided_cells   = crd_enable ? '0 : credit_q - COUNT_W'(take_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q           <= COUNT_W'(CFG.ibuf_cells);
      credit_q         <= '0;
      occupied_total_q <= '0;
    end else begin
      free_q <= free_q + released_cells + voided_cells - (grant_go ? grant_count : '0);
      credit_q <= crd_enable ? credit_q - COUNT_W'(take_valid) + (grant_go ? grant_count : '0) : '0;
      occupied_total_q <= occupied_total_q + COUNT_W'(take_valid) - released_cells;
    end
  end

  assign free_count     = free_q;
  assign credit_count   = credit_q;
  assign occupied_count = occupied_total_q;

  // ASSERTIONS
  logic [COUNT_W-1:0] outstanding_sum;
  logic [COUNT_W-1:0] occupied_sum;

  always_comb begin
    outstanding_sum = '0;
    occupied_sum    = '0;
    for (int vc = 0; vc < VCS; vc++) begin
      outstanding_sum = outstanding_sum + outstanding_q[vc];
      occupied_sum    = occupied_sum + occupied_q[vc];
    end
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

  a_grant_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    crd_grant.valid |-> (crd_grant.count != '0) && (crd_grant.count <= CRD_W'(GR_CRD_MAX)))
  else $error("gr_ibuf_credit: grant count out of range");

  a_credit_total :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding_sum == credit_q)
  else $error("gr_ibuf_credit: outstanding credits disagree with their total");

  a_occupied_sum :
  assert property (@(posedge clk) disable iff (!rst_n) occupied_sum == occupied_total_q)
  else $error("gr_ibuf_credit: occupancy disagrees with its total");

  // Only the reserve is granted for now, so no VC may hold more than it.
  for (genvar vc = 0; vc < VCS; vc++) begin : g_reserve
    a_within_reserve :
    assert property (@(posedge clk) disable iff (!rst_n)
      (occupied_q[vc] + outstanding_q[vc]) <= RESERVE)
    else $error("gr_ibuf_credit: VC %0d above its reserve", vc);
  end

endmodule
