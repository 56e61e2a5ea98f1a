module cpd_sync_bits #(
    parameter int unsigned WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] d_i,
    output logic [WIDTH-1:0] q_o
);

  // A bit whose input changed since the last edge may resolve to its old value, so each bit of the first
  // flop takes either its input or the input it saw at the last edge, as late chooses. Under FORMAL late
  // is free at every step, otherwise it is random.
  logic [WIDTH-1:0] last;
  logic [WIDTH-1:0] meta;
  logic [WIDTH-1:0] sync;

  logic [WIDTH-1:0] late;

`ifdef FORMAL
  for (genvar i = 0; i < int'(WIDTH); i++) begin : g_late
    cpd_fv_free u_free (.value(late[i]));
  end
`else
  always_ff @(posedge clk) begin
    for (int i = 0; i < int'(WIDTH); i++) late[i] <= 1'($urandom);
  end
`endif

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last <= RESET_VALUE;
      meta <= RESET_VALUE;
      sync <= RESET_VALUE;
    end else begin
      last <= d_i;
      meta <= (d_i & ~late) | (last & late);
      sync <= meta;
    end
  end

  assign q_o = sync;

endmodule
