// Storage arrays on macro tiles and on flops, each against its reference.
module tb_mem;

  localparam int unsigned CHECKS = 10;

  logic clk = 1'b0;
  logic [CHECKS-1:0] done;
  int passed[CHECKS];
  int failed[CHECKS];

  always #5 clk = !clk;

  // SINGLE PORT
  // Four tile rows and two columns with padding, a shallow array on the
  // 64-word macro, a small array on flops, and three tile rows.
  tb_mem_sp_check #(
      .DEPTH(1024),
      .WIDTH(300)
  ) u_sp_deep (
      .clk(clk),
      .done(done[0]),
      .passed(passed[0]),
      .failed(failed[0])
  );
  tb_mem_sp_check #(
      .DEPTH(48),
      .WIDTH(100)
  ) u_sp_shallow (
      .clk(clk),
      .done(done[1]),
      .passed(passed[1]),
      .failed(failed[1])
  );
  tb_mem_sp_check #(
      .DEPTH(16),
      .WIDTH(8)
  ) u_sp_flops (
      .clk(clk),
      .done(done[2]),
      .passed(passed[2]),
      .failed(failed[2])
  );
  tb_mem_sp_check #(
      .DEPTH(768),
      .WIDTH(40)
  ) u_sp_odd (
      .clk   (clk),
      .done  (done[8]),
      .passed(passed[8]),
      .failed(failed[8])
  );

  // ONE READ ONE WRITE
  tb_mem_1r1w_check #(
      .DEPTH(1024),
      .WIDTH(10)
  ) u_rf_deep (
      .clk(clk),
      .done(done[3]),
      .passed(passed[3]),
      .failed(failed[3])
  );
  tb_mem_1r1w_check #(
      .DEPTH(768),
      .WIDTH(22)
  ) u_rf_odd (
      .clk(clk),
      .done(done[4]),
      .passed(passed[4]),
      .failed(failed[4])
  );
  tb_mem_1r1w_check #(
      .DEPTH(48),
      .WIDTH(100)
  ) u_rf_64 (
      .clk(clk),
      .done(done[5]),
      .passed(passed[5]),
      .failed(failed[5])
  );
  tb_mem_1r1w_check #(
      .DEPTH(20),
      .WIDTH(210)
  ) u_rf_32 (
      .clk(clk),
      .done(done[6]),
      .passed(passed[6]),
      .failed(failed[6])
  );
  // Two tile rows and two columns without the read hold
  tb_mem_1r1w_check #(
      .DEPTH(256),
      .WIDTH(70),
      .HOLD (1'b0)
  ) u_rf_no_hold (
      .clk(clk),
      .done(done[9]),
      .passed(passed[9]),
      .failed(failed[9])
  );
  tb_mem_1r1w_check #(
      .DEPTH(16),
      .WIDTH(8)
  ) u_rf_flops (
      .clk(clk),
      .done(done[7]),
      .passed(passed[7]),
      .failed(failed[7])
  );

  initial begin
    int passed_all;
    int failed_all;
    passed_all = 0;
    failed_all = 0;
    wait (&done);
    for (int check = 0; check < CHECKS; check++) begin
      passed_all += passed[check];
      failed_all += failed[check];
      if (passed[check] < 100) begin
        failed_all++;
        $error("check %0d compared only %0d reads", check, passed[check]);
      end
    end
    $display("%0d passed, %0d failed", passed_all, failed_all);
    if (failed_all != 0) begin
      $fatal(1, "storage array testbench failed");
    end
    $finish;
  end

endmodule
