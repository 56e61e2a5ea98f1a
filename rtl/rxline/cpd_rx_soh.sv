module cpd_rx_soh
  import cpd_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  cpd_cfg_rxsoh_t          cfg_i,
    input  cpd_cfg_rxline_t         cfg_line_i,
    input  cpd_rx_beat_t            beat_i,
    input  logic                    los_i,
    input  logic                    lof_i,
    input  logic            [N-1:0] ptr_inc_i,
    input  logic            [N-1:0] ptr_dec_i,
    input  logic            [N-1:0] ptr_ndf_i,
    output cpd_rx_beat_t            beat_o,
    output cpd_line_sts_t           sts_o,

    input  logic                 tx_clk,
    input  logic                 tx_rst_n,
    output logic                 rpt_valid_o,
    output cpd_rx_report_t       rpt_o,
    output logic                 dccr_valid_o,
    output logic           [7:0] dccr_data_o,
    input  logic                 dccr_ready_i,
    output logic                 dccm_valid_o,
    output logic           [7:0] dccm_data_o,
    input  logic                 dccm_ready_i,
    output logic                 dccr_ovf_o,
    output logic                 dccm_ovf_o
);

  localparam int unsigned BEAT_LAT = 2;
  localparam int unsigned B2_BYTES = 3 * N;
  localparam int unsigned RSOH_COLS = 9 * N;
  localparam int unsigned DCCR_DEPTH_LOG2 = 5;
  localparam int unsigned DCCM_DEPTH_LOG2 = 6;
  localparam int unsigned RPT_DEPTH_LOG2 = 2;
  localparam int unsigned K_REPEATS = 3;
  localparam int unsigned S1_REPEATS = 8;
  localparam int unsigned M1_MAX = (N == 1) ? 24 : ((24 * N < 255) ? 24 * N : 255);
  localparam int unsigned WINDOW_SUM_W = 11;
  localparam logic [2:0] K2_MS_AIS = 3'b111;
  localparam logic [2:0] K2_MS_RDI = 3'b110;

  function automatic logic [3:0] popcount8(byte_t b);
    logic [3:0] n;
    n = '0;
    for (int i = 0; i < 8; i++) n = n + 4'(b[i]);
    return n;
  endfunction

  // pass-through to the pointer interpreter
  cpd_pipe #(
      .T    (cpd_rx_beat_t),
      .DEPTH(BEAT_LAT)
  ) u_beat_pipe (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  (beat_i),
      .q_o  (beat_o)
  );

  // byte positions
  cpd_rx_beat_t beat_q;
  logic         at_b1;
  logic         at_b2;
  logic         at_k1;
  logic         at_k2;
  logic         at_s1;
  logic         at_m1;
  logic         at_j0;
  logic         at_e1;
  logic         at_f1;
  logic         at_e2;
  logic         at_dccr;
  logic         at_dccm;
  logic         in_rsoh;
  logic         dcc_col;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
    end else begin
      beat_q <= beat_i;
    end
  end

  assign dcc_col = (beat_q.pos.col == '0) || (beat_q.pos.col == col_t'(3 * N)) ||
      (beat_q.pos.col == col_t'(6 * N));
  assign in_rsoh = (beat_q.pos.row < row_t'(3)) && (beat_q.pos.col < col_t'(RSOH_COLS));
  assign at_b1 = beat_q.valid && (beat_q.pos.row == row_t'(1)) && (beat_q.pos.col == '0);
  assign at_b2 = beat_q.valid && (beat_q.pos.row == row_t'(4)) &&
      (beat_q.pos.col < col_t'(B2_BYTES));
  assign at_k1 = beat_q.valid && (beat_q.pos.row == row_t'(4)) && (beat_q.pos.col == col_t'(3 * N));
  assign at_k2 = beat_q.valid && (beat_q.pos.row == row_t'(4)) && (beat_q.pos.col == col_t'(6 * N));
  assign at_s1 = beat_q.valid && (beat_q.pos.row == row_t'(8)) && (beat_q.pos.col == '0);
  assign at_m1 = beat_q.valid && (beat_q.pos.row == row_t'(8)) &&
      (beat_q.pos.col == col_t'(COL_M1));
  assign at_j0 = beat_q.valid && (beat_q.pos.row == '0) && (beat_q.pos.col == col_t'(6 * N));
  assign at_e1 = beat_q.valid && !lof_i && (beat_q.pos.row == row_t'(1)) &&
      (beat_q.pos.col == col_t'(3 * N));
  assign at_f1 = beat_q.valid && !lof_i && (beat_q.pos.row == row_t'(1)) &&
      (beat_q.pos.col == col_t'(6 * N));
  assign at_e2 = beat_q.valid && !lof_i && (beat_q.pos.row == row_t'(8)) &&
      (beat_q.pos.col == col_t'(6 * N));
  assign at_dccr = beat_q.valid && !lof_i && (beat_q.pos.row == row_t'(2)) && dcc_col;
  assign at_dccm = beat_q.valid && !lof_i && (beat_q.pos.row >= row_t'(5)) &&
      (beat_q.pos.row <= row_t'(7)) && dcc_col;

  // whole-frame tracking, so parity of a partial frame is never checked
  row_t prev_row;
  col_t prev_col;
  logic next_in_line;
  logic run_ok;
  logic frame_ok;
  logic frame_end;

  always_comb begin
    if (prev_col == col_t'(COLS - 1)) begin
      next_in_line = (beat_q.pos.col == '0) &&
          (beat_q.pos.row == ((prev_row == row_t'(ROWS - 1)) ? '0 : prev_row + 1'b1));
    end else begin
      next_in_line = (beat_q.pos.col == prev_col + 1'b1) && (beat_q.pos.row == prev_row);
    end
  end

  assign frame_end = beat_q.valid && beat_q.pos.fs;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_row <= '0;
      prev_col <= '0;
      run_ok   <= 1'b0;
      frame_ok <= 1'b0;
    end else if (!beat_q.valid) begin
      run_ok <= 1'b0;
    end else begin
      prev_row <= beat_q.pos.row;
      prev_col <= beat_q.pos.col;
      if (beat_q.pos.fs) begin
        frame_ok <= run_ok && next_in_line;
        run_ok   <= 1'b1;
      end else if (!next_in_line) begin
        run_ok <= 1'b0;
      end
    end
  end

  // B1 over the scrambled frame
  byte_t       b1_acc;
  byte_t       b1_calc;
  logic  [3:0] b1_err;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b1_acc  <= '0;
      b1_calc <= '0;
      b1_err  <= '0;
    end else begin
      if (frame_end) begin
        b1_calc <= b1_acc;
        b1_acc  <= beat_q.scr;
      end else if (beat_q.valid) begin
        b1_acc <= b1_acc ^ beat_q.scr;
      end

      if (frame_end) begin
        b1_err <= '0;
      end else if (at_b1 && frame_ok) begin
        b1_err <= popcount8(b1_calc ^ beat_q.data);
      end
    end
  end

  // B2 over the descrambled frame without the RSOH, one byte lane per column modulo 3N
  byte_t [B2_BYTES-1:0] b2_acc;
  byte_t [B2_BYTES-1:0] b2_calc;
  byte_t                b2_in;
  logic  [         9:0] b2_err;

  assign b2_in = in_rsoh ? '0 : beat_q.data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b2_acc  <= '0;
      b2_calc <= '0;
      b2_err  <= '0;
    end else begin
      if (frame_end) begin
        b2_calc <= b2_acc;
        b2_acc  <= '0;
      end else if (beat_q.valid) begin
        b2_acc <= {b2_acc[B2_BYTES-2:0], b2_acc[B2_BYTES-1] ^ b2_in};
        if (at_b2) begin
          b2_calc <= {b2_calc[B2_BYTES-2:0], 8'h00};
        end
      end

      if (frame_end) begin
        b2_err <= '0;
      end else if (at_b2 && frame_ok) begin
        b2_err <= b2_err + 10'(popcount8(b2_calc[B2_BYTES-1] ^ beat_q.data));
      end
    end
  end

  // K1 and K2 filters
  byte_t        k1_rx;
  logic  [12:0] aps_last;
  logic  [12:0] aps_acc;
  logic  [ 1:0] aps_repeats;
  logic  [ 2:0] ms_last;
  logic  [ 2:0] ms_acc;
  logic  [ 1:0] ms_repeats;
  logic  [15:0] k_reported;
  logic         k_change;
  logic  [12:0] aps_new;

  assign aps_new = {k1_rx, beat_q.data[7:3]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      k1_rx <= '0;
      aps_last <= '0;
      aps_acc <= '0;
      aps_repeats <= '0;
      ms_last <= '0;
      ms_acc <= '0;
      ms_repeats <= '0;
    end else if (lof_i) begin
      aps_repeats <= '0;
      ms_repeats <= '0;
      ms_acc <= '0;
    end else begin
      if (at_k1) k1_rx <= beat_q.data;

      if (at_k2) begin
        if ((aps_new != aps_last) || (aps_repeats == '0)) begin
          aps_last <= aps_new;
          aps_repeats <= 2'd1;
        end else if (aps_repeats + 2'd1 >= 2'(K_REPEATS)) begin
          aps_repeats <= 2'(K_REPEATS);
          aps_acc <= aps_last;
        end else begin
          aps_repeats <= aps_repeats + 2'd1;
        end

        if ((beat_q.data[2:0] != ms_last) || (ms_repeats == '0)) begin
          ms_last <= beat_q.data[2:0];
          ms_repeats <= 2'd1;
        end else if (ms_repeats + 2'd1 >= 2'(K_REPEATS)) begin
          ms_repeats <= 2'(K_REPEATS);
          ms_acc <= ms_last;
        end else begin
          ms_repeats <= ms_repeats + 2'd1;
        end
      end
    end
  end

  // the event follows every change of the reported value, including the clear of the code by LOF
  assign k_change = ({aps_acc, ms_acc} != k_reported);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      k_reported <= '0;
    end else if (frame_end) begin
      k_reported <= {aps_acc, ms_acc};
    end
  end

  // S1 filter and M1
  logic [3:0] s1_last;
  logic [3:0] s1_acc;
  logic [3:0] s1_repeats;
  logic       s1_change;
  logic [9:0] m1_rei;
  logic [7:0] m1_value;

  assign m1_value = (N == 1) ? {1'b0, beat_q.data[6:0]} : beat_q.data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_last <= '0;
      s1_acc <= '0;
      s1_repeats <= '0;
      s1_change <= 1'b0;
      m1_rei <= '0;
    end else begin
      if (frame_end) begin
        s1_change <= 1'b0;
        m1_rei <= '0;
      end

      if (lof_i) begin
        s1_repeats <= '0;
      end else if (at_s1) begin
        if ((beat_q.data[3:0] != s1_last) || (s1_repeats == '0)) begin
          s1_last <= beat_q.data[3:0];
          s1_repeats <= 4'd1;
        end else if (s1_repeats + 4'd1 >= 4'(S1_REPEATS)) begin
          s1_repeats <= 4'(S1_REPEATS);
          if (s1_acc != s1_last) begin
            s1_acc <= s1_last;
            s1_change <= 1'b1;
          end
        end else begin
          s1_repeats <= s1_repeats + 4'd1;
        end
      end

      // out-of-range values read as zero
      if (at_m1 && !lof_i) begin
        m1_rei <= (int'(m1_value) <= int'(M1_MAX)) ? 10'(m1_value) : '0;
      end
    end
  end

  // J0 trace
  logic             j0_change;
  logic             j0_change_frame;
  logic             j0_tim;

  logic [15:0][7:0] j0_accepted;
  /* verilator lint_off UNUSEDSIGNAL */
  // the report carries the trace, which reads as zero until one is accepted
  logic             j0_accepted_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  cpd_trace16 u_j0 (
      .clk             (clk),
      .rst_n           (rst_n),
      .tim_en_i        (cfg_i.j0_tim_en),
      .expected_i      (cfg_line_i.j0_exp[15:1]),
      .clear_i         (1'b0),
      .hold_i          (lof_i),
      .byte_valid_i    (at_j0),
      .byte_i          (beat_q.data),
      .change_o        (j0_change),
      .tim_o           (j0_tim),
      .accepted_o      (j0_accepted),
      .accepted_valid_o(j0_accepted_valid)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      j0_change_frame <= 1'b0;
    end else if (frame_end) begin
      j0_change_frame <= j0_change;
    end else if (j0_change) begin
      j0_change_frame <= 1'b1;
    end
  end

  // pointer events of the current frame
  logic [N-1:0] inc_frame;
  logic [N-1:0] dec_frame;
  logic [N-1:0] ndf_frame;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inc_frame <= '0;
      dec_frame <= '0;
      ndf_frame <= '0;
    end else if (frame_end) begin
      inc_frame <= '0;
      dec_frame <= '0;
      ndf_frame <= '0;
    end else begin
      inc_frame <= inc_frame | ptr_inc_i;
      dec_frame <= dec_frame | ptr_dec_i;
      ndf_frame <= ndf_frame | ptr_ndf_i;
    end
  end

  // orderwire bytes of the current frame
  byte_t       ow_e1;
  byte_t       ow_f1;
  byte_t       ow_e2;
  logic  [2:0] ow_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ow_e1   <= '0;
      ow_f1   <= '0;
      ow_e2   <= '0;
      ow_seen <= '0;
    end else begin
      if (frame_end) ow_seen <= '0;
      if (at_e1) begin
        ow_e1      <= beat_q.data;
        ow_seen[0] <= 1'b1;
      end
      if (at_f1) begin
        ow_f1      <= beat_q.data;
        ow_seen[1] <= 1'b1;
      end
      if (at_e2) begin
        ow_e2      <= beat_q.data;
        ow_seen[2] <= 1'b1;
      end
    end
  end

  // server signal fail, and frames whose B2 must not count
  logic       ssf;
  logic       ssf_frame;
  logic       b2_void;
  logic [9:0] b2_count;

  assign ssf = los_i || lof_i || (ms_acc == K2_MS_AIS);
  assign b2_void = ssf || ssf_frame;
  assign b2_count = b2_void ? '0 : b2_err;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ssf_frame <= 1'b0;
    end else if (frame_end) begin
      ssf_frame <= ssf;
    end else if (ssf) begin
      ssf_frame <= 1'b1;
    end
  end

  // frame report, built from the frame that ends here
  cpd_rx_report_t report;
  logic           report_ready;

  always_comb begin
    report = '0;
    report.b1_err = b1_err;
    report.b2_err = b2_count;
    report.m1_rei = m1_rei;
    report.k1 = aps_acc[12:5];
    report.k2 = {aps_acc[4:0], ms_acc};
    report.k_change = k_change;
    report.s1 = s1_acc;
    report.s1_change = s1_change;
    report.j0_change = j0_change_frame;
    report.j0 = j0_accepted;
    report.e1 = ow_e1;
    report.f1 = ow_f1;
    report.e2 = ow_e2;
    report.ow_valid = &ow_seen;
    report.ptr_inc = inc_frame | ptr_inc_i;
    report.ptr_dec = dec_frame | ptr_dec_i;
    report.ptr_ndf = ndf_frame | ptr_ndf_i;
  end

  // B2 excessive and degraded, decided at the end of every window
  logic [             3:0] window_frames;
  logic [WINDOW_SUM_W-1:0] window_sum;
  logic [WINDOW_SUM_W-1:0] window_total;
  logic [             3:0] window_len;
  logic                    b2_exc;
  logic                    b2_deg;

  assign window_len = (cfg_i.b2_window == '0) ? 4'd1 : cfg_i.b2_window;
  assign window_total = (int'(window_sum) + int'(b2_count) > int'({WINDOW_SUM_W{1'b1}})) ?
      '1 : window_sum + WINDOW_SUM_W'(b2_count);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_frames <= '0;
      window_sum <= '0;
      b2_exc <= 1'b0;
      b2_deg <= 1'b0;
    end else if (ssf) begin
      window_frames <= '0;
      window_sum <= '0;
      b2_exc <= 1'b0;
      b2_deg <= 1'b0;
    end else if (frame_end) begin
      if (ssf_frame) begin
        window_frames <= '0;
        window_sum <= '0;
      end else if (window_frames + 4'd1 >= window_len) begin
        b2_exc <= (cfg_i.b2_exc_thr != '0) && (window_total >= WINDOW_SUM_W'(cfg_i.b2_exc_thr));
        b2_deg <= (cfg_i.b2_deg_thr != '0) && (window_total >= WINDOW_SUM_W'(cfg_i.b2_deg_thr));
        window_frames <= '0;
        window_sum <= '0;
      end else begin
        window_frames <= window_frames + 4'd1;
        window_sum <= window_total;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sts_o <= '0;
    end else begin
      sts_o <= '0;
      sts_o.ms_ais <= !lof_i && (ms_acc == K2_MS_AIS);
      sts_o.ms_rdi <= !lof_i && (ms_acc == K2_MS_RDI);
      sts_o.b2_exc <= b2_exc;
      sts_o.b2_deg <= b2_deg;
      sts_o.j0_tim <= j0_tim;
    end
  end

  // report FIFO, drained every transmit cycle
  logic report_flush;
  /* verilator lint_off UNUSEDSIGNAL */
  logic report_flush_tx;
  /* verilator lint_on UNUSEDSIGNAL */

  // each FIFO side takes only its own domain's reset, and a reset of either side flushes the FIFO
  cpd_async_fifo #(
      .WIDTH     ($bits(cpd_rx_report_t)),
      .DEPTH_LOG2(RPT_DEPTH_LOG2)
  ) u_rpt_fifo (
      .wclk    (clk),
      .wrst_n  (rst_n),
      .wvalid_i(frame_end),
      .wdata_i (report),
      .wready_o(report_ready),
      .wflush_o(report_flush),
      .rclk    (tx_clk),
      .rrst_n  (tx_rst_n),
      .rvalid_o(rpt_valid_o),
      .rdata_o (rpt_o),
      .rready_i(1'b1),
      .rflush_o(report_flush_tx)
  );

  // DCC FIFOs
  logic dccr_room;
  logic dccm_room;
  logic dccr_flush_rx;
  logic dccm_flush_rx;
  logic dccr_flush_tx;
  logic dccm_flush_tx;
  logic dccr_drop_toggle;
  logic dccm_drop_toggle;

  cpd_async_fifo #(
      .WIDTH     (8),
      .DEPTH_LOG2(DCCR_DEPTH_LOG2)
  ) u_dccr_fifo (
      .wclk    (clk),
      .wrst_n  (rst_n),
      .wvalid_i(at_dccr),
      .wdata_i (beat_q.data),
      .wready_o(dccr_room),
      .wflush_o(dccr_flush_rx),
      .rclk    (tx_clk),
      .rrst_n  (tx_rst_n),
      .rvalid_o(dccr_valid_o),
      .rdata_o (dccr_data_o),
      .rready_i(dccr_ready_i),
      .rflush_o(dccr_flush_tx)
  );

  cpd_async_fifo #(
      .WIDTH     (8),
      .DEPTH_LOG2(DCCM_DEPTH_LOG2)
  ) u_dccm_fifo (
      .wclk    (clk),
      .wrst_n  (rst_n),
      .wvalid_i(at_dccm),
      .wdata_i (beat_q.data),
      .wready_o(dccm_room),
      .wflush_o(dccm_flush_rx),
      .rclk    (tx_clk),
      .rrst_n  (tx_rst_n),
      .rvalid_o(dccm_valid_o),
      .rdata_o (dccm_data_o),
      .rready_i(dccm_ready_i),
      .rflush_o(dccm_flush_tx)
  );

  // a dropped byte flips a toggle; the DCC bytes are at least three cycles apart, so no flip is lost
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dccr_drop_toggle <= 1'b0;
      dccm_drop_toggle <= 1'b0;
    end else begin
      if (at_dccr && !dccr_room && !dccr_flush_rx) dccr_drop_toggle <= !dccr_drop_toggle;
      if (at_dccm && !dccm_room && !dccm_flush_rx) dccm_drop_toggle <= !dccm_drop_toggle;
    end
  end

  logic [1:0] drop_sync;
  logic [1:0] drop_seen;
  logic [1:0] drop_seen_q;

  cpd_sync_bits #(
      .WIDTH(2)
  ) u_drop_sync (
      .clk  (tx_clk),
      .rst_n(tx_rst_n),
      .d_i  ({dccm_drop_toggle, dccr_drop_toggle}),
      .q_o  (drop_sync)
  );

  // The edge is taken one stage behind the FIFO flush level, so the clear of a toggle by a receive reset
  // never reads as a drop.
  always_ff @(posedge tx_clk or negedge tx_rst_n) begin
    if (!tx_rst_n) begin
      drop_seen   <= '0;
      drop_seen_q <= '0;
    end else begin
      drop_seen   <= drop_sync;
      drop_seen_q <= drop_seen;
    end
  end

  assign dccr_ovf_o = !dccr_flush_tx && (drop_seen[0] ^ drop_seen_q[0]);
  assign dccm_ovf_o = !dccm_flush_tx && (drop_seen[1] ^ drop_seen_q[1]);

`ifndef SYNTHESIS
  cpd_rx_beat_t                beat_seen      [BEAT_LAT];
  logic         [BEAT_LAT-1:0] run_seen;
  logic                        report_unknown;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_seen <= '0;
    end else begin
      run_seen <= {run_seen[BEAT_LAT-2:0], 1'b1};
    end
  end

  always_ff @(posedge clk) begin
    beat_seen[0] <= beat_i;
    for (int i = 1; i < int'(BEAT_LAT); i++) beat_seen[i] <= beat_seen[i-1];
  end

  assign report_unknown = $isunknown(rpt_o);

  a_beat_latency :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    run_seen[BEAT_LAT-1] |-> beat_o == beat_seen[BEAT_LAT-1]
  );
  a_report_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) frame_end && !report_flush |-> report_ready);
  a_report_known :
  assert property (@(posedge tx_clk) disable iff (!tx_rst_n) rpt_valid_o |-> !report_unknown);
  a_dcc_spacing :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    (at_dccr || at_dccm) |=> !(at_dccr || at_dccm) ##1 !(at_dccr || at_dccm)
  );
`endif

endmodule
