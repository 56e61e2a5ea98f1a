module cpd_tx_timing
  import cpd_pkg::*;
#(
    parameter int unsigned SECOND_FRAMES = FRAMES_PER_SECOND
) (
    input  logic         clk,
    input  logic         rst_n,
    output cpd_tx_time_t tm_o
);

  localparam int unsigned SEC_W = $clog2(SECOND_FRAMES);
  localparam int unsigned ACC_W = $clog2(TTB_MOD * 3);
  localparam logic [ACC_W-1:0] STEP = ACC_W'(TTB_STEP);
  localparam logic [ACC_W-1:0] MOD1 = ACC_W'(TTB_MOD);
  localparam logic [ACC_W-1:0] MOD2 = ACC_W'(2 * TTB_MOD);

  logic [  ROW_W-1:0] row;
  logic [  COL_W-1:0] col;
  logic [ SLOT_W-1:0] slot;
  logic [FRAME_W-1:0] frame;
  logic [  SEC_W-1:0] sec_count;
  logic               sec_armed;
  ttb_t               ttb;
  logic [  ACC_W-1:0] acc;
  logic               ttb_tick;
  e1_t                trib_slot;

  logic               last_col;
  logic               last_row;
  logic [  ACC_W-1:0] acc_sum;
  logic [        1:0] ttb_carry;
  logic [  ACC_W-1:0] acc_next;

  assign last_col = (col == COL_W'(COLS - 1));
  assign last_row = (row == ROW_W'(ROWS - 1));

  // ttb step, quotient is 0, 1 or 2 because the step is below twice the modulus
  always_comb begin
    acc_sum = acc + STEP;
    if (acc_sum >= MOD2) begin
      ttb_carry = 2'd2;
      acc_next  = acc_sum - MOD2;
    end else if (acc_sum >= MOD1) begin
      ttb_carry = 2'd1;
      acc_next  = acc_sum - MOD1;
    end else begin
      ttb_carry = 2'd0;
      acc_next  = acc_sum;
    end
  end

  // frame position
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row  <= '0;
      col  <= '0;
      slot <= '0;
    end else begin
      if (last_col) begin
        col <= '0;
        row <= last_row ? '0 : row + 1'b1;
      end else begin
        col <= col + 1'b1;
      end
      if (last_col || slot == SLOT_W'(N - 1)) begin
        slot <= '0;
      end else begin
        slot <= slot + 1'b1;
      end
    end
  end

  // frame and second counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame     <= '0;
      sec_count <= '0;
      sec_armed <= 1'b0;
    end else if (last_col && last_row) begin
      frame     <= frame + 1'b1;
      sec_armed <= 1'b1;
      if (sec_count == SEC_W'(SECOND_FRAMES - 1)) begin
        sec_count <= '0;
      end else begin
        sec_count <= sec_count + 1'b1;
      end
    end
  end

  // tributary time base and egress rotation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ttb       <= '0;
      acc       <= '0;
      ttb_tick  <= 1'b0;
      trib_slot <= '0;
    end else begin
      ttb       <= ttb + TTB_W'(ttb_carry);
      acc       <= acc_next;
      ttb_tick  <= (ttb_carry != 2'd0);
      trib_slot <= (trib_slot == E1_W'(E1S - 1)) ? '0 : trib_slot + 1'b1;
    end
  end

  always_comb begin
    tm_o           = '0;
    tm_o.pos.fs    = (row == '0) && (col == '0);
    tm_o.pos.row   = row;
    tm_o.pos.col   = col;
    tm_o.pos.slot  = slot;
    tm_o.mf        = frame[1:0];
    tm_o.frame     = frame;
    tm_o.sec       = tm_o.pos.fs && sec_armed && (sec_count == '0);
    tm_o.ttb       = ttb;
    tm_o.ttb_tick  = ttb_tick;
    tm_o.trib_slot = trib_slot;
  end

`ifndef SYNTHESIS
  a_col_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(col) < int'(COLS));
  a_row_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(row) < int'(ROWS));
  a_acc_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(acc) < int'(TTB_MOD));
  a_slot_is_col_mod_n :
  assert property (
    @(posedge clk) disable iff (!rst_n) (N == 1) || (int'(slot) == int'(col) % int'(N))
  );
  a_ttb_per_frame :
  assert property (
    @(posedge clk) disable iff (!rst_n) tm_o.pos.fs && (frame != '0) |-> (acc == '0)
  );
  a_sec_on_fs :
  assert property (@(posedge clk) disable iff (!rst_n) tm_o.sec |-> tm_o.pos.fs);
`endif

endmodule
