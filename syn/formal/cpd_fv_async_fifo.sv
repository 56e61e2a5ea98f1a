module cpd_fv_async_fifo #(
    parameter int unsigned WIDTH = 4,
    parameter int unsigned DEPTH_LOG2 = 2
) (
    input logic             wclk,
    input logic             rclk,
    input logic             rst_in_n,
    input logic             wvalid_i,
    input logic [WIDTH-1:0] wdata_i,
    input logic             rready_i,
    input logic             pick_i
);

  localparam int unsigned DEPTH = 1 << DEPTH_LOG2;
  localparam int unsigned COUNT_W = DEPTH_LOG2 + 2;

  logic             wrst_n;
  logic             rrst_n;
  logic             wready;
  logic             rvalid;
  logic [WIDTH-1:0] rdata;
  logic             push;
  logic             pop;
  logic             wflush;
  logic             rflush;

  // both ends from one reset, released on each clock
  cpd_rst_sync u_wrst (
      .clk      (wclk),
      .rst_in_n (rst_in_n),
      .rst_out_n(wrst_n)
  );

  cpd_rst_sync u_rrst (
      .clk      (rclk),
      .rst_in_n (rst_in_n),
      .rst_out_n(rrst_n)
  );

  cpd_async_fifo #(
      .WIDTH     (WIDTH),
      .DEPTH_LOG2(DEPTH_LOG2)
  ) u_dut (
      .wclk    (wclk),
      .wrst_n  (wrst_n),
      .wvalid_i(wvalid_i),
      .wdata_i (wdata_i),
      .wready_o(wready),
      .wflush_o(wflush),
      .rclk    (rclk),
      .rrst_n  (rrst_n),
      .rvalid_o(rvalid),
      .rdata_o (rdata),
      .rready_i(rready_i),
      .rflush_o(rflush)
  );

  assign push = wvalid_i && wready;
  assign pop  = rvalid && rready_i;

  // transfer counts
  logic [COUNT_W-1:0] pushed;
  logic [COUNT_W-1:0] popped;

  always_ff @(posedge wclk or negedge wrst_n) begin
    if (!wrst_n) begin
      pushed <= '0;
    end else if (push) begin
      pushed <= pushed + 1'b1;
    end
  end

  always_ff @(posedge rclk or negedge rrst_n) begin
    if (!rrst_n) begin
      popped <= '0;
    end else if (pop) begin
      popped <= popped + 1'b1;
    end
  end

  // tracked word, the first one pushed with pick_i high
  logic               picked;
  logic [COUNT_W-1:0] picked_index;
  logic [  WIDTH-1:0] picked_data;
  logic               published;

  always_ff @(posedge wclk or negedge wrst_n) begin
    if (!wrst_n) begin
      picked       <= 1'b0;
      picked_index <= '0;
      picked_data  <= '0;
      published    <= 1'b0;
    end else begin
      published <= picked;
      if (push && pick_i && !picked) begin
        picked       <= 1'b1;
        picked_index <= pushed;
        picked_data  <= wdata_i;
      end
    end
  end

  // read side of the tracked word
  logic       at_head;
  logic       delivered;
  logic [1:0] waited;

  localparam logic [1:0] VISIBLE = 2'd3;

  assign at_head = picked && !delivered && (popped == picked_index);

  always_ff @(posedge rclk or negedge rrst_n) begin
    if (!rrst_n) begin
      delivered <= 1'b0;
      waited    <= '0;
    end else begin
      if (pop && at_head) delivered <= 1'b1;
      if (published && (waited != VISIBLE)) waited <= waited + 1'b1;
    end
  end

