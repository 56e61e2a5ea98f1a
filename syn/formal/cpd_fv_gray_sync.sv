module cpd_fv_gray_sync #(
    parameter int unsigned WIDTH = 3
) (
    input logic src_clk,
    input logic dst_clk,
    input logic rst_in_n,
    input logic step_i
);

  localparam logic [WIDTH-1:0] LEAD_MAX = WIDTH'((1 << WIDTH) - 2);

  logic             src_rst_n;
  logic             dst_rst_n;
  logic [WIDTH-1:0] source;
  logic [WIDTH-1:0] source_q;
  logic [WIDTH-1:0] dest;
  logic [WIDTH-1:0] dest_q;
  logic             advance;

  cpd_rst_sync u_src_rst (
      .clk      (src_clk),
      .rst_in_n (rst_in_n),
      .rst_out_n(src_rst_n)
  );

  cpd_rst_sync u_dst_rst (
      .clk      (dst_clk),
      .rst_in_n (rst_in_n),
      .rst_out_n(dst_rst_n)
  );

  cpd_gray_sync #(
      .WIDTH(WIDTH)
  ) u_dut (
      .src_clk  (src_clk),
      .src_rst_n(src_rst_n),
      .src_bin_i(source),
      .src_jump_i(1'b0),
      .dst_clk  (dst_clk),
      .dst_rst_n(dst_rst_n),
      .dst_bin_o(dest)
  );

  // the source counts up by one and stays less than a lap ahead of the destination, as a FIFO
  // pointer does, so that "forward" is well defined modulo 2^WIDTH
  assign advance = step_i && (WIDTH'(source - dest_q) < LEAD_MAX);

  always_ff @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      source   <= '0;
      source_q <= '0;
    end else begin
      source_q <= source;
      if (advance) source <= source + 1'b1;
    end
  end

  // destination value at its last clock edge
  always_ff @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      dest_q <= '0;
    end else begin
      dest_q <= dest;
    end
  end

  // destination edges in a row that sampled the source register at rest on one value; the source
  // cannot lap back to a value within one destination clock, so the value tells runs apart
  logic             quiet;
  logic             rested;
  logic [      1:0] settled;
  logic [WIDTH-1:0] seen;

  always_ff @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      quiet <= 1'b0;
    end else begin
      quiet <= !advance;
    end
  end

  always_ff @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      settled <= '0;
      seen    <= '0;
    end else begin
      seen <= source;
      if (!quiet) begin
        settled <= '0;
      end else if (source != seen) begin
        settled <= 2'd1;
      end else if (settled != 2'd2) begin
        settled <= settled + 1'b1;
      end
    end
  end

  assign rested = quiet && (settled == 2'd2) && (source == seen);

  // gray word held in the source register, and its previous value
  logic [WIDTH-1:0] gray;
  logic [WIDTH-1:0] gray_q;

  assign gray = u_dut.src_gray;

  always_ff @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      gray_q <= '0;
    end else begin
      gray_q <= gray;
    end
  end

`ifdef FORMAL
  (* gclk *)logic step_clk;
  logic started = 1'b0;

  always_ff @(posedge step_clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_in_n);
  end

  always_comb begin
    assert ($countones(gray ^ gray_q) <= 1);
    assert (gray == (source_q ^ (source_q >> 1)));
    assert (WIDTH'(dest - dest_q) <= WIDTH'(source_q - dest_q));
    if (rested) assert (dest == source);
  end

  always_comb begin
    cover (dest == WIDTH'((1 << WIDTH) - 1));
    cover (dst_rst_n && rested && (dest == WIDTH'(3)));
  end
`else
  a_gray_one_bit :
  assert property (@(posedge src_clk) disable iff (!src_rst_n) $countones(gray ^ gray_q) <= 1);

  a_gray_of_source :
  assert property (@(posedge src_clk) disable iff (!src_rst_n) gray == (source_q ^ (source_q >> 1)));

  a_dest_forward :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n) WIDTH'(dest - $past(
      dest
  )) <= WIDTH'(source_q - $past(
      dest
  )));

  a_dest_settles :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n) rested |-> dest == source);

  c_dest_wraps :
  cover property (@(posedge dst_clk) dest == '0 && $past(dest) == WIDTH'((1 << WIDTH) - 1));
`endif

endmodule
