// Unit testbench for gr_ibuf_credit with a link partner across a long credit round trip.
`include "gr_typedef.svh"

`ifndef TB_CFG
`define TB_CFG GR_CFG_FULL
`endif

module tb_ibuf_credit;

  import gr_pkg::*;

  localparam gr_cfg_t CFG = gr_pkg::`TB_CFG;
  localparam int VCS = gr_vcs(CFG);
  localparam int VPC = CFG.vcs_per_class;
  localparam int RESERVE = CFG.vc_reserve;
  localparam int CAPACITY = CFG.ibuf_cells;
  localparam int POOL = CAPACITY - VCS * RESERVE;
  localparam int COUNT_W = gr_ibuf_count_w(CFG);
  localparam int HALF_TRIP = 128;  // grant to sender, and cell to buffer
  localparam int STAY = 40;  // cycles a cell spends in the buffer
  localparam int BUSY_VC = 4;
  localparam int FILL_VCS = 3 * VPC;  // VCs of the first three classes fill the pool
  localparam int SIDE_VC = VCS - 1;  // sends a few cells that stay until fenced
  localparam int SIDE_CELLS = 10;
  localparam int PROBE_VC = VCS - 2;  // sends through a held buffer below its reserve
  localparam int PROBE_CELLS = 2 * RESERVE + 8;
  localparam int GRANT_SLACK = GR_CRD_MAX + 6;  // one merged record and a few cells
  localparam int SHRINK_GRACE = 12;  // grants decided before a shrink may still appear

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
  logic                   recycle_valid;
  logic     [GR_VC_W-1:0] recycle_vc;
  logic                   fence_valid;
  logic     [GR_VC_W-1:0] fence_vc;
  logic     [COUNT_W-1:0] fence_cells;
  logic                   lost_free;
  logic                   restore;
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
      .recycle_valid (recycle_valid),
      .recycle_vc    (recycle_vc),
      .fence_valid   (fence_valid),
      .fence_vc      (fence_vc),
      .fence_cells   (fence_cells),
      .lost_free     (lost_free),
      .restore       (restore),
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

  // PARTNER AND BUFFER MODEL
  typedef struct {
    longint due;
    int     vc;
    int     count;
  } event_t;

  event_t grant_wire[$];  // grants on their way to the sender
  event_t cell_wire[$];  // cells on their way to the buffer
  event_t in_buffer[$];  // cells held, in departure order
  event_t probe_buffer[$];  // probe cells, which leave even while others are held
  int sender[VCS];  // credits the sender holds
  int held[VCS];  // cells held, seen at the ports
  int outstanding[VCS];  // credits granted and neither used nor given back
  int granted[VCS];  // credits granted since the last link rise
  int held_at_rise[VCS];
  bit sending;
  longint cycle;
  longint takes;
  int departures;
  int release_pending_vc;
  int release_pending_count;
  int out_of_use;  // fenced and lost cells, which shrink the pool
  int debt;  // cells lost while every free cell was promised, not yet paid back
  int grants_in_debt;
  int side_to_send;
  int probe_to_send;
  bit filling;
  int fill_turn;
  bit holding;  // cells stay in the buffer
  bit probe_holding;  // probe cells stay as well
  int shrink_age;
  bit shrunk;
  int shared_before;

  function automatic int shared_use(int vc);
    int used;
    used = held[vc] + outstanding[vc] - RESERVE;
    return (used > 0) ? used : 0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      take_valid    <= 1'b0;
      release_valid <= 1'b0;
      recycle_valid <= 1'b0;
      crd_release   <= '0;
    end else begin
      int total_shared;
      int total_used;

      // Events seen at the DUT ports in this cycle
      if (crd_grant.valid) begin
        if (debt > 0) begin
          grants_in_debt++;
        end
        check(crd_enable, "grant while credits are disabled");
        check(crd_grant.count >= 1 && crd_grant.count <= 16, "grant count out of range");
        outstanding[crd_grant.vc] += int'(crd_grant.count);
        granted[crd_grant.vc] += int'(crd_grant.count);
        grant_wire.push_back('{cycle + HALF_TRIP, int'(crd_grant.vc), int'(crd_grant.count)});
      end
      if (take_valid) begin
        outstanding[take_vc]--;
        held[take_vc]++;
        takes++;
      end
      if (release_valid) begin
        held[release_vc]--;
        departures++;
      end
      if (recycle_valid) begin
        held[recycle_vc]--;
        departures++;
      end
      if (crd_release.valid) begin
        outstanding[crd_release.vc] -= int'(crd_release.count);
      end
      if (release_valid) begin
        debt = (debt > 0) ? debt - 1 : 0;
      end
      if (recycle_valid) begin
        debt = (debt > 0) ? debt - 1 : 0;
      end
      if (crd_release.valid && crd_enable) begin
        debt = (debt > int'(crd_release.count)) ? debt - int'(crd_release.count) : 0;
      end
      if (fence_valid) begin
        held[fence_vc] -= int'(fence_cells);
        out_of_use += int'(fence_cells);
      end
      if (lost_free) begin
        int unpromised;
        unpromised = CAPACITY - out_of_use;
        for (int vc = 0; vc < VCS; vc++) begin
          unpromised -= held[vc] + outstanding[vc];
        end
        if (unpromised <= 0) begin
          debt++;
        end
        out_of_use++;
      end
      if (fence_valid || lost_free) begin
        shrink_age = 0;
        shrunk     = 1'b1;
      end else if (shrink_age < SHRINK_GRACE) begin
        shrink_age++;
      end
      if (restore) begin
        out_of_use = 0;
      end
      if (!crd_enable) begin
        for (int vc = 0; vc < VCS; vc++) begin
          outstanding[vc] = 0;
        end
        debt = 0;
      end

      // The shared rules, checked against what the ports show. A shrink near a full pool
      // can leave the shared use above the pool, which must then never grow.
      total_shared = 0;
      total_used   = out_of_use;
      for (int vc = 0; vc < VCS; vc++) begin
        check(outstanding[vc] >= 0, $sformatf("VC %0d used more credits than granted", vc));
        total_shared += shared_use(vc);
        total_used += held[vc] + outstanding[vc];
      end
      check(total_used <= CAPACITY + debt, $sformatf(
            "%0d cells held, granted or out of use in a buffer of %0d with a debt of %0d",
            total_used,
            CAPACITY,
            debt
            ));
      if (total_shared > POOL - out_of_use) begin
        check(shrunk, $sformatf(
              "shared use %0d above the pool of %0d", total_shared, POOL - out_of_use));
        check(shrink_age < SHRINK_GRACE || total_shared <= shared_before, $sformatf(
              "shared use grew to %0d above the pool of %0d", total_shared, POOL - out_of_use));
      end else begin
        for (int vc = 0; vc < VCS; vc++) begin
          int code;
          code = int'(cfg.ibuf_alpha[vc/VPC]);
          check(8 * shared_use(vc) <= ((POOL - out_of_use - total_shared + GRANT_SLACK) << code),
                $sformatf(
                "VC %0d shared use %0d above alpha code %0d times %0d free",
                vc,
                shared_use(
                    vc
                ),
                code,
                POOL - out_of_use - total_shared
                ));
        end
      end
      shared_before = total_shared;

      // Sender: one cell per slot on the busy VC while it holds a credit
      while (grant_wire.size() > 0 && grant_wire[0].due <= cycle) begin
        event_t grant;
        grant = grant_wire.pop_front();
        if (crd_enable) begin
          sender[grant.vc] += grant.count;
        end
      end
      if (sending && crd_enable && !phase_q && sender[BUSY_VC] > 0) begin
        sender[BUSY_VC]--;
        cell_wire.push_back('{cycle + HALF_TRIP, BUSY_VC, 1});
      end
      if (side_to_send > 0 && crd_enable && phase_q && sender[SIDE_VC] > 0) begin
        sender[SIDE_VC]--;
        side_to_send--;
        cell_wire.push_back('{cycle + HALF_TRIP, SIDE_VC, 1});
      end
      if (probe_to_send > 0 && crd_enable && !phase_q && sender[PROBE_VC] > 0) begin
        sender[PROBE_VC]--;
        probe_to_send--;
        cell_wire.push_back('{cycle + HALF_TRIP, PROBE_VC, 1});
      end
      if (filling && crd_enable) begin
        for (int step = 0; step < FILL_VCS; step++) begin
          int vc;
          vc = (fill_turn + step) % FILL_VCS;
          if (sender[vc] > 0) begin
            sender[vc]--;
            cell_wire.push_back('{cycle + HALF_TRIP, vc, 1});
            fill_turn = vc + 1;
            break;
          end
        end
      end

      // Buffer: cells arrive after the trip and leave after their stay, one a cycle
      take_valid <= 1'b0;
      if (cell_wire.size() > 0 && cell_wire[0].due <= cycle) begin
        event_t item;
        item = cell_wire.pop_front();
        take_valid <= 1'b1;
        take_vc    <= GR_VC_W'(item.vc);
        // Cells of the side VC stay until the test fences them
        if (item.vc == PROBE_VC) begin
          probe_buffer.push_back('{cycle + STAY, item.vc, 1});
        end else begin
          in_buffer.push_back('{(item.vc == SIDE_VC) ? 64'h7fff_ffff_ffff : cycle + STAY, item.vc, 1
                              });
        end
      end
      release_valid <= 1'b0;
      recycle_valid <= 1'b0;
      if (!holding && in_buffer.size() > 0 && in_buffer[0].due <= cycle) begin
        event_t item;
        item = in_buffer.pop_front();
        if (departures % 5 == 4) begin
          recycle_valid <= 1'b1;
          recycle_vc    <= GR_VC_W'(item.vc);
        end else begin
          release_valid <= 1'b1;
          release_vc    <= GR_VC_W'(item.vc);
        end
      end else if (!probe_holding && probe_buffer.size() > 0 && probe_buffer[0].due <= cycle) begin
        event_t item;
        item = probe_buffer.pop_front();
        release_valid <= 1'b1;
        release_vc    <= GR_VC_W'(item.vc);
      end

      // Sender gives back credits when asked to
      crd_release <= '0;
      if (release_pending_count > 0) begin
        int count;
        count = (release_pending_count > 16) ? 16 : release_pending_count;
        crd_release.valid <= 1'b1;
        crd_release.vc    <= GR_VC_W'(release_pending_vc);
        crd_release.count <= GR_CRD_COUNT_W'(count);
        sender[release_pending_vc] -= count;
        release_pending_count -= count;
      end
      cycle++;
    end
  end

  // SCENARIO STEPS
  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic link_up();
    @(negedge clk);
    for (int vc = 0; vc < VCS; vc++) begin
      granted[vc]      = 0;
      held_at_rise[vc] = held[vc];
    end
    crd_enable = 1'b1;
  endtask

  task automatic link_down();
    @(negedge clk);
    crd_enable = 1'b0;
    grant_wire.delete();
    cell_wire.delete();
    for (int vc = 0; vc < VCS; vc++) begin
      sender[vc] = 0;
    end
  endtask

  // The reserve is granted at each rise, less the cells still held.
  task automatic check_reserves(string when);
    for (int vc = 0; vc < VCS; vc++) begin
      if (vc != BUSY_VC || !sending) begin
        int want;
        want = RESERVE - held_at_rise[vc];
        check(granted[vc] == want && outstanding[vc] + held[vc] == RESERVE, $sformatf(
              "%s: VC %0d granted %0d and holds %0d credits and %0d cells, want %0d granted",
              when,
              vc,
              granted[vc],
              outstanding[vc],
              held[vc],
              want
              ));
      end
    end
  endtask

  task automatic measure_rate(string when);
    longint start;
    real    rate;
    wait_cycles(4000);
    start = takes;
    wait_cycles(10000);
    rate = real'(takes - start) / 5000.0;
    $display("%s: %0.4f cells per slot on VC %0d", when, rate, BUSY_VC);
    check(rate >= 0.999, $sformatf("%s: %0.4f cells per slot, not line rate", when, rate));
  endtask

  task automatic drain_and_release();
    sending = 1'b0;
    wait_cycles(2 * HALF_TRIP + STAY + 200);
    check(in_buffer.size() == 0 && cell_wire.size() == 0, "traffic drained");
    @(negedge clk);
    release_pending_vc    = BUSY_VC;
    release_pending_count = sender[BUSY_VC] - RESERVE;
    check(release_pending_count >= 0, "sender holds at least its reserve after draining");
    $display("sender gives back %0d credits of VC %0d", release_pending_count, BUSY_VC);
    wait_cycles(100);
    check(
        int'(credit_count) == VCS * RESERVE && int'(occupied_count) == 0 &&
              int'(free_count) == CAPACITY - VCS * RESERVE - out_of_use,
        $sformatf(
        "after the release: %0d credits, %0d held, %0d free",
        credit_count,
        occupied_count,
        free_count
        ));
    for (int vc = 0; vc < VCS; vc++) begin
      check(outstanding[vc] == RESERVE && sender[vc] == RESERVE, $sformatf(
            "VC %0d holds %0d credits at the buffer and %0d at the sender after the release",
            vc,
            outstanding[vc],
            sender[vc]
            ));
    end
  endtask

  // The sender gives back count credits of one VC, which the buffer must grant back
  // while they take held + outstanding below the reserve.
  task automatic give_back(int vc, int count);
    @(negedge clk);
    release_pending_vc    = vc;
    release_pending_count = count;
    while (release_pending_count > 0) @(negedge clk);
  endtask

  task automatic check_topped_up(string when, int vc, int granted_before, int want);
    check(granted[vc] - granted_before == want && outstanding[vc] + held[vc] == RESERVE, $sformatf(
          "%s: VC %0d granted %0d back, want %0d, and holds %0d credits and %0d cells",
          when,
          vc,
          granted[vc] - granted_before,
          want,
          outstanding[vc],
          held[vc]
          ));
  endtask

  // Cells of one VC still in the buffer leave use in one fence.
  task automatic fence_held(int vc);
    int count;
    @(negedge clk);
    count = 0;
    for (int index = in_buffer.size() - 1; index >= 0; index--) begin
      if (in_buffer[index].vc == vc) begin
        in_buffer.delete(index);
        count++;
      end
    end
    fence_valid = 1'b1;
    fence_vc    = GR_VC_W'(vc);
    fence_cells = COUNT_W'(count);
    @(negedge clk);
    fence_valid = 1'b0;
    fence_cells = '0;
  endtask

  task automatic fence_side();
    fence_held(SIDE_VC);
  endtask

  // The side VC sends cells that stay held, and spare is what it holds beyond its reserve.
  task automatic send_side(int cells, output int spare);
    side_to_send = cells;
    wait_cycles(2 * HALF_TRIP + 4 * cells + 50);
    check(held[SIDE_VC] == cells, $sformatf(
          "side VC holds %0d cells, want %0d", held[SIDE_VC], cells));
    spare = sender[SIDE_VC] - (RESERVE - held[SIDE_VC]);
  endtask

  // The probe VC sends more cells than its reserve, which only its own departures can
  // pay for, and must end holding its reserve.
  task automatic send_probe(string when);
    int wait_cycles;
    probe_to_send = PROBE_CELLS;
    wait_cycles   = 0;
    while ((probe_to_send > 0 || sender[PROBE_VC] < RESERVE)
        && wait_cycles < 8 * (2 * HALF_TRIP + STAY)) begin
      @(posedge clk);
      wait_cycles++;
    end
    check(
        probe_to_send == 0 && sender[PROBE_VC] == RESERVE && outstanding[PROBE_VC] == RESERVE
          && held[PROBE_VC] == 0,
        $sformatf(
        "%s: VC %0d sent %0d of %0d cells and holds %0d credits and %0d cells",
        when,
        PROBE_VC,
        PROBE_CELLS - probe_to_send,
        PROBE_CELLS,
        outstanding[PROBE_VC],
        held[PROBE_VC]
        ));
    probe_to_send = 0;
  endtask

  task automatic check_idle_reserves(string when);
    for (int vc = 0; vc < VCS; vc++) begin
      check(outstanding[vc] == RESERVE && held[vc] == 0, $sformatf(
            "%s: idle VC %0d holds %0d credits and %0d cells", when, vc, outstanding[vc], held[vc]
            ));
    end
  endtask

  task automatic check_free(string when);
    check(
        int'(credit_count) == VCS * RESERVE && int'(occupied_count) == 0 &&
            int'(free_count) == CAPACITY - VCS * RESERVE - out_of_use,
        $sformatf(
        "%s: %0d credits, %0d held, %0d free with %0d out of use",
        when,
        credit_count,
        occupied_count,
        free_count,
        out_of_use
        ));
  endtask

  task automatic restore_with_link_down();
    link_down();
    wait_cycles(4);
    @(negedge clk);
    restore = 1'b1;
    @(negedge clk);
    restore = 1'b0;
    wait_cycles(4);
  endtask

  function automatic int shared_total();
    int total;
    total = 0;
    for (int vc = 0; vc < VCS; vc++) begin
      total += shared_use(vc);
    end
    return total;
  endfunction

  // The fill VCs send at the largest alpha while no cell leaves, until grants stop for a
  // round trip, and then every cell on the wire arrives. With nine VCs the alpha limit
  // stops them only once the free shared space is below the grant margin.
  task automatic fill_pool();
    int quiet;
    holding = 1'b1;
    for (int cls = 0; cls < FILL_VCS / VPC; cls++) begin
      cfg.ibuf_alpha[cls] = 3'd7;
    end
    filling = 1'b1;
    quiet   = 0;
    while (quiet < 2 * HALF_TRIP + 100) begin
      @(posedge clk);
      quiet = crd_grant.valid ? 0 : quiet + 1;
    end
    filling = 1'b0;
    wait_cycles(2 * HALF_TRIP + 50);
  endtask

  // Cells leave again, and the fill VCs give back all but their reserves.
  task automatic empty_pool();
    holding = 1'b0;
    wait_cycles(2 * CAPACITY + 2 * HALF_TRIP);
    check(in_buffer.size() == 0 && cell_wire.size() == 0, "filled pool drained");
    for (int vc = 0; vc < FILL_VCS; vc++) begin
      if (sender[vc] > RESERVE) begin
        give_back(vc, sender[vc] - RESERVE);
      end
    end
    for (int cls = 0; cls < FILL_VCS / VPC; cls++) begin
      cfg.ibuf_alpha[cls] = GR_ALPHA_ONE;
    end
    wait_cycles(100);
    check_idle_reserves("after the pool emptied");
  endtask

  // Free cells are lost one at a time at a full pool until every free cell is promised,
  // and then once more. The count must not wrap, no credit may be granted until the debt
  // is paid, and the first freed cell must pay it. That cell is a probe cell below its VC's
  // reserve, which would otherwise earn its credit during the reserve hold.
  task automatic lose_at_zero();
    int losses;
    int model_free;
    int probe_granted;
    probe_holding = 1'b1;
    probe_to_send = 1;
    wait_cycles(3 * HALF_TRIP + 50);
    check(grant_wire.size() == 0, "no grant on its way to the sender");
    if (sender[PROBE_VC] > RESERVE - 1) begin
      give_back(PROBE_VC, sender[PROBE_VC] - (RESERVE - 1));
    end
    wait_cycles(10);
    check(held[PROBE_VC] == 1 && outstanding[PROBE_VC] == RESERVE - 1, $sformatf(
          "probe VC holds %0d cells and %0d credits, want 1 and %0d",
          held[PROBE_VC],
          outstanding[PROBE_VC],
          RESERVE - 1
          ));
    fill_pool();
    losses = 0;
    while (free_count != '0 && losses < CAPACITY) begin
      @(negedge clk);
      lost_free = 1'b1;
      @(negedge clk);
      lost_free = 1'b0;
      losses++;
      wait_cycles(6);
    end
    $display("free count at zero after %0d lost cells, %0d credits outstanding", losses,
             credit_count);
    check(free_count == '0, "free count reaches zero");
    check(debt == 0, "no debt before the last loss");
    @(negedge clk);
    lost_free = 1'b1;
    @(negedge clk);
    lost_free = 1'b0;
    wait_cycles(20);
    check(debt == 1, $sformatf("one cell owed after the loss at zero, model has %0d", debt));
    model_free = CAPACITY - out_of_use;
    for (int vc = 0; vc < VCS; vc++) begin
      model_free -= held[vc] + outstanding[vc];
    end
    check(int'(free_count) == ((model_free > 0) ? model_free : 0), $sformatf(
          "free count %0d after the loss at zero, want %0d", free_count, model_free));
    check(int'(free_count) <= CAPACITY, $sformatf("free count wrapped to %0d", free_count));
    wait_cycles(100);
    check(grants_in_debt == 0, $sformatf("%0d grants while a cell is owed", grants_in_debt));

    // The probe cell pays the debt and earns nothing
    probe_granted = granted[PROBE_VC];
    probe_holding = 1'b0;
    while (debt != 0) @(posedge clk);
    wait_cycles(20);
    check(held[PROBE_VC] == 0, "probe cell left");
    check(granted[PROBE_VC] == probe_granted, $sformatf(
          "the probe cell that paid the debt earned %0d credits", granted[PROBE_VC] - probe_granted
          ));
    check(grants_in_debt == 0, $sformatf("%0d grants before the debt was paid", grants_in_debt));
    holding = 1'b0;
    empty_pool();
    check_free("after the debt was paid");
    restore_with_link_down();
    link_up();
    wait_cycles(100);
    check_reserves("after the restore");
    check_free("after the restore");
  endtask

  task automatic finish();
    $display("%0d passed, %0d failed", pass_count, fail_count);
    if (fail_count != 0) begin
      $fatal(1, "tb_ibuf_credit: %0d checks failed", fail_count);
    end
    $finish;
  endtask

  // WATCHDOG
  initial begin
    #5_000_000;
    $display("%0d passed, %0d failed", pass_count, fail_count + 1);
    $fatal(1, "watchdog: the test did not finish");
  end

  initial begin
    cfg                   = '0;
    crd_enable            = 1'b0;
    sending               = 1'b0;
    cycle                 = 0;
    takes                 = 0;
    departures            = 0;
    release_pending_count = 0;
    release_pending_vc    = 0;
    out_of_use            = 0;
    debt                  = 0;
    grants_in_debt        = 0;
    side_to_send          = 0;
    probe_to_send         = 0;
    filling               = 1'b0;
    fill_turn             = 0;
    holding               = 1'b0;
    probe_holding         = 1'b0;
    shrink_age            = SHRINK_GRACE;
    shrunk                = 1'b0;
    shared_before         = 0;
    restore               = 1'b0;
    fence_valid           = 1'b0;
    fence_vc              = '0;
    fence_cells           = '0;
    lost_free             = 1'b0;
    for (int cls = 0; cls < CFG.classes; cls++) begin
      cfg.ibuf_alpha[cls] = GR_ALPHA_ONE;
    end
    for (int vc = 0; vc < VCS; vc++) begin
      sender[vc]      = 0;
      held[vc]        = 0;
      outstanding[vc] = 0;
    end
    wait_cycles(4);
    rst_n = 1'b1;
    wait_cycles(4);

    // Reserves at link-up
    $display("phase: reserves");
    link_up();
    wait_cycles(100);
    check_reserves("link up");
    check(int'(credit_count) == VCS * RESERVE, "credit count after the reserves");

    if ($test$plusargs("lost_at_zero")) begin
      $display("phase: free cell lost at a free count of zero");
      lose_at_zero();
      finish();
    end

    // One VC at line rate over the long round trip while eleven stay idle
    $display("phase: line rate");
    sending = 1'b1;
    if (RESERVE + POOL / 2 - GRANT_SLACK >= 2 * HALF_TRIP / 2 + STAY / 2) begin
      measure_rate("line rate");
    end else begin
      wait_cycles(14000);
      $display("line rate not checked: the pool of %0d cells is below the round trip", POOL);
    end
    check_reserves("under load");
    $display("VC %0d: %0d credits outstanding, %0d cells held", BUSY_VC, outstanding[BUSY_VC],
             held[BUSY_VC]);
    check(outstanding[BUSY_VC] + held[BUSY_VC] > RESERVE, "busy VC never went above its reserve");

    // The sender gives back what it no longer needs
    $display("phase: release");
    drain_and_release();
    wait_cycles(200);
    check(int'(credit_count) == VCS * RESERVE, "no grants follow a release on an idle VC");

    // Link drop in the middle of traffic, then traffic again
    $display("phase: link drop");
    sending = 1'b1;
    wait_cycles(3000);
    link_down();
    wait_cycles(2);
    check(int'(credit_count) == 0, "credits voided by the link drop");
    wait_cycles(30);
    link_up();
    wait_cycles(100);
    check_reserves("after the link drop");
    if (RESERVE + POOL / 2 - GRANT_SLACK >= 2 * HALF_TRIP / 2 + STAY / 2) begin
      measure_rate("line rate after the link drop");
    end
    drain_and_release();
    check(int'(free_count) + int'(occupied_count) + int'(credit_count) == CAPACITY,
          "free, held and outstanding add up to the buffer");

    // A release below the reserve is granted back within a few cycles
    $display("phase: release below the reserve");
    for (int round = 0; round < 2; round++) begin
      int vc;
      int count;
      int granted_start;
      vc            = 2 + round;
      count         = (round == 0) ? RESERVE : 5;
      granted_start = granted[vc];
      give_back(vc, count);
      wait_cycles(10);
      check_topped_up("release below the reserve", vc, granted_start, count);
    end
    wait_cycles(300);
    check_idle_reserves("after releases below the reserve");
    check_free("after releases below the reserve");

    // Held cells that leave use: the VC keeps its reserve and the pool shrinks
    $display("phase: fence");
    begin
      int granted_start;
      int count;
      send_side(SIDE_CELLS, count);
      check(count > 0, "side VC earned shared credits for its cells");
      give_back(SIDE_VC, count);
      wait_cycles(10);
      granted_start = granted[SIDE_VC];
      check(outstanding[SIDE_VC] + held[SIDE_VC] == RESERVE, $sformatf(
            "side VC holds %0d credits and %0d cells before the fence",
            outstanding[SIDE_VC],
            held[SIDE_VC]
            ));
      fence_side();
      wait_cycles(10);
      check_topped_up("fence", SIDE_VC, granted_start, SIDE_CELLS);
      check(out_of_use == SIDE_CELLS, "fenced cells counted out of use");
      wait_cycles(300);
      check_free("after the fence");
    end

    // Free cells that leave use shrink the free count and earn nothing
    $display("phase: lost free cells");
    for (int lost = 0; lost < 3; lost++) begin
      @(negedge clk);
      lost_free = 1'b1;
      @(negedge clk);
      lost_free = 1'b0;
      wait_cycles(lost * 7);
    end
    wait_cycles(50);
    check_idle_reserves("after lost free cells");
    check_free("after lost free cells");

    // Traffic runs on over the smaller pool
    $display("phase: traffic after cells left use");
    sending = 1'b1;
    if (RESERVE + (POOL - out_of_use) / 2 - GRANT_SLACK >= 2 * HALF_TRIP / 2 + STAY / 2) begin
      measure_rate("line rate with cells out of use");
    end else begin
      wait_cycles(14000);
    end
    drain_and_release();
    check(int'(free_count) + int'(occupied_count) + int'(credit_count) + out_of_use == CAPACITY,
          "free, held, outstanding and out of use add up to the buffer");

    // A fence of a whole reserve while the pool is nearly full leaves the shared use above
    // the smaller pool. The fenced VC keeps its reserve, but it is granted only once the
    // other VCs' cells have left.
    $display("phase: fence at a full pool");
    begin
      int granted_start;
      int count;
      send_side(RESERVE, count);
      if (count > 0) begin
        give_back(SIDE_VC, count);
      end
      wait_cycles(10);
      fill_pool();
      $display("pool filled: %0d shared cells of %0d, %0d free", shared_total(), POOL - out_of_use,
               free_count);
      check(shared_total() > POOL - out_of_use - RESERVE, $sformatf(
            "pool not full enough for the test: %0d shared cells of %0d",
            shared_total(),
            POOL - out_of_use
            ));
      granted_start = granted[SIDE_VC];
      fence_side();
      wait_cycles(30);
      check(shared_total() > POOL - out_of_use, "the fence left the shared use within the pool");
      check(granted[SIDE_VC] == granted_start, $sformatf(
            "VC %0d granted %0d credits while the shared use is above the pool",
            SIDE_VC,
            granted[SIDE_VC] - granted_start
            ));

      // Departures below the reserve pay for their own credits, so another VC keeps
      // sending while the shared use stays above the pool.
      send_probe("probe over an overdrawn pool");
      check(shared_total() > POOL - out_of_use, "the probe left the shared use within the pool");
      check(granted[SIDE_VC] == granted_start, $sformatf(
            "VC %0d granted %0d credits during the probe", SIDE_VC, granted[SIDE_VC] - granted_start
            ));
      empty_pool();
      check_topped_up("fence at a full pool", SIDE_VC, granted_start, RESERVE);
      check_free("after a fence at a full pool");
    end

    // Reinitialization brings every cell out of use back, so the whole pool can be filled.
    $display("phase: restore");
    restore_with_link_down();
    check(int'(free_count) == CAPACITY && int'(occupied_count) == 0 && int'(credit_count) == 0,
          $sformatf(
          "after the restore with credits off: %0d free, %0d held, %0d credits",
          free_count,
          occupied_count,
          credit_count
          ));
    link_up();
    wait_cycles(100);
    check_reserves("after the restore");
    check_free("after the restore");
    fill_pool();
    $display("pool filled after the restore: %0d shared cells of %0d", shared_total(), POOL);
    check(shared_total() > POOL - RESERVE, $sformatf(
          "only %0d shared cells of the whole pool of %0d after the restore", shared_total(), POOL
          ));
    empty_pool();
    check_free("after the restore and a full pool");

    // More cells out of use than the pool leave too few cells for every reserve. No
    // credit may be promised beyond the free cells, and VCs with no cells out of use
    // still send on their own departures.
    $display("phase: out of use beyond the pool");
    begin
      int fenced_total;
      fill_pool();
      fenced_total = 0;
      for (int vc = 0; vc < FILL_VCS; vc++) begin
        fenced_total += held[vc];
        fence_held(vc);
      end
      $display("%0d cells out of use with a pool of %0d", out_of_use, POOL);
      check(out_of_use > POOL, "more cells out of use than the pool");
      holding = 1'b0;
      wait_cycles(2 * HALF_TRIP);
      send_probe("probe with the pool used up");
      for (int cls = 0; cls < FILL_VCS / VPC; cls++) begin
        cfg.ibuf_alpha[cls] = GR_ALPHA_ONE;
      end
      check(int'(free_count) + int'(occupied_count) + int'(credit_count) + out_of_use == CAPACITY,
            "free, held, outstanding and out of use add up to the buffer");
    end

    // A reinit returns every cell again.
    restore_with_link_down();
    link_up();
    wait_cycles(100);
    check_reserves("after the second restore");
    check_free("at the end");
    finish();
  end

endmodule
