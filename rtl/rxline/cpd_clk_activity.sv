module cpd_clk_activity (
    input  logic rx_clk,
    input  logic rx_rst_n,
    input  logic clk,
    input  logic rst_n,
    output logic dead_o
);

  // a stopped receive clock shows no edge for this many transmit cycles
  localparam int unsigned DEAD_CYCLES = 64;
  localparam int unsigned ALIVE_EDGES = 8;
  localparam int unsigned GAP_W = $clog2(DEAD_CYCLES + 1);
  localparam int unsigned EDGE_W = $clog2(ALIVE_EDGES + 1);

  // divide by four in the receive domain
  logic [1:0] rx_count;

  always_ff @(posedge rx_clk or negedge rx_rst_n) begin
    if (!rx_rst_n) begin
      rx_count <= '0;
    end else begin
      rx_count <= rx_count + 1'b1;
    end
  end

  // into the transmit domain
  logic marker;
  logic marker_q;
  logic edge_seen;

  cpd_sync_bits #(
      .WIDTH(1)
  ) u_marker_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  (rx_count[1]),
      .q_o  (marker)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marker_q <= 1'b0;
    end else begin
      marker_q <= marker;
    end
  end

  assign edge_seen = marker ^ marker_q;

  // gap timer and recovery count
  logic [ GAP_W-1:0] gap;
  logic [EDGE_W-1:0] edges;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap <= '0;
      edges <= '0;
      dead_o <= 1'b0;
    end else if (edge_seen) begin
      gap <= '0;
      if (dead_o) begin
        if (edges == EDGE_W'(ALIVE_EDGES - 1)) begin
          dead_o <= 1'b0;
          edges  <= '0;
        end else begin
          edges <= edges + 1'b1;
        end
      end
    end else if (gap == GAP_W'(DEAD_CYCLES - 1)) begin
      dead_o <= 1'b1;
      edges  <= '0;
    end else begin
      gap <= gap + 1'b1;
    end
  end

`ifndef SYNTHESIS
  a_gap_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) int'(gap) < int'(DEAD_CYCLES));
  a_dead_after_silence :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    (gap == GAP_W'(DEAD_CYCLES - 1)) && !edge_seen |=> dead_o
  );
`endif

endmodule