`ifdef FORMAL
  (* gclk *)logic step_clk;
  logic started = 1'b0;

  always_ff @(posedge step_clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_in_n);
  end

  // the flush holds are sized for clocks at most 2:1 apart, so neither clock ticks three times alone
  logic       wclk_q = 1'b0;
  logic       rclk_q = 1'b0;
  logic [1:0] w_alone = '0;
  logic [1:0] r_alone = '0;
  logic       w_edge;
  logic       r_edge;

  assign w_edge = wclk && !wclk_q;
  assign r_edge = rclk && !rclk_q;

  always_ff @(posedge step_clk) begin
    wclk_q <= wclk;
    rclk_q <= rclk;
    if (r_edge) w_alone <= '0;
    else if (w_edge) w_alone <= w_alone + 1'b1;
    if (w_edge) r_alone <= '0;
    else if (r_edge) r_alone <= r_alone + 1'b1;
  end

  always_comb begin
    assume (w_alone <= 2'd2);
    assume (r_alone <= 2'd2);
  end

  // pushed - popped only reads as DEPTH or less when nothing overflowed or underflowed
  always_comb begin
    assert (COUNT_W'(pushed - popped) <= COUNT_W'(DEPTH));
    if (at_head && rvalid) assert (rdata == picked_data);
    if (picked && !delivered && (waited == VISIBLE)) assert (rvalid);
    if (delivered) assert (picked);
  end

  // internal invariants, proved as well, which let pdr finish in about a minute
  localparam int unsigned PTR_W = DEPTH_LOG2 + 1;

  function automatic logic [PTR_W-1:0] to_bin(logic [PTR_W-1:0] gray);
    for (int i = int'(PTR_W) - 1; i >= 0; i--) begin
      to_bin[i] = (i == int'(PTR_W) - 1) ? gray[i] : (to_bin[i+1] ^ gray[i]);
    end
  endfunction

  logic [PTR_W-1:0] wptr;
  logic [PTR_W-1:0] rptr;
  logic [PTR_W-1:0] w_stage[4];
  logic [PTR_W-1:0] r_stage[4];
  logic [PTR_W-1:0] ahead;

  assign wptr = u_dut.wptr;
  assign rptr = u_dut.rptr;
  assign w_stage[0] = to_bin(u_dut.u_wptr_sync.src_gray);
  assign w_stage[1] = to_bin(u_dut.u_wptr_sync.meta);
  assign w_stage[2] = to_bin(u_dut.u_wptr_sync.sync);
  assign w_stage[3] = u_dut.wptr_in_r;
  assign r_stage[0] = to_bin(u_dut.u_rptr_sync.src_gray);
  assign r_stage[1] = to_bin(u_dut.u_rptr_sync.meta);
  assign r_stage[2] = to_bin(u_dut.u_rptr_sync.sync);
  assign r_stage[3] = u_dut.rptr_in_w;
  assign ahead = PTR_W'(picked_index - popped);

  always_comb begin
    assert (PTR_W'(pushed) == wptr);
    assert (PTR_W'(popped) == rptr);
    assert (PTR_W'(wptr - w_stage[0]) <= PTR_W'(wptr - w_stage[1]));
    assert (PTR_W'(wptr - w_stage[1]) <= PTR_W'(wptr - w_stage[2]));
    assert (PTR_W'(wptr - w_stage[2]) <= PTR_W'(wptr - w_stage[3]));
    assert (PTR_W'(wptr - w_stage[3]) <= PTR_W'(wptr - rptr));
    assert (PTR_W'(wptr - rptr) <= PTR_W'(wptr - r_stage[0]));
    assert (PTR_W'(wptr - r_stage[0]) <= PTR_W'(wptr - r_stage[1]));
    assert (PTR_W'(wptr - r_stage[1]) <= PTR_W'(wptr - r_stage[2]));
    assert (PTR_W'(wptr - r_stage[2]) <= PTR_W'(wptr - r_stage[3]));
    assert (PTR_W'(wptr - r_stage[3]) <= PTR_W'(DEPTH));
    if (picked && !delivered) begin
      assert (u_dut.mem[DEPTH_LOG2'(picked_index)] == picked_data);
      assert (ahead < PTR_W'(wptr - rptr));
      if (published) assert (ahead < PTR_W'(w_stage[0] - rptr));
      if (waited != 2'd0) assert (ahead < PTR_W'(w_stage[1] - rptr));
      if (waited >= 2'd2) assert (ahead < PTR_W'(w_stage[2] - rptr));
      if (waited == VISIBLE) assert (ahead < PTR_W'(w_stage[3] - rptr));
    end
    if (!picked) begin
      assert (!published);
      assert (waited == 2'd0);
    end
  end

  always_comb begin
    cover (delivered && (picked_index == COUNT_W'(2 * DEPTH - 1)));
    cover (wrst_n && !wready);
  end
`else
  a_in_flight :
  assert property (@(posedge wclk) disable iff (!wrst_n) COUNT_W'(pushed - popped) <= COUNT_W'(DEPTH));

  a_tracked_data :
  assert property (@(posedge rclk) disable iff (!rrst_n) at_head && rvalid |-> rdata == picked_data);

  a_tracked_in_order :
  assert property (@(posedge rclk) disable iff (!rrst_n) pop && picked && !delivered |-> popped != picked_index || rdata == picked_data);

  a_tracked_visible :
  assert property (@(posedge rclk) disable iff (!rrst_n) picked && !delivered && waited == VISIBLE |-> rvalid);

  a_no_early_delivery :
  assert property (@(posedge rclk) disable iff (!rrst_n) $rose(delivered) |-> $past(picked));

  c_tracked_after_wrap :
  cover property (@(posedge rclk) $rose(delivered) && picked_index == COUNT_W'(2 * DEPTH - 1));

  c_full :
  cover property (@(posedge wclk) wrst_n && !wready);
`endif

endmodule
