module cpd_tx_soh
  import cpd_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  cpd_cfg_txport_t [1:0] cfg_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // position is decoded here, so the beat flags and side band are not needed
    input  cpd_tx_beat_t          beat_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  cpd_line_sts_t         line_sts_i [2],
    input  logic                  rpt_valid_i[2],
    input  cpd_rx_report_t        rpt_i      [2],
    output logic            [1:0] dcc_pop_o  [2],
    input  logic            [1:0] dcc_avail_i[2],
    input  logic            [7:0] dcc_byte_i [2][2],
    output logic            [7:0] tx_w_data_o,
    output logic            [7:0] tx_e_data_o
);

  localparam int unsigned PORTS = 2;
  localparam int unsigned B2_BYTES = 3 * N;
  localparam int unsigned B2_IDX_W = $clog2(B2_BYTES);
  localparam int unsigned DCCR = 0;
  localparam int unsigned DCCM = 1;
  localparam int unsigned M1_MAX = (N == 1) ? 24 : 255;
  localparam int unsigned M1_W = 8;
  localparam logic [7:0] Z0_BYTE = 8'hCC;
  localparam logic [7:0] DCC_IDLE = 8'h7E;
  localparam logic [6:0] SCR_SEED = 7'h7F;
  localparam logic [2:0] K2_MS_RDI = 3'b110;

  // byte kinds of the section overhead
  typedef enum logic [3:0] {
    SOH_NONE,
    SOH_ZERO,
    SOH_A1,
    SOH_A2,
    SOH_J0,
    SOH_Z0,
    SOH_B1,
    SOH_E1,
    SOH_F1,
    SOH_DCCR,
    SOH_B2,
    SOH_K1,
    SOH_K2,
    SOH_DCCM,
    SOH_S1,
    SOH_M1
  } soh_kind_e;

  typedef struct packed {
    cpd_pos_t            pos;
    byte_t               data;
    soh_kind_e           kind;
    logic                e2;
    logic                rsoh;
    logic                scr_skip;
    logic                scr_seed;
    logic [B2_IDX_W-1:0] b2_idx;
  } stage_t;

  typedef struct packed {
    cpd_pos_t            pos;
    logic                rsoh;
    logic                scr_skip;
    logic                scr_seed;
    logic [B2_IDX_W-1:0] b2_idx;
  } scr_stage_t;

  // settings of one port for the frame on the stream
  typedef struct packed {
    logic       force_ms_ais;
    logic       force_ms_rdi;
    logic       auto_ms_rdi;
    logic       b1_inv;
    logic       b2_inv;
    logic [7:0] k1;
    logic [7:0] k2;
    logic [3:0] s1;
    logic [7:0] e1;
    logic [7:0] f1;
    logic [7:0] e2;
    byte_t      j0;
  } frame_cfg_t;

  function automatic logic [14:0] scramble_step(logic [6:0] state);
    logic [6:0] s;
    logic [7:0] ks;
    s = state;
    for (int i = 7; i >= 0; i--) begin
      ks[i] = s[6];
      s = {s[5:0], s[6] ^ s[5]};
    end
    return {ks, s};
  endfunction

  stage_t                    st1;
  stage_t                    dec;
  scr_stage_t                st2;
  logic       [B2_IDX_W-1:0] b2_idx_next;
  byte_t                     raw           [PORTS];
  byte_t                     raw_q         [PORTS];
  byte_t                     out           [PORTS];
  byte_t                     out_q         [PORTS];
  byte_t                     b1_acc        [PORTS];
  byte_t                     b1_prev       [PORTS];
  byte_t                     b2_acc        [PORTS] [B2_BYTES];
  byte_t                     b2_prev       [PORTS] [B2_BYTES];
  logic       [    M1_W-1:0] m1_pend       [PORTS];
  logic       [         3:0] j0_idx;
  frame_cfg_t [   PORTS-1:0] frame_cfg;
  logic       [   PORTS-1:0] rdi;
  logic       [         1:0] parity_frames;
  logic                      parity_valid;
  logic       [         6:0] lfsr;
  logic       [         6:0] lfsr_use;
  logic       [        14:0] scr;

  // position decode
  always_comb begin
    logic [COL_W-1:0] c;
    logic             third;
    c = beat_i.pos.col;
    third = (c == '0) || (c == COL_W'(3 * N)) || (c == COL_W'(6 * N));
    b2_idx_next = '0;
    if (c != '0) begin
      b2_idx_next = (st1.b2_idx == B2_IDX_W'(B2_BYTES - 1)) ? '0 : st1.b2_idx + 1'b1;
    end

    dec = '0;
    dec.pos = beat_i.pos;
    dec.data = beat_i.data;
    dec.b2_idx = b2_idx_next;
    dec.kind = SOH_NONE;
    dec.scr_skip = (beat_i.pos.row == '0) && (c < COL_W'(SOH_COLS));
    dec.scr_seed = (beat_i.pos.row == '0) && (c == COL_W'(SOH_COLS));
    dec.rsoh = (beat_i.pos.row < ROW_W'(3)) && (c < COL_W'(SOH_COLS));
    if (c < COL_W'(SOH_COLS) && beat_i.pos.row != ROW_W'(3)) begin
      dec.kind = SOH_ZERO;
      case (beat_i.pos.row)
        ROW_W'(0): begin
          if (c < COL_W'(3 * N)) dec.kind = SOH_A1;
          else if (c < COL_W'(6 * N)) dec.kind = SOH_A2;
          else if (c == COL_W'(COL_J0)) dec.kind = SOH_J0;
          else dec.kind = SOH_Z0;
        end
        ROW_W'(1): begin
          if (c == '0) dec.kind = SOH_B1;
          else if (c == COL_W'(3 * N)) dec.kind = SOH_E1;
          else if (c == COL_W'(6 * N)) dec.kind = SOH_F1;
        end
        ROW_W'(2): begin
          if (third) dec.kind = SOH_DCCR;
        end
        ROW_W'(4): begin
          if (c < COL_W'(3 * N)) dec.kind = SOH_B2;
          else if (c == COL_W'(3 * N)) dec.kind = SOH_K1;
          else if (c == COL_W'(6 * N)) dec.kind = SOH_K2;
        end
        ROW_W'(5), ROW_W'(6), ROW_W'(7): begin
          if (third) dec.kind = SOH_DCCM;
        end
        ROW_W'(8): begin
          if (c == '0) dec.kind = SOH_S1;
          else if (c == COL_W'(COL_M1)) dec.kind = SOH_M1;
          else if (c == COL_W'(6 * N)) dec.e2 = 1'b1;
        end
        default: dec.kind = SOH_ZERO;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st1 <= '0;
    end else begin
      st1 <= dec;
    end
  end

  // Take the settings at the frame start on beat_i, not straight from cfg_i. The beats lag the timing
  // generator, whose frame end flips the active copy, so cfg_i changes while the old frame is still arriving.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      j0_idx <= '0;
      for (int p = 0; p < int'(PORTS); p++) frame_cfg[p] <= '0;
    end else if (beat_i.pos.fs) begin
      j0_idx <= j0_idx + 1'b1;
      for (int p = 0; p < int'(PORTS); p++) begin
        frame_cfg[p] <= '{
            force_ms_ais: cfg_i[p].force_ms_ais,
            force_ms_rdi: cfg_i[p].force_ms_rdi,
            auto_ms_rdi: cfg_i[p].auto_ms_rdi,
            b1_inv: cfg_i[p].b1_inv,
            b2_inv: cfg_i[p].b2_inv,
            k1: cfg_i[p].k1,
            k2: cfg_i[p].k2,
            s1: cfg_i[p].s1,
            e1: cfg_i[p].e1,
            f1: cfg_i[p].f1,
            e2: cfg_i[p].e2,
            j0: cfg_i[p].j0[j0_idx]
        };
      end
    end
  end

  // ms-rdi
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdi <= '0;
    end else begin
      for (int p = 0; p < int'(PORTS); p++) begin
        rdi[p] <= frame_cfg[p].force_ms_rdi || (frame_cfg[p].auto_ms_rdi &&
                  (line_sts_i[p].los || line_sts_i[p].lof || line_sts_i[p].ms_ais));
      end
    end
  end

  // m1 pending count, cleared when sent so that every report is sent once
  for (genvar p = 0; p < PORTS; p++) begin : g_m1
    logic [M1_W:0] base;
    logic [  10:0] sum;
    logic          sent;

    assign sent = (st1.kind == SOH_M1);
    assign base = sent ? '0 : {1'b0, m1_pend[p]};
    assign sum  = 11'(base) + 11'(rpt_i[p].b2_err);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        m1_pend[p] <= '0;
      end else if (rpt_valid_i[p]) begin
        m1_pend[p] <= (sum > 11'(M1_MAX)) ? M1_W'(M1_MAX) : M1_W'(sum);
      end else if (sent) begin
        m1_pend[p] <= '0;
      end
    end
  end

  // section overhead bytes before scrambling
  always_comb begin
    for (int p = 0; p < int'(PORTS); p++) begin
      dcc_pop_o[p] = '0;
      raw[p] = st1.data;
      case (st1.kind)
        SOH_ZERO: raw[p] = 8'h00;
        SOH_A1:   raw[p] = A1_BYTE;
        SOH_A2:   raw[p] = A2_BYTE;
        SOH_J0:   raw[p] = frame_cfg[p].j0;
        SOH_Z0:   raw[p] = Z0_BYTE;
        SOH_B1:   raw[p] = b1_prev[p] ^ {8{frame_cfg[p].b1_inv}};
        SOH_E1:   raw[p] = frame_cfg[p].e1;
        SOH_F1:   raw[p] = frame_cfg[p].f1;
        SOH_B2:   raw[p] = b2_prev[p][st1.b2_idx] ^ {8{frame_cfg[p].b2_inv}};
        SOH_K1:   raw[p] = frame_cfg[p].k1;
        SOH_K2:   raw[p] = {frame_cfg[p].k2[7:3], rdi[p] ? K2_MS_RDI : frame_cfg[p].k2[2:0]};
        SOH_S1:   raw[p] = {4'h0, frame_cfg[p].s1};
        SOH_M1:   raw[p] = m1_pend[p];
        SOH_DCCR: begin
          dcc_pop_o[p][DCCR] = dcc_avail_i[p][DCCR];
          raw[p] = dcc_avail_i[p][DCCR] ? dcc_byte_i[p][DCCR] : DCC_IDLE;
        end
        SOH_DCCM: begin
          dcc_pop_o[p][DCCM] = dcc_avail_i[p][DCCM];
          raw[p] = dcc_avail_i[p][DCCM] ? dcc_byte_i[p][DCCM] : DCC_IDLE;
        end
        default:  raw[p] = st1.data;
      endcase
      if (st1.e2) begin
        raw[p] = frame_cfg[p].e2;
      end
      if (frame_cfg[p].force_ms_ais && !st1.rsoh) begin
        raw[p] = 8'hFF;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st2 <= '0;
      for (int p = 0; p < int'(PORTS); p++) raw_q[p] <= '0;
    end else begin
      st2.pos      <= st1.pos;
      st2.rsoh     <= st1.rsoh;
      st2.scr_skip <= st1.scr_skip;
      st2.scr_seed <= st1.scr_seed;
      st2.b2_idx   <= st1.b2_idx;
      for (int p = 0; p < int'(PORTS); p++) raw_q[p] <= raw[p];
    end
  end

  // frame-synchronous scrambler, row 0 of the soh is sent in clear
  assign lfsr_use = st2.scr_seed ? SCR_SEED : lfsr;
  assign scr = scramble_step(lfsr_use);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lfsr <= SCR_SEED;
    end else if (!st2.scr_skip) begin
      lfsr <= scr[6:0];
    end
  end

  always_comb begin
    for (int p = 0; p < int'(PORTS); p++) begin
      out[p] = st2.scr_skip ? raw_q[p] : raw_q[p] ^ scr[14:7];
    end
  end

  // Send zero parity for the first frame after reset and for the partial frame before it, because upstream
  // units fill the first frame partly from state that leaves reset undefined.
  assign parity_valid = (parity_frames == 2'd2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_frames <= '0;
    end else if (st2.pos.fs && !parity_valid) begin
      parity_frames <= parity_frames + 2'd1;
    end
  end

  // b1 over scrambled bytes, b2 over the multiplex section before scrambling
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < int'(PORTS); p++) begin
        b1_acc[p]  <= '0;
        b1_prev[p] <= '0;
        for (int i = 0; i < int'(B2_BYTES); i++) begin
          b2_acc[p][i]  <= '0;
          b2_prev[p][i] <= '0;
        end
      end
    end else begin
      for (int p = 0; p < int'(PORTS); p++) begin
        if (st2.pos.fs) begin
          b1_prev[p] <= parity_valid ? b1_acc[p] : '0;
          b1_acc[p]  <= out[p];
          for (int i = 0; i < int'(B2_BYTES); i++) begin
            b2_prev[p][i] <= parity_valid ? b2_acc[p][i] : '0;
            b2_acc[p][i]  <= '0;
          end
        end else begin
          b1_acc[p] <= b1_acc[p] ^ out[p];
          if (!st2.rsoh) begin
            b2_acc[p][st2.b2_idx] <= b2_acc[p][st2.b2_idx] ^ raw_q[p];
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < int'(PORTS); p++) out_q[p] <= '0;
    end else begin
      for (int p = 0; p < int'(PORTS); p++) out_q[p] <= out[p];
    end
  end

  assign tx_w_data_o = out_q[0];
  assign tx_e_data_o = out_q[1];

`ifndef SYNTHESIS
  a_pos_latency :
  assert property (@(posedge clk) disable iff (!rst_n) ##2 (st2.pos == $past(beat_i.pos, 2)));
  a_b2_index :
  assert property (
    @(posedge clk) disable iff (!rst_n) int'(st1.b2_idx) == int'(st1.pos.col) % int'(B2_BYTES)
  );
  a_settings_per_frame :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      frame_cfg
  ) |-> $past(
      beat_i.pos.fs
  ));
  a_pop_only_when_avail :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    ((dcc_pop_o[0] & ~dcc_avail_i[0]) == '0) && ((dcc_pop_o[1] & ~dcc_avail_i[1]) == '0)
  );
  a_beat_continuous :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 ($past(
      beat_i.pos.col
  ) != COL_W'(COLS - 1)) |-> (beat_i.pos.col == $past(
      beat_i.pos.col
  ) + 1'b1) || (beat_i.pos.col == '0));
`endif

endmodule
