module cpd_lo_vc3_j1
  import cpd_pkg::*;
#(
    localparam int unsigned TRACE_W = 6
) (
    input logic clk,
    input logic rst_n,
    input logic j1_len64_i,

    // monitor beat, its J1 trace position and the TU-3 AIS or LOP of every TUG-3
    input logic                beat_valid_i,
    input tug3_t               beat_tug3_i,
    input logic                beat_cont_i,
    input logic                j1_i,
    input logic  [TRACE_W-1:0] j1_idx_i,
    input logic                j1_last_i,
    input byte_t               j1_data_i,
    input logic  [  TUG3S-1:0] hold_i,

    // accepted trace, byte one cycle after a cycle with ready set
    input  tug3_t               rd_tug3_i,
    input  logic  [TRACE_W-1:0] rd_idx_i,
    output logic                rd_ready_o,
    output byte_t               rd_byte_o,
    output logic                rd_valid_o,
    output logic                rd_long_o,
    output logic                rd_change_o
);

  localparam int unsigned TRACE_LEN = 64;
  localparam int unsigned SHORT_LEN = 16;
  localparam int unsigned BANKS = 3;
  localparam int unsigned DEPTH = TUG3S * TRACE_LEN;
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam logic [1:0] ACCEPT_REPEATS = 2'd3;

  typedef logic [1:0] bank_t;
  typedef logic [TRACE_W-1:0] pos_t;
  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [BANKS-1:0][7:0] word_t;

  function automatic addr_t ram_addr(tug3_t t, pos_t pos);
    return addr_t'(int'(t) * int'(TRACE_LEN) + int'(pos));
  endfunction

  // per TUG-3 run state, the three banks hold the accepted, previous and current period
  logic  [TUG3S-1:0]      open;
  pos_t  [TUG3S-1:0]      next_pos;
  logic  [TUG3S-1:0]      diff;
  logic  [TUG3S-1:0][1:0] repeats;
  bank_t [TUG3S-1:0]      a_bank;
  bank_t [TUG3S-1:0]      p_bank;
  bank_t [TUG3S-1:0]      w_bank;
  logic  [TUG3S-1:0]      acc_valid;
  logic  [TUG3S-1:0]      acc_long;

  // stage a, order check and read of the word at the byte position
  logic                   len64_q;
  logic                   len_flip;
  logic                   a_j1;
  logic                   a_take;
  logic                   a_seq;
  logic                   a_go;
  logic                   a_break;
  logic                   b_valid;
  tug3_t                  b_tug3;
  pos_t                   b_idx;
  byte_t                  b_data;
  logic                   b_last;
  logic                   b_restart;
  logic                   b_len64;

  assign len_flip = len64_q != j1_len64_i;
  assign a_j1 = beat_valid_i && j1_i;
  assign a_take = a_j1 && beat_cont_i && !hold_i[beat_tug3_i] && !len_flip;
  assign a_seq = (j1_idx_i == '0) || (open[beat_tug3_i] && (j1_idx_i == next_pos[beat_tug3_i]));
  assign a_go = a_take && a_seq;
  assign a_break = beat_valid_i && ((j1_i && !a_seq) || !beat_cont_i);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      len64_q   <= 1'b0;
      b_valid   <= 1'b0;
      b_tug3    <= '0;
      b_idx     <= '0;
      b_data    <= '0;
      b_last    <= 1'b0;
      b_restart <= 1'b0;
      b_len64   <= 1'b0;
    end else begin
      len64_q   <= j1_len64_i;
      b_valid   <= a_go;
      b_tug3    <= beat_tug3_i;
      b_idx     <= j1_idx_i;
      b_data    <= j1_data_i;
      b_last    <= j1_last_i;
      b_restart <= (j1_idx_i == '0) && open[beat_tug3_i];
      b_len64   <= j1_len64_i;
    end
  end

  // Every J1 byte reads its word, whether or not it continues the period, to keep the order check off the
  // address path. The host read takes the port when no J1 byte needs it.
  logic  rd_ok;
  logic  ram_re;
  addr_t ram_raddr;
  word_t ram_rdata;
  word_t ram_wdata;

  assign rd_ok = int'(rd_tug3_i) < int'(TUG3S);
  assign rd_ready_o = !a_j1 && !b_valid;
  assign ram_re = a_j1 || (rd_ready_o && rd_ok);
  assign ram_raddr = a_j1 ? ram_addr(beat_tug3_i, j1_idx_i) : ram_addr(rd_tug3_i, rd_idx_i);

  always_comb begin
    ram_wdata = ram_rdata;
    ram_wdata[w_bank[b_tug3]] = b_data;
  end

  cpd_ram_1r1w #(
      .WIDTH($bits(word_t)),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk    (clk),
      .we_i   (b_valid),
      .waddr_i(ram_addr(b_tug3, b_idx)),
      .wdata_i(ram_wdata),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata)
  );

  // stage b, compare with the previous period and close the period on its last byte
  logic       b_diff;
  logic [1:0] b_repeats;
  logic       b_same;
  logic       b_accept;

  always_comb begin
    b_repeats = b_restart ? 2'd0 : repeats[b_tug3];
    b_diff = (ram_rdata[p_bank[b_tug3]] != b_data) || ((b_idx != '0) && diff[b_tug3]);
    b_same = !b_diff && (b_repeats != '0);
    b_accept = b_valid && b_last && b_same && (b_repeats == ACCEPT_REPEATS - 1'b1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open      <= '0;
      next_pos  <= '0;
      diff      <= '0;
      repeats   <= '0;
      acc_valid <= '0;
      acc_long  <= '0;
      for (int t = 0; t < int'(TUG3S); t++) begin
        a_bank[t] <= 2'd0;
        p_bank[t] <= 2'd1;
        w_bank[t] <= 2'd2;
      end
    end else begin
      if (b_valid) begin
        open[b_tug3]     <= !b_last;
        next_pos[b_tug3] <= b_idx + 1'b1;
        diff[b_tug3]     <= b_diff;
        repeats[b_tug3]  <= b_repeats;
        if (b_last) begin
          if (!b_same) repeats[b_tug3] <= 2'd1;
          else if (b_repeats != ACCEPT_REPEATS) repeats[b_tug3] <= b_repeats + 1'b1;
          p_bank[b_tug3] <= w_bank[b_tug3];
          w_bank[b_tug3] <= 2'd3 ^ a_bank[b_tug3] ^ w_bank[b_tug3];
          if (b_accept) begin
            a_bank[b_tug3]    <= w_bank[b_tug3];
            acc_valid[b_tug3] <= 1'b1;
            acc_long[b_tug3]  <= b_len64;
          end
        end
      end

      // a break, TU-3 AIS or LOP and a length change restart the count
      if (a_break) begin
        open[beat_tug3_i]    <= 1'b0;
        repeats[beat_tug3_i] <= '0;
      end
      for (int t = 0; t < int'(TUG3S); t++) begin
        if (hold_i[t] || len_flip) begin
          open[t]    <= 1'b0;
          repeats[t] <= '0;
        end
      end
    end
  end

  // read data, zero beyond the accepted length and without an accepted trace
  bank_t rd_bank_q;
  logic  rd_keep_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_bank_q <= '0;
      rd_keep_q <= 1'b0;
    end else begin
      rd_bank_q <= a_bank[rd_tug3_i];
      rd_keep_q <= rd_ready_o && rd_ok && acc_valid[rd_tug3_i] &&
          (acc_long[rd_tug3_i] || (rd_idx_i < pos_t'(SHORT_LEN)));
    end
  end

  assign rd_byte_o   = rd_keep_q ? ram_rdata[rd_bank_q] : 8'h00;
  assign rd_valid_o  = rd_ok && acc_valid[rd_tug3_i];
  assign rd_long_o   = rd_ok && acc_long[rd_tug3_i];
  assign rd_change_o = b_accept && (b_tug3 == rd_tug3_i);

`ifndef SYNTHESIS
  a_tug3_range :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    beat_valid_i |-> int'(beat_tug3_i) < int'(TUG3S));
  // the word is read a cycle before it is written back, so one TUG-3 never has two J1 bytes in a row
  a_j1_apart :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    a_j1 && b_valid |-> beat_tug3_i != b_tug3);
  a_banks_apart :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    b_valid |-> (w_bank[b_tug3] != a_bank[b_tug3]) && (w_bank[b_tug3] != p_bank[b_tug3]) &&
                (w_bank[b_tug3] != 2'd3));
  a_long_accepted :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) rd_long_o |-> rd_valid_o);
`endif

endmodule
