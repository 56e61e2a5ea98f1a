module cpd_mapper_c3_poh
  import cpd_pkg::*;
#(
    parameter int unsigned TUG3_COL_W = 7
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   tug_i,
    input  tug3_t                  tug3_i,
    input  row_t                   row_i,
    input  logic  [TUG3_COL_W-1:0] col_i,
    input  logic                   tu3_i,
    input  logic                   eq_i,
    input  logic  [    TUG3_W-1:0] group_i,
    input  logic                   ds3_i,
    input  byte_t                  trace_i,
    input  logic  [           3:0] rei_i,
    input  logic                   rdi_i,
    input  byte_t                  data_i,
    output logic                   oh_o,
    output byte_t                  oh_data_o,
    output logic                   path_start_o
);

  localparam logic [TU3_PTR_W-1:0] TU_PTR = TU3_PTR_W'(TU3_ALIGNED_PTR);
  localparam logic [1:0] TU3_SS = 2'b10;

  // path identity and B3 of each TUG-3
  typedef struct packed {
    logic              tu3;
    logic              used;
    logic [TUG3_W-1:0] group;
    logic              ds3;
    byte_t             b3_acc;
    byte_t             b3_prev;
  } poh_state_t;

  poh_state_t st_q        [TUG3S];
  poh_state_t st;
  poh_state_t st_next;
  logic       pointer_col;
  logic       poh_col;
  logic       h1;
  logic       new_path;
  logic       appear;

  assign st           = st_q[tug3_i];
  assign pointer_col  = tug_i && (col_i == '0);
  assign poh_col      = tug_i && (col_i == TUG3_COL_W'(1));
  assign h1           = pointer_col && (row_i == '0);
  assign new_path     = eq_i && (!st.used || (st.group != group_i) || (st.ds3 != ds3_i));
  assign appear       = tu3_i && !st.tu3;

  assign oh_o         = pointer_col || poh_col;
  assign path_start_o = h1 && new_path;

  // pointer column
  always_comb begin
    oh_data_o = 8'h00;
    if (pointer_col) begin
      case (row_i)
        4'd0: oh_data_o = {(new_path || appear) ? NDF_ENABLE : NDF_NORMAL, TU3_SS, TU_PTR[9:8]};
        4'd1: oh_data_o = TU_PTR[7:0];
        4'd2: oh_data_o = 8'h00;
        default: oh_data_o = FIXED_STUFF;
      endcase
    end else if (poh_col) begin
      case (row_i)
        4'd0: oh_data_o = eq_i ? trace_i : 8'h00;
        4'd1: oh_data_o = st.b3_prev;
        4'd2: oh_data_o = eq_i ? C2_ASYNC_C3 : C2_UNEQ;
        4'd3: oh_data_o = eq_i ? {rei_i, rdi_i, 3'b000} : 8'h00;
        default: oh_data_o = 8'h00;
      endcase
    end
  end

  // B3 covers the VC-3 as sent, POH included
  always_comb begin
    st_next = st;
    if (h1) begin
      st_next.tu3   = tu3_i;
      st_next.used  = eq_i;
      st_next.group = group_i;
      st_next.ds3   = ds3_i;
    end

    if (!tu3_i) begin
      st_next.b3_prev = '0;
      st_next.b3_acc  = '0;
    end else if (poh_col && (row_i == '0)) begin
      st_next.b3_prev = st.b3_acc;
      st_next.b3_acc  = data_i;
    end else if (tug_i && (col_i != '0)) begin
      st_next.b3_acc = st.b3_acc ^ data_i;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < int'(TUG3S); t++) st_q[t] <= '0;
    end else if (tug_i) begin
      st_q[tug3_i] <= st_next;
    end
  end

`ifndef SYNTHESIS
  a_poh_tug3_range :
  assert property (@(posedge clk) disable iff (!rst_n) tug_i |-> (int'(tug3_i) < int'(TUG3S)));

  a_poh_equipped_tu3 :
  assert property (@(posedge clk) disable iff (!rst_n) eq_i |-> tu3_i);

  a_poh_oh_data_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !oh_o |-> (oh_data_o == 8'h00));
`endif

endmodule
