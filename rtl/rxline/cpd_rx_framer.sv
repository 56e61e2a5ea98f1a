module cpd_rx_framer
  import cpd_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  cpd_cfg_framer_t       cfg_i,
    input  logic            [7:0] data_i,
    output cpd_rx_beat_t          beat_o,
    output logic                  los_o,
    output logic                  oof_o,
    output logic                  lof_o
);

  localparam int unsigned OFFSETS = 8;
  localparam int unsigned CANDS = 4;
  localparam int unsigned FALLBACK_SIGHTINGS = 4;
  localparam int unsigned H = HUNT_BYTES;
  localparam int unsigned PHASE_W = $clog2(FRAME_CYCLES);
  localparam int unsigned CHECK_COL = 3 * N + H - 1;
  localparam int unsigned B1_GAP = COLS - CHECK_COL;
  localparam int unsigned SCR_START_COL = 9 * N;
  localparam int unsigned SCR_BYTES_TO_B1 = COLS - SCR_START_COL;
  localparam int unsigned LOS_CLEAR_CYCLES = 2 * FRAME_CYCLES;
  localparam int unsigned LOS_CLEAR_W = $clog2(LOS_CLEAR_CYCLES + 1);
  localparam int unsigned RUN_W = 9;

  typedef logic [PHASE_W-1:0] phase_t;
  typedef logic [6:0] scr_state_t;

  typedef enum logic [1:0] {
    CAND_FREE = 2'd0,
    CAND_SEEN = 2'd1,
    CAND_B1   = 2'd2
  } cand_state_e;

  typedef enum logic [1:0] {
    FRM_HUNT = 2'd0,
    FRM_IF   = 2'd1,
    FRM_OOF  = 2'd2
  } frm_state_e;

  // frame-synchronous scrambler, x^7 + x^6 + 1, MSB first
  function automatic scr_state_t scr_step(scr_state_t s);
    return {s[5:0], s[6] ^ s[5]};
  endfunction

  function automatic byte_t scr_byte(scr_state_t s);
    byte_t b;
    scr_state_t t;
    t = s;
    for (int i = 7; i >= 0; i--) begin
      b[i] = t[6];
      t = scr_step(t);
    end
    return b;
  endfunction

  function automatic scr_state_t scr_advance(scr_state_t s, int unsigned bytes);
    scr_state_t t;
    t = s;
    // the sequence repeats every 127 bits
    for (int unsigned i = 0; i < (bytes * 8) % 127; i++) t = scr_step(t);
    return t;
  endfunction

  localparam scr_state_t SCR_SEED = 7'h7F;
  localparam scr_state_t SCR_AT_B1 = scr_advance(SCR_SEED, SCR_BYTES_TO_B1);
  localparam byte_t SCR_B1_MASK = scr_byte(SCR_AT_B1);
  localparam scr_state_t SCR_AFTER_B1 = scr_advance(SCR_AT_B1, 1);

  // input registers
  logic [7:0] data_q;
  logic [7:0] data_prev_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_q <= '0;
      data_prev_q <= '0;
    end else begin
      data_q <= data_i;
      data_prev_q <= data_q;
    end
  end

  // bytes at every bit offset
  logic  [15:0] window;
  byte_t        aligned_q[OFFSETS];

  assign window = {data_prev_q, data_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < int'(OFFSETS); k++) aligned_q[k] <= '0;
    end else begin
      for (int k = 0; k < int'(OFFSETS); k++) aligned_q[k] <= window[15-k-:8];
    end
  end

  // framing word search
  logic  [2*H-1:0] a1_hist [OFFSETS];
  logic  [  H-1:0] a2_hist [OFFSETS];
  byte_t           byte_b  [OFFSETS];
  byte_t           parity_b[OFFSETS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < int'(OFFSETS); k++) begin
        a1_hist[k]  <= '0;
        a2_hist[k]  <= '0;
        byte_b[k]   <= '0;
        parity_b[k] <= '0;
      end
    end else begin
      for (int k = 0; k < int'(OFFSETS); k++) begin
        a1_hist[k]  <= {a1_hist[k][2*H-2:0], aligned_q[k] == A1_BYTE};
        a2_hist[k]  <= {a2_hist[k][H-2:0], aligned_q[k] == A2_BYTE};
        byte_b[k]   <= aligned_q[k];
        parity_b[k] <= parity_b[k] ^ aligned_q[k];
      end
    end
  end

  logic  match_c [OFFSETS];
  byte_t byte_c  [OFFSETS];
  byte_t parity_c[OFFSETS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < int'(OFFSETS); k++) begin
        match_c[k]  <= 1'b0;
        byte_c[k]   <= '0;
        parity_c[k] <= '0;
      end
    end else begin
      for (int k = 0; k < int'(OFFSETS); k++) begin
        match_c[k]  <= (&a1_hist[k][2*H-1:H]) & (&a2_hist[k]);
        byte_c[k]   <= byte_b[k];
        parity_c[k] <= parity_b[k];
      end
    end
  end

  // free-running frame phase for the hunt
  phase_t phase;
  phase_t phase_b1;
  phase_t phase_back;
  logic   phase_wrap;

  assign phase_wrap = (phase == phase_t'(FRAME_CYCLES - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= '0;
    end else begin
      phase <= phase_wrap ? '0 : phase + 1'b1;
    end
  end

  always_comb begin
    if (int'(phase) >= int'(FRAME_CYCLES - B1_GAP)) begin
      phase_b1 = phase_t'(int'(phase) + int'(B1_GAP) - int'(FRAME_CYCLES));
    end else begin
      phase_b1 = phase_t'(int'(phase) + int'(B1_GAP));
    end
    if (int'(phase) >= int'(B1_GAP)) begin
      phase_back = phase_t'(int'(phase) - int'(B1_GAP));
    end else begin
      phase_back = phase_t'(int'(phase) + int'(FRAME_CYCLES) - int'(B1_GAP));
    end
  end

  // candidates
  frm_state_e                      state;
  logic                            hunting;
  logic        [              3:0] confirm_need;
  cand_state_e                     cand_state     [OFFSETS] [CANDS];
  phase_t                          cand_due       [OFFSETS] [CANDS];
  logic        [              3:0] cand_good      [OFFSETS] [CANDS];
  byte_t                           cand_snap      [OFFSETS] [CANDS];
  byte_t                           cand_parity    [OFFSETS] [CANDS];
  logic                            cand_hit       [OFFSETS] [CANDS];
  logic                            cand_b1_good   [OFFSETS] [CANDS];
  logic                            cand_pass      [OFFSETS] [CANDS];
  logic                            seen_hit       [OFFSETS];
  logic                            alloc          [OFFSETS] [CANDS];
  logic                            declare;
  logic        [              2:0] declare_offset;
  logic        [OFFSETS*CANDS-1:0] active;
  logic                            rivals;

  assign hunting = (state != FRM_IF);
  assign confirm_need = (cfg_i.if_good < 4'd2) ? 4'd2 : cfg_i.if_good;

  // A candidate with a B1 mismatch is declared anyway once it has recurred FALLBACK_SIGHTINGS times
  // with no rival, so that a line with bit errors still frames.
  always_comb begin
    for (int k = 0; k < int'(OFFSETS); k++) begin
      seen_hit[k] = 1'b0;
      for (int c = 0; c < int'(CANDS); c++) begin
        active[k*CANDS+c] = (cand_state[k][c] != CAND_FREE);
        cand_hit[k][c] = (cand_state[k][c] != CAND_FREE) && (cand_due[k][c] == phase);
        cand_b1_good[k][c] = ((byte_c[k] ^ SCR_B1_MASK) == cand_parity[k][c]);
        cand_pass[k][c] = cand_hit[k][c] && (cand_state[k][c] == CAND_B1) &&
            (cand_b1_good[k][c] || (!rivals && (cand_good[k][c] >= 4'(FALLBACK_SIGHTINGS))));
        if (cand_hit[k][c] && (cand_state[k][c] == CAND_SEEN)) seen_hit[k] = 1'b1;
      end
    end
  end

  // registered, so a rival is seen one cycle late
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rivals <= 1'b0;
    end else begin
      rivals <= (active & (active - 1'b1)) != '0;
    end
  end

  // a new sighting takes the lowest free slot of its offset
  always_comb begin
    for (int k = 0; k < int'(OFFSETS); k++) begin
      logic taken;
      taken = !(hunting && match_c[k] && !seen_hit[k]);
      for (int c = 0; c < int'(CANDS); c++) begin
        alloc[k][c] = !taken && (cand_state[k][c] == CAND_FREE);
        if (alloc[k][c]) taken = 1'b1;
      end
    end
  end

  always_comb begin
    declare = 1'b0;
    declare_offset = '0;
    for (int k = int'(OFFSETS) - 1; k >= 0; k--) begin
      for (int c = 0; c < int'(CANDS); c++) begin
        if (hunting && cand_pass[k][c]) begin
          declare = 1'b1;
          declare_offset = 3'(k);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < int'(OFFSETS); k++) begin
        for (int c = 0; c < int'(CANDS); c++) begin
          cand_state[k][c] <= CAND_FREE;
          cand_due[k][c] <= '0;
          cand_good[k][c] <= '0;
          cand_snap[k][c] <= '0;
          cand_parity[k][c] <= '0;
        end
      end
    end else if (!hunting || declare) begin
      for (int k = 0; k < int'(OFFSETS); k++) begin
        for (int c = 0; c < int'(CANDS); c++) cand_state[k][c] <= CAND_FREE;
      end
    end else begin
      for (int k = 0; k < int'(OFFSETS); k++) begin
        for (int c = 0; c < int'(CANDS); c++) begin
          if (alloc[k][c]) begin
            cand_state[k][c] <= CAND_SEEN;
            cand_due[k][c]   <= phase;
            cand_good[k][c]  <= 4'd1;
            cand_snap[k][c]  <= parity_c[k];
          end else if (cand_hit[k][c] && (cand_state[k][c] == CAND_SEEN)) begin
            if (!match_c[k]) begin
              cand_state[k][c] <= CAND_FREE;
            end else begin
              // the parity spans exactly one frame of this candidate
              cand_good[k][c]   <= (cand_good[k][c] == 4'hF) ? 4'hF : cand_good[k][c] + 4'd1;
              cand_snap[k][c]   <= parity_c[k];
              cand_parity[k][c] <= cand_snap[k][c] ^ parity_c[k];
              if (cand_good[k][c] + 4'd1 >= confirm_need) begin
                cand_state[k][c] <= CAND_B1;
                cand_due[k][c]   <= phase_b1;
              end
            end
          end else if (cand_hit[k][c]) begin
            // a B1 mismatch keeps the candidate, which waits for its next framing word
            cand_state[k][c] <= CAND_SEEN;
            cand_due[k][c]   <= phase_back;
          end
        end
      end
    end
  end

  // flywheel
  logic        fw_valid;
  logic  [2:0] fw_offset;
  row_t        fw_row;
  col_t        fw_col;
  slot_t       fw_slot;
  logic        fw_check;
  logic        fw_word_good;
  logic        fw_frame_end;
  logic        realign;

  assign fw_check = fw_valid && (fw_row == '0) && (fw_col == col_t'(CHECK_COL));
  assign fw_word_good = match_c[fw_offset];
  assign fw_frame_end = (fw_row == row_t'(ROWS - 1)) && (fw_col == col_t'(COLS - 1));

  // a declaration that lands on the alignment already held keeps the output running
  assign realign = declare && !(fw_valid && (fw_offset == declare_offset) &&
      (fw_row == row_t'(1)) && (fw_col == '0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fw_valid <= 1'b0;
      fw_offset <= '0;
      fw_row <= '0;
      fw_col <= '0;
      fw_slot <= '0;
    end else if (declare) begin
      // the byte on the declaring cycle is B1, so the next one is row 1 column 1
      fw_valid <= 1'b1;
      fw_offset <= declare_offset;
      fw_row <= row_t'(1);
      fw_col <= col_t'(1);
      fw_slot <= slot_t'(1 % N);
    end else begin
      if (lof_o && (state != FRM_IF)) begin
        fw_valid <= 1'b0;
      end
      if (fw_col == col_t'(COLS - 1)) begin
        fw_col  <= '0;
        fw_slot <= '0;
        fw_row  <= fw_frame_end ? '0 : fw_row + 1'b1;
      end else begin
        fw_col  <= fw_col + 1'b1;
        fw_slot <= (fw_slot == slot_t'(N - 1)) ? '0 : fw_slot + 1'b1;
      end
    end
  end

  // in-frame and out-of-frame
  logic [3:0] bad_words;
  logic [3:0] good_words;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= FRM_HUNT;
      bad_words <= '0;
      good_words <= '0;
    end else if (declare) begin
      state <= FRM_IF;
      bad_words <= '0;
      good_words <= '0;
    end else begin
      case (state)
        FRM_IF: begin
          if (fw_check) begin
            if (fw_word_good) begin
              bad_words <= '0;
            end else if (bad_words + 4'd1 >= cfg_i.oof_bad) begin
              state <= FRM_OOF;
              bad_words <= '0;
              good_words <= '0;
            end else begin
              bad_words <= bad_words + 4'd1;
            end
          end
        end
        FRM_OOF: begin
          if (!fw_valid) begin
            state <= FRM_HUNT;
          end else if (fw_check) begin
            if (!fw_word_good) begin
              good_words <= '0;
            end else if (good_words + 4'd1 >= cfg_i.if_good) begin
              state <= FRM_IF;
              good_words <= '0;
            end else begin
              good_words <= good_words + 4'd1;
            end
          end
        end
        default: begin
          good_words <= '0;
          bad_words  <= '0;
        end
      endcase
    end
  end

  assign oof_o = (state != FRM_IF);

  // loss of frame, counted in frame periods of the free-running phase
  logic [7:0] oof_frames;
  logic [7:0] if_frames;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lof_o <= 1'b0;
      oof_frames <= '0;
      if_frames <= '0;
    end else begin
      if (oof_o) begin
        if_frames <= '0;
        if (phase_wrap && !lof_o) begin
          if (oof_frames + 8'd1 >= cfg_i.lof_set) begin
            lof_o <= 1'b1;
            oof_frames <= '0;
          end else begin
            oof_frames <= oof_frames + 8'd1;
          end
        end
      end else begin
        oof_frames <= '0;
        if (phase_wrap && lof_o) begin
          if (if_frames + 8'd1 >= cfg_i.lof_clr) begin
            lof_o <= 1'b0;
            if_frames <= '0;
          end else begin
            if_frames <= if_frames + 8'd1;
          end
        end
      end
    end
  end

  // descrambler and output
  scr_state_t scr_state;
  scr_state_t scr_now;
  byte_t      out_byte;
  logic       in_row0_soh;

  assign out_byte = byte_c[fw_offset];
  assign in_row0_soh = (fw_row == '0) && (fw_col < col_t'(SCR_START_COL));
  assign scr_now = ((fw_row == '0) && (fw_col == col_t'(SCR_START_COL))) ? SCR_SEED : scr_state;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scr_state <= SCR_SEED;
      beat_o <= '0;
    end else begin
      scr_state <= declare ? SCR_AFTER_B1 : scr_advance(scr_now, 1);
      beat_o.valid <= fw_valid && !realign;
      beat_o.pos.fs <= (fw_row == '0) && (fw_col == '0);
      beat_o.pos.row <= fw_row;
      beat_o.pos.col <= fw_col;
      beat_o.pos.slot <= fw_slot;
      beat_o.scr <= out_byte;
      beat_o.data <= in_row0_soh ? out_byte : out_byte ^ scr_byte(scr_now);
    end
  end

  // loss of signal from runs of equal bits, counted exactly across byte boundaries
  logic [      RUN_W-1:0] run_len;
  logic                   run_bit;
  logic [      RUN_W-1:0] run_tail;
  logic [      RUN_W-1:0] run_lead;
  logic [      RUN_W-1:0] run_total;
  logic                   run_same;
  logic                   los_cond;
  logic [LOS_CLEAR_W-1:0] quiet;

  always_comb begin
    logic [7:0] tail_diff;
    logic [7:0] lead_diff;
    tail_diff = data_q ^ {8{data_q[0]}};
    lead_diff = data_q ^ {8{run_bit}};
    run_tail  = RUN_W'(1);
    run_lead  = '0;
    for (int i = 1; i < 8; i++) begin
      if ((tail_diff & 8'((1 << (i + 1)) - 1)) == '0) run_tail = RUN_W'(i + 1);
    end
    for (int i = 0; i < 8; i++) begin
      if ((lead_diff & ~8'((1 << (7 - i)) - 1)) == '0) run_lead = RUN_W'(i + 1);
    end
  end

  assign run_same  = (data_q == {8{run_bit}});
  assign run_total = run_same ? run_len + RUN_W'(8) : run_len + run_lead;
  assign los_cond  = (cfg_i.los_bits != '0) && (run_total >= RUN_W'(cfg_i.los_bits));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_len <= '0;
      run_bit <= 1'b0;
      los_o   <= 1'b0;
      quiet   <= '0;
    end else begin
      if (run_same) begin
        run_len <= (run_len >= RUN_W'(256)) ? RUN_W'(256) : run_len + RUN_W'(8);
      end else begin
        run_bit <= data_q[0];
        run_len <= run_tail;
      end

      if (los_cond) begin
        los_o <= 1'b1;
        quiet <= '0;
      end else if (los_o) begin
        if (quiet == LOS_CLEAR_W'(LOS_CLEAR_CYCLES - 1)) begin
          los_o <= 1'b0;
          quiet <= '0;
        end else begin
          quiet <= quiet + 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  a_pos_range :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    beat_o.valid |-> (beat_o.pos.row < row_t'(ROWS)) && (beat_o.pos.col < col_t'(COLS))
  );
  a_fs_at_origin :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    beat_o.valid |-> (beat_o.pos.fs == ((beat_o.pos.row == '0) && (beat_o.pos.col == '0)))
  );
  a_slot_is_col_mod_n :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    beat_o.valid |-> (int'(beat_o.pos.slot) == int'(beat_o.pos.col) % int'(N))
  );
  a_in_frame_is_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) !oof_o |-> fw_valid);
  logic valid_seen;
  col_t col_seen;

  always_ff @(posedge clk) begin
    valid_seen <= beat_o.valid;
    col_seen   <= beat_o.pos.col;
  end

  a_positions_advance :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    beat_o.valid && valid_seen && (beat_o.pos.col != '0) |-> beat_o.pos.col == col_seen + 1'b1
  );
  for (genvar k = 0; k < int'(OFFSETS); k++) begin : g_unique
    logic [$clog2(CANDS+1)-1:0] seen_count;
    always_comb begin
      seen_count = '0;
      for (int c = 0; c < int'(CANDS); c++) begin
        if (cand_hit[k][c] && (cand_state[k][c] == CAND_SEEN)) seen_count = seen_count + 1'b1;
      end
    end
    a_one_candidate_per_phase :
    assert property (@(posedge clk) disable iff (!rst_n) seen_count <= 1);
  end
`endif

endmodule
