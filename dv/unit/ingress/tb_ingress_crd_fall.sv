`include "gr_typedef.svh"
module tb_ingress_crd_fall;
  import gr_pkg::*;

  localparam gr_cfg_t CFG = gr_pkg::GR_CFG_R8;
  `GR_TYPEDEF_ALL(CFG)

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  csr_cfg_t cfg;
  logic     init_done;
  logic     link_up;
  logic     port_ready;
  logic     rx_valid;
  logic     rx_ready;
  logic     crd_enable;
  logic     grant_on;
  beat_t    rx_beat;
  crd_t     rx_crd;
  crd_t     crd_grant;
  crd_t     rx_rls;
  crd_t     crd_release;
  rt_req_t  rt_req;
  rt_rsp_t  rt_rsp;
  ib_cell_t ib_cell;
  ib_pkt_t  ib_pkt;
  drop_t    drop;

  gr_ingress #(
      .CFG      (CFG),
      .beat_t   (beat_t),
      .crd_t    (crd_t),
      .rt_req_t (rt_req_t),
      .rt_rsp_t (rt_rsp_t),
      .ib_cell_t(ib_cell_t),
      .ib_pkt_t (ib_pkt_t),
      .drop_t   (drop_t),
      .csr_cfg_t(csr_cfg_t)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .port_index ('0),
      .cfg        (cfg),
      .init_done  (init_done),
      .link_up    (link_up),
      .port_ready (port_ready),
      .rx_valid   (rx_valid),
      .rx_ready   (rx_ready),
      .rx_beat    (rx_beat),
      .rx_crd     (rx_crd),
      .crd_grant  (crd_grant),
      .crd_enable (crd_enable),
      .rt_req     (rt_req),
      .rt_rsp     (rt_rsp),
      .ib_cell    (ib_cell),
      .ib_pkt     (ib_pkt),
      .drop       (drop),
      .rx_rls     (rx_rls),
      .crd_release(crd_release)
  );

  assign rt_rsp   = '0;
  assign rx_valid = 1'b0;
  assign rx_beat  = '0;
  assign rx_rls   = '0;

  // GRANTS
  // The input buffer offers a grant in every cycle that crd_enable allows, so one is always
  // owed when the port or the link falls.
  always_comb begin
    crd_grant       = '0;
    crd_grant.valid = crd_enable && grant_on;
    crd_grant.vc    = 4'd2;
    crd_grant.count = 5'd1;
  end

  // RECORD CHECK
  // No record while port_ready is low, nor after the cycle in which link_up fell. The record
  // launched at the edge that drops link_up cannot be withdrawn from a registered output.
  int  pass_count = 0;
  int  fail_count = 0;
  int  live_records = 0;
  logic link_up_q = 1'b0;

  always @(posedge clk) begin
    link_up_q <= link_up;
    if (rst_n && rx_crd.valid) begin
      if (port_ready) begin
        pass_count++;
      end else begin
        fail_count++;
        $error("tb_ingress_crd_fall: credit record while port_ready is low");
      end
      if (link_up || link_up_q) begin
        pass_count++;
      end else begin
        fail_count++;
        $error("tb_ingress_crd_fall: credit record in the cycle after link_up fell");
      end
      if (link_up && port_ready) live_records++;
    end
  end

  task automatic port_fall();
    grant_on <= 1'b1;
    repeat (6) @(posedge clk);
    cfg.port_en[0] <= 1'b0;
    repeat (6) @(posedge clk);
    grant_on <= 1'b0;
    cfg.port_en[0] <= 1'b1;
    repeat (6) @(posedge clk);
  endtask

  task automatic link_fall();
    grant_on <= 1'b1;
    repeat (6) @(posedge clk);
    link_up <= 1'b0;
    repeat (6) @(posedge clk);
    grant_on <= 1'b0;
    link_up <= 1'b1;
    repeat (6) @(posedge clk);
  endtask

  initial begin
    cfg       = '0;
    init_done = 1'b0;
    link_up   = 1'b0;
    grant_on  = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    init_done      <= 1'b1;
    cfg.port_en[0] <= 1'b1;
    repeat (4) @(posedge clk);
    link_up <= 1'b1;
    repeat (4) @(posedge clk);

    port_fall();
    link_fall();

    // Both together, and the link falling in the cycle after the port.
    grant_on <= 1'b1;
    repeat (6) @(posedge clk);
    cfg.port_en[0] <= 1'b0;
    link_up        <= 1'b0;
    repeat (6) @(posedge clk);
    cfg.port_en[0] <= 1'b1;
    link_up        <= 1'b1;
    repeat (8) @(posedge clk);
    cfg.port_en[0] <= 1'b0;
    @(posedge clk);
    link_up <= 1'b0;
    repeat (6) @(posedge clk);
    grant_on <= 1'b0;

    if (live_records == 0) begin
      fail_count++;
      $error("tb_ingress_crd_fall: no credit record while the port was live");
    end
    $display("tb_ingress_crd_fall: %0d records while live", live_records);
    $display("tb_ingress_crd_fall: %0d passed, %0d failed", pass_count, fail_count);
    if (fail_count != 0) $fatal(1, "tb_ingress_crd_fall: %0d checks failed", fail_count);
    $finish;
  end

  initial begin
    #100000;
    $fatal(1, "watchdog: the test did not finish");
  end
endmodule
