module cpd_group_time
  import cpd_pkg::*;
#(
    parameter int unsigned LEAD = 0
) (
    input  logic clk,
    input  logic rst_n,
    output ttb_t gtb_e3_o,
    output ttb_t gtb_ds3_o
);

  localparam int unsigned ACC_W = $clog2(GTB_MOD);

  // each step splits into a whole part and a remainder below the modulus
  localparam ttb_t E3_WHOLE = TTB_W'(GTB_STEP_E3 / GTB_MOD);
  localparam logic [ACC_W-1:0] E3_REST = ACC_W'(GTB_STEP_E3 % GTB_MOD);
  localparam ttb_t DS3_WHOLE = TTB_W'(GTB_STEP_DS3 / GTB_MOD);
  localparam logic [ACC_W-1:0] DS3_REST = ACC_W'(GTB_STEP_DS3 % GTB_MOD);
  localparam logic [ACC_W:0] MOD = (ACC_W + 1)'(GTB_MOD);

  // a time base that runs LEAD cycles ahead leaves reset at the value of cycle LEAD
  localparam longint unsigned E3_LEAD = longint'(GTB_STEP_E3) * longint'(LEAD);
  localparam longint unsigned DS3_LEAD = longint'(GTB_STEP_DS3) * longint'(LEAD);
  localparam ttb_t E3_START = TTB_W'(E3_LEAD / GTB_MOD);
  localparam logic [ACC_W-1:0] E3_ACC_START = ACC_W'(E3_LEAD % GTB_MOD);
  localparam ttb_t DS3_START = TTB_W'(DS3_LEAD / GTB_MOD);
  localparam logic [ACC_W-1:0] DS3_ACC_START = ACC_W'(DS3_LEAD % GTB_MOD);

  ttb_t             e3_q;
  ttb_t             ds3_q;
  logic [ACC_W-1:0] e3_acc_q;
  logic [ACC_W-1:0] ds3_acc_q;
  logic [  ACC_W:0] e3_sum;
  logic [  ACC_W:0] ds3_sum;
  logic             e3_carry;
  logic             ds3_carry;

  assign e3_sum    = {1'b0, e3_acc_q} + {1'b0, E3_REST};
  assign ds3_sum   = {1'b0, ds3_acc_q} + {1'b0, DS3_REST};
  assign e3_carry  = (e3_sum >= MOD);
  assign ds3_carry = (ds3_sum >= MOD);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e3_q      <= E3_START;
      ds3_q     <= DS3_START;
      e3_acc_q  <= E3_ACC_START;
      ds3_acc_q <= DS3_ACC_START;
    end else begin
      e3_q      <= e3_q + E3_WHOLE + TTB_W'(e3_carry);
      ds3_q     <= ds3_q + DS3_WHOLE + TTB_W'(ds3_carry);
      e3_acc_q  <= e3_carry ? ACC_W'(e3_sum - MOD) : ACC_W'(e3_sum);
      ds3_acc_q <= ds3_carry ? ACC_W'(ds3_sum - MOD) : ACC_W'(ds3_sum);
    end
  end

  assign gtb_e3_o  = e3_q;
  assign gtb_ds3_o = ds3_q;

`ifndef SYNTHESIS
  a_gtb_e3_acc_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(e3_acc_q) < int'(GTB_MOD));
  a_gtb_ds3_acc_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(ds3_acc_q) < int'(GTB_MOD));
`endif

endmodule
