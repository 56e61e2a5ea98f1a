module cpd_fv_async_fifo #(
    parameter int unsigned WIDTH = 3,
    parameter int unsigned DEPTH_LOG2 = 2
) (
    input logic             wclk,
    input logic             rclk,
    input logic             wrst_in_n,
    input logic             rrst_in_n,
    input logic             wvalid_i,
    input logic [WIDTH-1:0] wdata_i,
    input logic             rready_i,
    input logic             pick_i,
    input logic             rearm_i
);

  localparam logic [1:0] VISIBLE = 2'd3;

  logic             wrst_n;
  logic             rrst_n;
  logic             wready;
  logic             rvalid;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;
  logic             push;
  logic             pop;
  logic             wflush;
  logic             rflush;

  // each side has its own reset
  cpd_rst_sync u_wrst (
      .clk      (wclk),
      .rst_in_n (wrst_in_n),
      .rst_out_n(wrst_n)
  );

  cpd_rst_sync u_rrst (
      .clk      (rclk),
      .rst_in_n (rrst_in_n),
      .rst_out_n(rrst_n)
  );

  cpd_async_fifo #(
      .WIDTH     (WIDTH),
      .DEPTH_LOG2(DEPTH_LOG2)
  ) u_dut (
      .wclk    (wclk),
      .wrst_n  (wrst_n),
      .wvalid_i(wvalid_i),
      .wdata_i (wdata),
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

  // The tracked word is the first one pushed with pick_i high. Bit 1 marks it and bit 0 marks every word
  // pushed after it, so a pop tells which side of the tracked word it came from.
  logic             picked = 1'b0;
  logic [WIDTH-1:0] picked_data = '0;
  logic             tracked_push;

  assign wdata = {wdata_i[WIDTH-1:2], pick_i && !picked, picked};
  assign tracked_push = push && pick_i && !picked;

  // the testbench rearms the tracking while both sides are held in reset
  always_ff @(posedge wclk) begin
    if (rearm_i) begin
      picked <= 1'b0;
    end else if (tracked_push) begin
      picked      <= 1'b1;
      picked_data <= wdata;
    end
  end

  // write edges after the push, so the word's pointer has left the write side
  logic published = 1'b0;

  always_ff @(posedge wclk) published <= picked && !rearm_i;

  // write edges since the read side left reset, and a push at the first three may go either way
  logic [1:0] after_read_reset;
  logic       read_reset_unseen;

  always_ff @(posedge wclk or negedge rrst_n) begin
    if (!rrst_n) begin
      after_read_reset <= '0;
    end else if (after_read_reset != 2'd3) begin
      after_read_reset <= after_read_reset + 1'b1;
    end
  end

  assign read_reset_unseen = (after_read_reset != 2'd3);

  // fate of the tracked word: delivered, discarded by a flush, or either
  logic delivered = 1'b0;
  logic gone = 1'b0;
  logic either = 1'b0;
  logic write_reset_after = 1'b0;
  logic [1:0] after_write_reset = '0;
  logic live;
  logic pending;
  logic sure;
  logic hit_by_read_reset;
  logic hit_by_write_reset;
  logic hit;
  logic flushed;

  // the asynchronous sets look only at live, so they form no loop through gone
  assign live = picked && !delivered;
  assign pending = live && !gone;
  assign sure = pending && !either;
  assign hit_by_read_reset = live && !rrst_n;
  assign hit_by_write_reset = live && !wrst_n;
  assign hit = hit_by_read_reset || hit_by_write_reset;
  assign flushed = (hit_by_read_reset && published) || (live && (after_write_reset == 2'd3));

  always_ff @(posedge wclk or posedge hit) begin
    if (hit) begin
      either <= 1'b1;
    end else if (rearm_i) begin
      either <= 1'b0;
    end else if (tracked_push && read_reset_unseen) begin
      either <= 1'b1;
    end
  end

  always_ff @(posedge rclk or posedge hit_by_write_reset) begin
    if (hit_by_write_reset) begin
      write_reset_after <= 1'b1;
    end else if (rearm_i) begin
      write_reset_after <= 1'b0;
    end else begin
      write_reset_after <= write_reset_after;
    end
  end

  // read edges since a write reset hit the tracked word, which may still be popped at the first three
  always_ff @(posedge rclk) begin
    if (rearm_i) begin
      after_write_reset <= '0;
    end else if (write_reset_after && (after_write_reset != 2'd3)) begin
      after_write_reset <= after_write_reset + 1'b1;
    end
  end

  // A later word popped first means the tracked one is lost, which only a flush may do
  always_ff @(posedge rclk or posedge flushed) begin
    if (flushed) begin
      gone <= 1'b1;
    end else if (rearm_i) begin
      gone <= 1'b0;
    end else if (pop && rdata[0] && pending) begin
      gone <= 1'b1;
    end
  end

  always_ff @(posedge rclk) begin
    if (rearm_i) begin
      delivered <= 1'b0;
    end else if (pop && rdata[1]) begin
      delivered <= 1'b1;
    end
  end

  // read edges after the pointer has left the write side
  logic [1:0] waited = '0;

  always_ff @(posedge rclk) begin
    if (rearm_i) begin
      waited <= '0;
    end else if (published && (waited != VISIBLE)) begin
      waited <= waited + 1'b1;
    end
  end

`ifdef FORMAL
  (* gclk *)logic step_clk;
  logic started = 1'b0;

  always_ff @(posedge step_clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!wrst_in_n && !rrst_in_n);
    assume (!rearm_i);
  end

  // neither clock ticks three times between two edges of the other, so they are at most 2:1 apart
  logic [1:0] w_count = '0;
  logic [1:0] r_count = '0;
  logic [1:0] w_seen = '0;
  logic [1:0] r_seen = '0;
  logic [1:0] w_since;
  logic [1:0] r_since;

  assign w_since = w_count - w_seen;
  assign r_since = r_count - r_seen;

  always_ff @(posedge wclk) begin
    w_count <= w_count + 1'b1;
    r_seen  <= r_count;
  end

  always_ff @(posedge rclk) begin
    r_count <= r_count + 1'b1;
    w_seen  <= w_count;
  end

  always_comb begin
    assume (w_since <= 2'd2);
    assume (r_since <= 2'd2);
  end

  // checks
  always_comb begin
    if (pop && rdata[1]) assert (pending && (rdata == picked_data));
    if (pop && rdata[0]) assert (picked && !sure);
    if (sure && (waited == VISIBLE)) assert (rvalid);
    if (delivered || gone) assert (picked);
  end

  // internal invariants, proved with the rest, which help pdr to converge
  localparam int unsigned PTR_W = DEPTH_LOG2 + 1;
  localparam int unsigned DEPTH = 1 << DEPTH_LOG2;

  function automatic logic [PTR_W-1:0] to_bin(logic [PTR_W-1:0] gray);
    for (int i = int'(PTR_W) - 1; i >= 0; i--) begin
      to_bin[i] = (i == int'(PTR_W) - 1) ? gray[i] : (to_bin[i+1] ^ gray[i]);
    end
  endfunction

  logic [PTR_W-1:0] picked_ptr = '0;
  logic [PTR_W-1:0] wptr;
  logic [PTR_W-1:0] rptr;
  logic [PTR_W-1:0] w_stage[4];
  logic [PTR_W-1:0] r_stage[4];
  logic             steady;

  always_ff @(posedge wclk) begin
    if (tracked_push) picked_ptr <= u_dut.wptr;
  end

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
  assign steady = wrst_n && rrst_n && !wflush && !rflush && !u_dut.u_wflush.caught && !u_dut.u_rflush.caught &&
      !u_dut.u_wflush.u_sync.meta && !u_dut.u_rflush.u_sync.meta;

  always_comb begin
    if (steady) begin
      assert (PTR_W'(wptr - w_stage[0]) <= PTR_W'(wptr - w_stage[1]));
      assert (PTR_W'(wptr - w_stage[1]) <= PTR_W'(wptr - w_stage[2]));
      assert (PTR_W'(wptr - w_stage[2]) <= PTR_W'(wptr - w_stage[3]));
      assert (PTR_W'(wptr - w_stage[3]) <= PTR_W'(wptr - rptr));
      assert (PTR_W'(wptr - rptr) <= PTR_W'(wptr - r_stage[0]));
      assert (PTR_W'(wptr - r_stage[0]) <= PTR_W'(wptr - r_stage[1]));
      assert (PTR_W'(wptr - r_stage[1]) <= PTR_W'(wptr - r_stage[2]));
      assert (PTR_W'(wptr - r_stage[2]) <= PTR_W'(wptr - r_stage[3]));
      assert (PTR_W'(wptr - r_stage[3]) <= PTR_W'(DEPTH));
    end
    if (sure) begin
      assert (steady);
      assert (u_dut.mem[DEPTH_LOG2'(picked_ptr)] == picked_data);
      assert (PTR_W'(picked_ptr - rptr) < PTR_W'(wptr - rptr));
      if (published) assert (PTR_W'(picked_ptr - rptr) < PTR_W'(w_stage[0] - rptr));
    end
  end

  always_comb begin
    cover (delivered && !either);
    cover (delivered && either);
    cover (gone && published);
    cover (wrst_n && !wready && !wflush);
  end
`else
  a_tracked_once_intact :
  assert property (@(posedge rclk) pop && rdata[1] |-> pending && rdata == picked_data);

  a_nothing_overtakes :
  assert property (@(posedge rclk) pop && rdata[0] |-> picked && !sure);

  a_tracked_visible :
  assert property (@(posedge rclk) sure && waited == VISIBLE |-> rvalid);

  c_full :
  cover property (@(posedge wclk) wrst_n && !wready && !wflush);
`endif

endmodule
