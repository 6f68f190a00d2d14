// Scheduler tests for registered accepts, the select delay and the registered free records.

  // SELECT MONITOR
  // A second check of xb_sel against deq, kept apart from the model ibuf, that also counts
  // the selects it has compared at each iteration count.
  localparam int SELECT_HISTORY = GR_DEQ_LAT + 1;

  int deq_history[SELECT_HISTORY][P];  // input that dequeued for each output, newest first
  longint selects_checked[NE+1];
  int select_mismatches;
  longint double_takes;
  longint slots_seen;
  longint slots_busy[P];

  function automatic void clear_select_monitor();
    for (int n = 0; n <= NE; n++) begin
      selects_checked[n] = 0;
    end
    select_mismatches = 0;
    double_takes      = 0;
    slots_seen        = 0;
    for (int o = 0; o < P; o++) begin
      slots_busy[o] = 0;
    end
  endfunction

  function automatic void select_mismatch(string text);
    select_mismatches++;
    if (select_mismatches <= 5) begin
      $display("ERROR %0t %s: select monitor: %s", $time, test_name, text);
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < SELECT_HISTORY; k++) begin
        for (int o = 0; o < P; o++) begin
          deq_history[k][o] = -1;
        end
      end
    end else begin
      int taken[P];

      // Selects due from the dequeues GR_DEQ_LAT and GR_DEQ_LAT + 1 cycles back
      for (int o = 0; o < P; o++) begin
        int due;
        due = deq_history[GR_DEQ_LAT-1][o];
        if ((due >= 0) && (deq_history[GR_DEQ_LAT][o] >= 0)) begin
          select_mismatch($sformatf("output %0d dequeued in two cycles in a row", o));
        end
        if (due < 0) begin
          due = deq_history[GR_DEQ_LAT][o];
        end
        if (due >= 0) begin
          if (xb_sel[o].valid && (int'(xb_sel[o].src) == due)) begin
            selects_checked[iterations_now()]++;
          end else begin
            select_mismatch($sformatf(
                            "output %0d expected input %0d, got valid %0b input %0d",
                            o,
                            due,
                            xb_sel[o].valid,
                            xb_sel[o].src
                            ));
          end
        end else if (xb_sel[o].valid) begin
          select_mismatch($sformatf("output %0d select with no dequeue", o));
        end
      end

      // This cycle's dequeues, at most one per output
      for (int o = 0; o < P; o++) begin
        taken[o] = -1;
      end
      for (int i = 0; i < P; i++) begin
        if (deq[i].valid && (int'(deq[i].port) < P)) begin
          if (taken[deq[i].port] >= 0) begin
            double_takes++;
          end
          taken[deq[i].port] = i;
        end
      end
      if (!phase) begin
        slots_seen++;
        for (int o = 0; o < P; o++) begin
          if (taken[o] >= 0) begin
            slots_busy[o]++;
          end
        end
      end
      for (int k = SELECT_HISTORY - 1; k > 0; k--) begin
        deq_history[k] = deq_history[k-1];
      end
      for (int o = 0; o < P; o++) begin
        deq_history[0][o] = taken[o];
      end
    end
  end

  task automatic select_verdicts(int iterations);
    verdict($sformatf("select monitor compared selects at I=%0d", iterations),
            selects_checked[iterations] > 0);
    verdict("select monitor found every select in place", select_mismatches == 0);
    verdict("no output taken twice in a slot", double_takes == 0);
    $display("test %s: %0d selects compared at I=%0d, %0d mismatches", test_name,
             selects_checked[iterations], iterations, select_mismatches);
  endtask

  // SELECT AGREEMENT
  // Random mixed traffic at each iteration count in turn, each from reset.
  task automatic test_select_agreement(int slots);
    for (int iterations = 1; iterations <= NE; iterations++) begin
      start_test($sformatf("select agreement I=%0d", iterations), iterations);
      clear_select_monitor();
      random_traffic(slots, 70);
      drain(slots * 20 + 4000);
      repeat (200) @(posedge clk);
      check_counts_idle();
      select_verdicts(iterations);
      end_test();
    end
  endtask

  // ONE-CELL VOQS TO FEW OUTPUTS
  // Every input keeps one VC of every class towards each of the first outputs at exactly one
  // cell, refilled at random once the VOQ is empty. Most inputs lose at their output in the
  // first iteration, so later iterations of an engine see outputs that an earlier iteration
  // of the same engine has already matched.
  localparam int FEW_OUTPUTS = (P > 2) ? 2 : 1;
  localparam int FEW_SLOTS = 1500;

  task automatic test_few_outputs(int iterations);
    longint busy;
    start_test($sformatf(
               "one-cell VOQs from every input to %0d outputs I=%0d", FEW_OUTPUTS, iterations),
               iterations);
    clear_select_monitor();
    for (int s = 0; s < FEW_SLOTS; s++) begin
      if (s == 100) begin
        slots_seen = 0;
        for (int o = 0; o < P; o++) begin
          slots_busy[o] = 0;
        end
      end
      for (int i = 0; i < P; i++) begin
        for (int o = 0; o < FEW_OUTPUTS; o++) begin
          for (int c = 0; c < C; c++) begin
            int v;
            v = c * VPC + ((i + o + s / 97) % VPC);
            if ((backlog[i][o][v].size() == 0) && (announced[i][o][v].size() == 0) &&
                ($urandom_range(
                    3
                ) != 0)) begin
              link_packet(i, o, v, 1);
            end
          end
        end
      end
      repeat (2) @(posedge clk);
    end
    busy = 0;
    for (int o = 0; o < FEW_OUTPUTS; o++) begin
      busy += slots_busy[o];
    end
    $display("test %s: the loaded outputs were busy in %0d of %0d slots", test_name, busy,
             slots_seen * FEW_OUTPUTS);
    verdict("the loaded outputs matched in most slots", 2 * busy >= slots_seen * FEW_OUTPUTS);
    drain(4000);
    repeat (200) @(posedge clk);
    check_counts_idle();
    select_verdicts(iterations);
    end_test();
  endtask

  // FREE RECORD AROUND A FLUSH
  // A masked output holds admitted cells whose returns are held. One return record is let out
  // so that it reaches the scheduler one cycle before the flush command, in its cycle or one
  // cycle after. A record before the command is applied and then cleared, and the two later
  // ones are dropped. Either way every count of the output is zero two cycles after the
  // command and stays there, and the output admits and balances fresh traffic afterwards.
  localparam int FLUSH_PORT = P / 2 - 1;
  localparam int PROBE_VC = VPC % V;
  localparam int FLUSH_QUIET_CYCLES = 40;

  bit count_watch;  // output FLUSH_PORT checked for a count past capacity every cycle
  int count_wraps;

  always @(posedge clk) begin
    if (rst_n && count_watch) begin
      for (int v = 0; v < V; v++) begin
        if (int'(u_dut.adm_count[FLUSH_PORT][v]) > CAPACITY) begin
          count_wraps++;
          if (count_wraps <= 5) begin
            $display("ERROR %0t %s: output %0d VC %0d admission count %0d past capacity", $time,
                     test_name, FLUSH_PORT, v, u_dut.adm_count[FLUSH_PORT][v]);
          end
        end
      end
    end
  end

  function automatic string offset_name(int offset);
    if (offset < 0) begin
      return "the cycle before";
    end else if (offset == 0) begin
      return "the cycle of";
    end
    return "the cycle after";
  endfunction

  // +free_offset=N, cycles from the flush command to the record (-1, 0 or 1)
  function automatic int free_offset_arg();
    int offset;
    if (!$value$plusargs("free_offset=%d", offset)) begin
      $fatal(1, "+free_offset is missing");
    end
    if ((offset < -1) || (offset > 1)) begin
      $fatal(1, "+free_offset=%0d is outside -1 to 1", offset);
    end
    return offset;
  endfunction

  task automatic test_flush_free(int iterations, int offset);
    int count_before [V];
    int expected     [V];
    int piece;
    int busy_seen;
    bit ok;
    bit zero;
    bit probe_queued;
    start_test($sformatf(
               "free record in %s the flush command I=%0d", offset_name(offset), iterations),
               iterations);
    clear_select_monitor();
    count_watch = 1'b0;
    count_wraps = 0;
    for (int v = 0; v < V; v++) begin
      free_hold[FLUSH_PORT][v] = 1'b1;
    end

    // Admitted cells at the output, returns held
    for (int i = 0; i < P; i++) begin
      if (i != FLUSH_PORT) begin
        link_packet(i, FLUSH_PORT, PROBE_VC, 1 + (i % 3));
        link_packet(i, FLUSH_PORT, (i * VPC + 2) % V, random_size());
      end
    end
    fork
      random_traffic(600, 40);
      begin
        repeat (600) @(posedge clk);
        quiet_port[FLUSH_PORT] = 1'b1;
        repeat (20) @(posedge clk);
        cfg.port_en[FLUSH_PORT] = 1'b0;
        disabled_at[FLUSH_PORT] = cycle;
        repeat (GR_DRAIN_CYCLES) @(posedge clk);

        probe_queued = 1'b0;
        for (int k = 0; k < free_queue[FLUSH_PORT].size(); k++) begin
          probe_queued |= (free_queue[FLUSH_PORT][k].vc == PROBE_VC);
        end
        verdict("a held return is queued on the probe VC", probe_queued);

        // Negedge k comes before posedge k. The command is sampled at posedge 3, the record
        // at posedge 3 + offset, so the model obuf sends it from posedge 2 + offset.
        piece = 0;
        busy_seen = -1;
        for (int k = 0; k <= 5 + FLUSH_QUIET_CYCLES; k++) begin
          @(negedge clk);
          if (k == 2 + offset) begin
            for (int v = 0; v < V; v++) begin
              count_before[v] = occupancy[FLUSH_PORT][v];
            end
            free_hold[FLUSH_PORT][PROBE_VC] = 1'b0;
          end
          if (k == 3 + offset) begin
            free_hold[FLUSH_PORT][PROBE_VC] = 1'b1;
            piece = count_before[PROBE_VC] - occupancy[FLUSH_PORT][PROBE_VC];
          end
          if (k == 3) begin
            fl_cmd.valid = 1'b1;
            fl_cmd.port  = port_t'(FLUSH_PORT);
          end
          if (k == 4) begin
            fl_cmd = '0;

            // Cycle after the command: only a record from before it is in the counts
            ok = 1'b1;
            for (int v = 0; v < V; v++) begin
              expected[v] = count_before[v];
              if ((v == PROBE_VC) && (offset < 0)) begin
                expected[v] -= piece;
              end
              if (int'(u_dut.adm_count[FLUSH_PORT][v]) != expected[v]) begin
                ok = 1'b0;
                $display(
                    "%s: VC %0d admission count %0d in the cycle after the command, expected %0d",
                    test_name, v, u_dut.adm_count[FLUSH_PORT][v], expected[v]);
              end
            end
            verdict($sformatf(
                    "record in %s the command %s",
                    offset_name(
                        offset
                    ),
                    (offset < 0) ? "applied" : "dropped"
                    ), ok);
          end
          if ((k >= 4) && (k <= 5) && fl_busy && (busy_seen < 0)) begin
            busy_seen = k - 3;
          end
          if (k == 5) begin
            flush_model(FLUSH_PORT);
            count_watch = 1'b1;
            zero = 1'b1;
          end
          if (k >= 5) begin
            for (int v = 0; v < V; v++) begin
              if (u_dut.adm_count[FLUSH_PORT][v] != '0) begin
                if (zero) begin
                  $display("%s: VC %0d admission count %0d, %0d cycles after the command",
                           test_name, v, u_dut.adm_count[FLUSH_PORT][v], k - 3);
                end
                zero = 1'b0;
              end
            end
          end
        end
        $display("test %s: record of %0d cells on VC %0d, count %0d before it", test_name, piece,
                 PROBE_VC, count_before[PROBE_VC]);
        verdict("piece of the record taken off the model obuf", piece > 0);
        verdict("busy within two cycles of the command", busy_seen > 0);
        verdict($sformatf(
                "counts of the output zero from two cycles after the command for %0d cycles",
                FLUSH_QUIET_CYCLES + 1
                ), zero);
        for (int v = 0; v < V; v++) begin
          free_hold[FLUSH_PORT][v] = 1'b0;
        end
        cfg.port_en[FLUSH_PORT] = 1'b1;
        quiet_port[FLUSH_PORT]  = 1'b0;
      end
    join

    // Fresh traffic to the flushed output
    for (int round = 0; round < 4; round++) begin
      for (int i = 0; i < P; i++) begin
        link_packet(i, FLUSH_PORT, (round * VPC + i) % V, random_size());
      end
    end
    random_traffic(400, 40);
    drain(40000);
    repeat (200) @(posedge clk);
    check_counts_idle();
    count_watch = 1'b0;
    verdict("no count of the flushed output past capacity or below zero", count_wraps == 0);
    select_verdicts(iterations);
    end_test();
  endtask
