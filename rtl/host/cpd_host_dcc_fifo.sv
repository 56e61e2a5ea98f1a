module cpd_host_dcc_fifo #(
    parameter int unsigned DEPTH = 32
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       push_i,
    input  logic [                7:0] data_i,
    output logic                       full_o,
    output logic [$clog2(DEPTH+1)-1:0] level_o,
    output logic                       avail_o,
    output logic [                7:0] head_o,
    input  logic                       pop_i
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned PTR_W = ADDR_W + 1;
  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);

  logic [  PTR_W-1:0] wptr;
  logic [  PTR_W-1:0] rptr;
  logic [  PTR_W-1:0] stored;
  logic               fetch;
  logic               inflight;
  logic               head_valid;
  logic [        7:0] head;
  logic [        7:0] ram_rdata;
  logic [LEVEL_W-1:0] level;

  assign stored  = wptr - rptr;
  assign level   = LEVEL_W'(stored) + LEVEL_W'(head_valid) + LEVEL_W'(inflight);
  assign full_o  = (level >= LEVEL_W'(DEPTH));
  assign level_o = level;
  assign avail_o = head_valid;
  assign head_o  = head;

  // one word is fetched ahead into the head register, which gives first-word fall-through
  assign fetch   = (stored != '0) && !inflight && (!head_valid || pop_i);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wptr       <= '0;
      rptr       <= '0;
      inflight   <= 1'b0;
      head_valid <= 1'b0;
      head       <= '0;
    end else begin
      if (push_i && !full_o) begin
        wptr <= wptr + 1'b1;
      end
      if (fetch) begin
        rptr <= rptr + 1'b1;
      end
      inflight <= fetch;
      if (inflight) begin
        head_valid <= 1'b1;
        head       <= ram_rdata;
      end else if (pop_i) begin
        head_valid <= 1'b0;
      end
    end
  end

  cpd_ram_1r1w #(
      .WIDTH(8),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk    (clk),
      .we_i   (push_i && !full_o),
      .waddr_i(wptr[ADDR_W-1:0]),
      .wdata_i(data_i),
      .re_i   (fetch),
      .raddr_i(rptr[ADDR_W-1:0]),
      .rdata_o(ram_rdata)
  );

`ifndef SYNTHESIS
  a_pop_when_valid :
  assert property (@(posedge clk) disable iff (!rst_n) pop_i |-> head_valid);
  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) push_i |-> !full_o);
  a_level_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(level) <= int'(DEPTH));
  a_head_stable :
  assert property (
    @(posedge clk) disable iff (!rst_n) head_valid && !pop_i |=> head_valid && $stable(
      head
  ));
`endif

endmodule
