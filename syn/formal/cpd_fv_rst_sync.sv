module cpd_fv_rst_sync (
    input logic clk,
    input logic rst_in_n
);

  logic       rst_out_n;
  logic [1:0] released;

  cpd_rst_sync u_dut (
      .clk      (clk),
      .rst_in_n (rst_in_n),
      .rst_out_n(rst_out_n)
  );

  // clock edges since the input was released
  always_ff @(posedge clk or negedge rst_in_n) begin
    if (!rst_in_n) begin
      released <= '0;
    end else if (released != 2'd2) begin
      released <= released + 1'b1;
    end
  end

`ifdef FORMAL
  logic out_q;

  // output as seen at the last clock edge
  always_ff @(posedge clk) begin
    out_q <= rst_out_n;
  end

  (* gclk *)logic step_clk;
  logic started = 1'b0;

  always_ff @(posedge step_clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_in_n);
  end

  always_comb begin
    if (!rst_in_n) assert (!rst_out_n);
    assert (rst_out_n == (released == 2'd2));
  end

  // a rise is only ever seen at an edge with the input high
  ap_rise_needs_input :
  assert property (@(posedge clk) !(rst_out_n && !out_q) || rst_in_n);

  cp_release :
  cover property (@(posedge clk) rst_out_n && !out_q);
`else
  a_low_while_input_low :
  assert property (@(posedge clk) !rst_in_n |-> !rst_out_n);

  a_no_early_release :
  assert property (@(posedge clk) !rst_in_n ##1 rst_in_n |=> !rst_out_n);

  a_release_after_two :
  assert property (@(posedge clk) !rst_in_n ##1 rst_in_n [* 2] |=> rst_out_n);

  a_release_count :
  assert property (@(posedge clk) rst_out_n == (released == 2'd2));

  a_rise_needs_input :
  assert property (@(posedge clk) $rose(rst_out_n) |-> $past(rst_in_n));

  c_release :
  cover property (@(posedge clk) $rose(rst_out_n));
`endif

endmodule
