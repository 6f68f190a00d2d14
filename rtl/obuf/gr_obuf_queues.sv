// Output buffer packet queues: two-entry flop fronts over linked packet RAMs.
module gr_obuf_queues #(
    parameter gr_pkg::gr_cfg_t CFG = gr_pkg::GR_CFG_FULL,
    parameter type info_t = logic,
    parameter type desc_t = logic,
    parameter int unsigned QUEUES = 2,
    localparam int unsigned CELLS = CFG.obuf_cells,
    localparam int unsigned ADDR_W = gr_pkg::gr_obuf_addr_w(CFG),
    localparam int unsigned COUNT_W = gr_pkg::gr_obuf_count_w(CFG),
    localparam int unsigned QUEUE_W = gr_pkg::gr_clog2(QUEUES),
    localparam int unsigned FRONT = 2
) (
    input logic clk,
    input logic rst_n,
    input logic splice_valid,
    input logic [QUEUE_W-1:0] splice_queue,
    input desc_t splice_desc,
    input logic [QUEUES-1:0] pop,
    input logic [QUEUES-1:0] clear,
    output logic [QUEUES-1:0] head_valid,
    output desc_t [QUEUES-1:0] head_desc,
    output desc_t [QUEUES-1:0][FRONT-1:0] front_desc,
    output logic [QUEUES-1:0][FRONT-1:0] front_valid,
    output logic [QUEUES-1:0] landing,
    output logic [QUEUES-1:0][COUNT_W-1:0] packets,
    output logic [QUEUES-1:0] refill_error,  // fetched packet was uncorrectable
    input logic scrub_en,
    input logic [gr_pkg::GR_SCRUB_W-1:0] scrub_interval,
    output logic [1:0] rd_err,
    output logic [1:0] scrub_err,
    output logic init_done
);

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [$clog2(FRONT + 1)-1:0] front_count_t;
  typedef logic [QUEUE_W-1:0] queue_t;

  // STATE
  // A queue is its front entries, then fetch_pid, then the packets linked
  // behind it in the next-packet RAM. rest_q counts the packets outside the
  // front, including one being fetched.
  desc_t        [QUEUES-1:0][FRONT-1:0] front_q;
  front_count_t [QUEUES-1:0]            front_count_q;
  count_t       [QUEUES-1:0]            rest_q;
  addr_t        [QUEUES-1:0]            fetch_pid_q;
  addr_t        [QUEUES-1:0]            rest_tail_q;
  logic         [QUEUES-1:0]            busy_q;

  // REFILL ARBITER
  // A scrub hold in one cycle keeps the packet RAMs unread in the next. A
  // queue cleared in the cycle may still win, and its fetch is then dropped.
  // The clear comes from a RAM decode late in the cycle and is kept off the
  // packet RAM read address for that reason.
  logic                                 hold_q;
  logic         [QUEUES-1:0]            demand;
  logic                                 grant_valid;
  logic         [QUEUES-1:0]            grant;
  queue_t                               grant_index;
  queue_t                               grant_next;
  queue_t                               pointer_q;

  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      demand[q] = (front_count_q[q] < front_count_t'(FRONT)) && (rest_q[q] != '0) && !busy_q[q]
          && !hold_q;
    end
  end

  gr_rr_arb #(
      .N(QUEUES)
  ) u_arb (
      .request     (demand),
      .pointer     (pointer_q),
      .valid       (grant_valid),
      .grant       (grant),
      .index       (grant_index),
      .next_pointer(grant_next)
  );

  // SPLICE ROUTING
  // A splice goes straight to the front only when nothing is behind the front
  // and the front has room before this cycle's pop, which keeps the egress rd
  // off the packet RAM write enable. Per-queue values are picked
  // by one-hot AND-OR so no index can read past the last queue. A splice onto an
  // empty queue is landing: it is shown on head already, and a pop in the same
  // cycle takes it before it is written to the front.
  logic  [QUEUES-1:0] pop_front;
  logic  [QUEUES-1:0] splice_here;
  logic  [QUEUES-1:0] to_front;
  logic  [QUEUES-1:0] to_rest;
  logic  [QUEUES-1:0] link_behind;
  addr_t              link_addr;
  addr_t              fetch_addr;

  always_comb begin
    link_addr  = '0;
    fetch_addr = '0;
    for (int q = 0; q < QUEUES; q++) begin
      pop_front[q] = pop[q] && (front_count_q[q] != '0);
      splice_here[q] = splice_valid && (splice_queue == queue_t'(q));
      landing[q] = splice_here[q] && (rest_q[q] == '0) && (front_count_q[q] == '0);
      to_front[q] = splice_here[q] && (rest_q[q] == '0) && (front_count_q[q] < front_count_t'(FRONT));
      to_rest[q] = splice_here[q] && !to_front[q];
      link_behind[q] = to_rest[q] && (rest_q[q] != '0);
      if (link_behind[q]) begin
        link_addr |= rest_tail_q[q];
      end
      if (grant[q]) begin
        fetch_addr |= fetch_pid_q[q];
      end
    end
  end

  // PACKET RAMS
  // Both are indexed by the packet's first cell. Info is written when a packet
  // joins the linked part of a queue, the link when another joins behind it.
  info_t       info_rdata;
  addr_t       next_rdata;
  logic  [1:0] info_err;
  logic  [1:0] next_err;
  logic  [1:0] info_scrub_err;
  logic  [1:0] next_scrub_err;
  logic        info_hold;
  logic        next_hold;
  logic        info_init_done;
  logic        next_init_done;

  gr_ram_1r1w #(
      .DEPTH(CELLS),
      .WIDTH($bits(info_t)),
      .SCRUB(1'b1)
  ) u_info_ram (
      .clk           (clk),
      .rst_n         (rst_n),
      .wr_en         (|to_rest),
      .wr_addr       (splice_desc.pid),
      .wr_data       (splice_desc.info),
      .rd_en         (grant_valid),
      .rd_addr       (fetch_addr),
      .rd_data       (info_rdata),
      .rd_err        (info_err),
      .scrub_en      (scrub_en),
      .scrub_interval(scrub_interval),
      .scrub_err     (info_scrub_err),
      .scrub_hold    (info_hold),
      .init_done     (info_init_done)
  );

  gr_ram_1r1w #(
      .DEPTH(CELLS),
      .WIDTH(ADDR_W),
      .SCRUB(1'b1)
  ) u_next_ram (
      .clk           (clk),
      .rst_n         (rst_n),
      .wr_en         (|link_behind),
      .wr_addr       (link_addr),
      .wr_data       (splice_desc.pid),
      .rd_en         (grant_valid),
      .rd_addr       (fetch_addr),
      .rd_data       (next_rdata),
      .rd_err        (next_err),
      .scrub_en      (scrub_en),
      .scrub_interval(scrub_interval),
      .scrub_err     (next_scrub_err),
      .scrub_hold    (next_hold),
      .init_done     (next_init_done)
  );

  assign rd_err    = info_err | next_err;
  assign scrub_err = info_scrub_err | next_scrub_err;
  assign init_done = info_init_done && next_init_done;

  // REFILL RESULT
  // The fetched packet's first cell is the fetch pointer of its queue, which
  // does not move while the fetch is in flight.
  logic  [QUEUES-1:0] refill_done_q;
  desc_t              fetched;

  always_comb begin
    fetched      = '0;
    fetched.info = info_rdata;
    for (int q = 0; q < QUEUES; q++) begin
      if (refill_done_q[q]) begin
        fetched.pid |= fetch_pid_q[q];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer_q     <= '0;
      refill_done_q <= '0;
      hold_q        <= 1'b0;
    end else begin
      refill_done_q <= grant & ~clear;
      hold_q        <= info_hold || next_hold;
      if (grant_valid) begin
        pointer_q <= grant_next;
      end
    end
  end

  // QUEUE UPDATE
  for (genvar q = 0; q < QUEUES; q++) begin : g_queue
    logic         refill_done;
    logic         fetch_lost;
    logic         append;
    logic         append_write;  // payload write, also under a clear
    desc_t        append_desc;
    front_count_t kept;

    // The next-packet word of the last linked packet is stale and not
    // followed, so an error in it is only counted.
    assign refill_done = refill_done_q[q];
    assign fetch_lost = info_err[1] || (next_err[1] && (rest_q[q] > count_t'(1)));
    assign refill_error[q] = refill_done && fetch_lost;
    assign append_write = (refill_done && !fetch_lost) || (to_front[q] && !(landing[q] && pop[q]));
    assign append = append_write && !clear[q];
    assign append_desc = refill_done ? fetched : splice_desc;
    assign kept = front_count_q[q] - front_count_t'(pop_front[q]);

    // Front payload needs no reset, front_count_q qualifies it. A clear empties
    // the front by its count alone, so the fence that follows the context RAM
    // decode stays off the payload's enables.
    always_ff @(posedge clk) begin
      if (pop_front[q]) begin
        front_q[q][0] <= front_q[q][1];
      end
      if (append_write) begin
        front_q[q][kept[0]] <= append_desc;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        front_count_q[q] <= '0;
        rest_q[q]        <= '0;
        rest_tail_q[q]   <= '0;
        busy_q[q]        <= 1'b0;
      end else if (clear[q]) begin
        front_count_q[q] <= '0;
        rest_q[q]        <= '0;
        busy_q[q]        <= 1'b0;
      end else begin
        front_count_q[q] <= kept + front_count_t'(append);
        rest_q[q]        <= rest_q[q] + count_t'(to_rest[q]) - count_t'(refill_done);

        // An uncorrectable packet RAM word loses the linked part of the queue
        // behind the front, because its next pointer cannot be trusted.
        if (refill_error[q]) begin
          rest_q[q] <= count_t'(to_rest[q]);
        end

        if (grant[q]) begin
          busy_q[q] <= 1'b1;
        end else if (refill_done) begin
          busy_q[q] <= 1'b0;
        end

        if (to_rest[q]) begin
          rest_tail_q[q] <= splice_desc.pid;
        end
      end
    end

    // The next-packet word is only meaningful while another packet was already
    // queued behind the one just fetched. The fetch pointer is read only while
    // packets are linked behind the front, so a clear leaves it as it is. That
    // keeps a fence, which waits for the context RAM decode, off its enable.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fetch_pid_q[q] <= '0;
      end else if (refill_done && !refill_error[q] && (rest_q[q] > count_t'(1))) begin
        fetch_pid_q[q] <= next_rdata;
      end else if (to_rest[q] && ((rest_q[q] == '0) || refill_done)) begin
        fetch_pid_q[q] <= splice_desc.pid;
      end
    end

    assign head_valid[q] = (front_count_q[q] != '0);
    assign head_desc[q]  = front_q[q][0];
    assign packets[q]    = count_t'(front_count_q[q]) + rest_q[q];
    assign front_desc[q] = front_q[q];
    for (genvar k = 0; k < FRONT; k++) begin : g_front_valid
      assign front_valid[q][k] = (front_count_q[q] > front_count_t'(k));
    end

    // ASSERTIONS
    a_pop_nonempty :
    assert property (@(posedge clk) disable iff (!rst_n) pop[q] |-> head_valid[q] || landing[q])
    else $error("gr_obuf_queues: pop of empty queue %0d", q);

    a_front_bound :
    assert property (@(posedge clk) disable iff (!rst_n) front_count_q[q] <= front_count_t'(FRONT))
    else $error("gr_obuf_queues: front overflow in queue %0d", q);

    a_no_append_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) append |-> (kept < front_count_t'(FRONT)))
    else $error("gr_obuf_queues: append to a full front in queue %0d", q);

    a_rest_bound :
    assert property (@(posedge clk) disable iff (!rst_n) rest_q[q] <= count_t'(CELLS))
    else $error("gr_obuf_queues: linked part of queue %0d overflows", q);

    a_fetched_known :
    assert property (@(posedge clk) disable iff (!rst_n)
      (refill_done && !fetch_lost) |-> !$isunknown(
        info_rdata
    ))
    else $error("gr_obuf_queues: fetched an unwritten packet in queue %0d", q);

    a_next_known :
    assert property (@(posedge clk) disable iff (!rst_n)
      (refill_done && !fetch_lost && (rest_q[q] > count_t'(1))) |-> !$isunknown(
        next_rdata
    ))
    else $error("gr_obuf_queues: unwritten packet link in queue %0d", q);
  end

  a_splice_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({splice_valid, pop, clear}))
  else $error("gr_obuf_queues: unknown control");

  a_splice_fields_known :
  assert property (@(posedge clk) disable iff (!rst_n) splice_valid |-> !$isunknown(
      {splice_queue, splice_desc}
  ))
  else $error("gr_obuf_queues: unknown splice");

  a_splice_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    splice_valid |-> (splice_queue < queue_t'(QUEUES)))
  else $error("gr_obuf_queues: splice to a missing queue");

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> ($onehot(
      grant
  ) && grant[grant_index]))
  else $error("gr_obuf_queues: refill grant not one-hot");

  a_splice_init :
  assert property (@(posedge clk) disable iff (!rst_n) splice_valid |-> init_done)
  else $error("gr_obuf_queues: splice before the packet RAMs were initialized");

endmodule
