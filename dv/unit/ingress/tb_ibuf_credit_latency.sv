// Unit testbench for the time from a credit-earning event to its grant in gr_ibuf_credit.
`include "gr_typedef.svh"

`ifndef TB_CFG
`define TB_CFG GR_CFG_FULL
`endif

module tb_ibuf_credit_latency;

  import gr_pkg::*;

  localparam gr_cfg_t CFG = gr_pkg::`TB_CFG;
  localparam int VCS = gr_vcs(CFG);
  localparam int RESERVE = CFG.vc_reserve;
  localparam int COUNT_W = gr_ibuf_count_w(CFG);
  // The bound of the specification at rx_crd, less the ingress register
  localparam int LATENCY_LIMIT = 2 * VCS + 5;  // cycles from the event to the grant
  localparam int MIXED_SLOTS = 300;

  `GR_TYPEDEF_ALL(CFG)

  // DUT
  logic                   clk = 1'b0;
  logic                   rst_n = 1'b0;
  logic                   slot_start;
  csr_cfg_t               cfg;
  logic                   crd_enable;
  crd_t                   crd_grant;
  crd_t                   crd_release;
  logic                   take_valid;
  logic     [GR_VC_W-1:0] take_vc;
  logic                   release_valid;
  logic     [GR_VC_W-1:0] release_vc;
  logic     [COUNT_W-1:0] free_count;
  logic     [COUNT_W-1:0] credit_count;
  logic     [COUNT_W-1:0] occupied_count;

  always #5 clk = ~clk;

  gr_ibuf_credit #(
      .CFG      (CFG),
      .crd_t    (crd_t),
      .csr_cfg_t(csr_cfg_t)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot_start    (slot_start),
      .cfg           (cfg),
      .crd_enable    (crd_enable),
      .crd_grant     (crd_grant),
      .crd_release   (crd_release),
      .take_valid    (take_valid),
      .take_vc       (take_vc),
      .release_valid (release_valid),
      .release_vc    (release_vc),
      .recycle_valid (1'b0),
      .recycle_vc    ('0),
      .fence_valid   (1'b0),
      .fence_vc      ('0),
      .fence_cells   ('0),
      .lost_free     (1'b0),
      .restore       (1'b0),
      .free_count    (free_count),
      .credit_count  (credit_count),
      .occupied_count(occupied_count)
  );

  // CHECKS
  int pass_count = 0;
  int fail_count = 0;

  function automatic void check(bit condition, string what);
    if (condition) begin
      pass_count++;
    end else begin
      fail_count++;
      if (fail_count <= 20) begin
        $display("FAIL %0t: %s", $time, what);
      end
    end
  endfunction

  // SLOT PHASE
  logic phase_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= 1'b0;
    end else begin
      phase_q <= !phase_q;
    end
  end

  assign slot_start = !phase_q;

  // PORT MODEL
  // Every event of the test earns exactly one credit, because each VC stays far
  // below its threshold. Its cycle is queued per VC, and each grant takes the
  // oldest events of its VC.
  longint cycle;
  longint pending[VCS][$];  // cycles of events not yet granted
  int     outstanding[VCS];
  int     held[VCS];
  bit     measuring;
  int     worst;
  int     worst_vc;
  int     late_count;
  int     granted_events;
  longint rise_cycle;
  longint reserve_done[VCS];

  always @(posedge clk) begin
    if (rst_n) begin
      if (take_valid) begin
        outstanding[take_vc]--;
        held[take_vc]++;
        if (measuring) begin
          pending[take_vc].push_back(cycle);
        end
      end
      if (release_valid) begin
        held[release_vc]--;
        if (measuring) begin
          pending[release_vc].push_back(cycle);
        end
      end
      if (crd_grant.valid) begin
        outstanding[crd_grant.vc] += int'(crd_grant.count);
        if (!measuring) begin
          reserve_done[crd_grant.vc] = cycle;
        end else begin
          for (int n = 0; n < int'(crd_grant.count); n++) begin
            longint age;
            if (pending[crd_grant.vc].size() == 0) begin
              check(1'b0, $sformatf("VC %0d granted a credit that no event earned", crd_grant.vc));
              break;
            end
            age = cycle - pending[crd_grant.vc].pop_front();
            granted_events++;
            if (age > worst) begin
              worst    = int'(age);
              worst_vc = int'(crd_grant.vc);
            end
            if (age > LATENCY_LIMIT) begin
              late_count++;
            end
          end
        end
      end
    end
    cycle++;
  end

  // STIMULUS
  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // Drives one take and one release in the first cycle of a slot. A VC of -1 drives none.
  task automatic slot_events(int take_on, int release_on);
    @(negedge clk);
    while (phase_q) @(negedge clk);
    take_valid    = (take_on >= 0);
    take_vc       = GR_VC_W'((take_on >= 0) ? take_on : 0);
    release_valid = (release_on >= 0);
    release_vc    = GR_VC_W'((release_on >= 0) ? release_on : 0);
    @(negedge clk);
    take_valid    = 1'b0;
    release_valid = 1'b0;
  endtask

  function automatic void reset_measure();
    worst          = 0;
    worst_vc       = 0;
    late_count     = 0;
    granted_events = 0;
  endfunction

  function automatic int pending_total();
    int total;
    total = 0;
    for (int vc = 0; vc < VCS; vc++) begin
      total += pending[vc].size();
    end
    return total;
  endfunction

  initial begin
    #2_000_000;
    $display("%0d passed, %0d failed", pass_count, fail_count + 1);
    $fatal(1, "watchdog: the test did not finish");
  end

  initial begin
    int events_total;
    cfg           = '0;
    crd_enable    = 1'b0;
    crd_release   = '0;
    take_valid    = 1'b0;
    take_vc       = '0;
    release_valid = 1'b0;
    release_vc    = '0;
    cycle         = 0;
    measuring     = 1'b0;
    reset_measure();
    for (int cls = 0; cls < CFG.classes; cls++) begin
      cfg.ibuf_alpha[cls] = GR_ALPHA_ONE;
    end
    for (int vc = 0; vc < VCS; vc++) begin
      outstanding[vc]  = 0;
      held[vc]         = 0;
      reserve_done[vc] = 0;
    end
    wait_cycles(4);
    rst_n = 1'b1;
    wait_cycles(4);

    // Reserves at the link rise, reported only
    @(negedge clk);
    crd_enable = 1'b1;
    rise_cycle = cycle;
    wait_cycles(100);
    for (int vc = 0; vc < VCS; vc++) begin
      check(outstanding[vc] == RESERVE, $sformatf(
            "VC %0d holds %0d credits after the rise, want %0d", vc, outstanding[vc], RESERVE));
    end
    begin
      longint last;
      last = 0;
      for (int vc = 0; vc < VCS; vc++) begin
        last = (reserve_done[vc] > last) ? reserve_done[vc] : last;
      end
      $display("link rise: the last of %0d reserves granted %0d cycles after the rise", VCS,
               last - rise_cycle);
    end

    // One arrival on an otherwise quiet port
    $display("phase: lone arrival");
    measuring = 1'b1;
    reset_measure();
    slot_events(0, -1);
    wait_cycles(40);
    check(granted_events == 1, $sformatf("lone arrival: %0d credits granted, want 1",
                                         granted_events));
    check(worst <= LATENCY_LIMIT, $sformatf("lone arrival: granted after %0d cycles, limit %0d",
                                            worst, LATENCY_LIMIT));
    $display("lone arrival: granted after %0d cycles", worst);

    // One arrival per slot, each on the next VC, so one VC at a time is owed
    $display("phase: arrivals on every VC in turn");
    reset_measure();
    for (int vc = 1; vc < VCS; vc++) begin
      slot_events(vc, -1);
    end
    wait_cycles(60);
    check(granted_events == VCS - 1 && pending_total() == 0, $sformatf(
          "arrivals in turn: %0d credits granted, %0d still owed", granted_events, pending_total()));
    check(worst <= LATENCY_LIMIT, $sformatf(
          "arrivals in turn: worst grant after %0d cycles on VC %0d, limit %0d",
          worst, worst_vc, LATENCY_LIMIT));
    $display("arrivals in turn: worst grant after %0d cycles", worst);

    // The full event rate of an input: one arrival and one departure in every
    // slot, on VCs drawn at random. The VCs stay far below their thresholds, so
    // every event earns one credit.
    $display("phase: arrivals and departures on mixed VCs");
    reset_measure();
    events_total = 0;
    for (int slot = 0; slot < MIXED_SLOTS; slot++) begin
      int take_on;
      int release_on;
      take_on = int'($urandom_range(VCS - 1));
      while (outstanding[take_on] < 2) begin
        take_on = (take_on + 1) % VCS;
      end
      release_on = int'($urandom_range(VCS - 1));
      for (int step = 0; step < VCS && held[release_on] == 0; step++) begin
        release_on = (release_on + 1) % VCS;
      end
      if (held[release_on] == 0) begin
        release_on = -1;
      end
      slot_events(take_on, release_on);
      events_total += 1 + ((release_on >= 0) ? 1 : 0);
    end
    wait_cycles(200);
    check(granted_events == events_total && pending_total() == 0, $sformatf(
          "mixed VCs: %0d credits granted for %0d events, %0d still owed",
          granted_events, events_total, pending_total()));
    $display("mixed VCs: %0d events, worst grant after %0d cycles on VC %0d, %0d later than %0d",
             events_total, worst, worst_vc, late_count, LATENCY_LIMIT);
    check(worst <= LATENCY_LIMIT, $sformatf(
          "mixed VCs: worst grant after %0d cycles on VC %0d, limit %0d (%0d of %0d late)",
          worst, worst_vc, LATENCY_LIMIT, late_count, events_total));

    $display("%0d passed, %0d failed", pass_count, fail_count);
    if (fail_count != 0) begin
      $fatal(1, "tb_ibuf_credit_latency: %0d checks failed", fail_count);
    end
    $finish;
  end

endmodule
