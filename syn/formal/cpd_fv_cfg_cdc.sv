module cpd_fv_cfg_cdc
  import cpd_pkg::*;
(
    input logic tx_clk,
    input logic rx_clk,
    input logic por_n,
    input logic tx_rst_in_n,
    input logic rx_rst_in_n,
    input logic commit_i,
    input logic pick_i,
    input logic rx_fs_i,
    input logic [2:0] noise_i,
    input logic early_i,
    input logic meet_i
);

  localparam int unsigned SYNC_EDGES = 5;
  localparam int unsigned TX_RESET_EDGES = 6;
  localparam logic [2:0] GAP_DONE = 3'd6;
  localparam logic [3:0] LOAD_EDGES = 4'd15;

  logic     tx_rst_n;
  logic     rx_rst_n;
  logic     toggle;
  logic     flipped;
  logic     mark;
  logic     phase;
  cpd_cfg_t snap;
  cpd_cfg_t sample;
  cpd_cfg_t cfg;
  logic     cfg_mark;
  logic     cfg_phase;
  logic     cfg_loaded;
  logic     cfg_poison;

  cpd_rst_sync u_tx_rst (
      .clk      (tx_clk),
      .rst_in_n (tx_rst_in_n),
      .rst_out_n(tx_rst_n)
  );

  cpd_rst_sync u_rx_rst (
      .clk      (rx_clk),
      .rst_in_n (rx_rst_in_n),
      .rst_out_n(rx_rst_n)
  );

  // host side, the active copy flips on commit and the toggle follows one cycle later
  logic commit;
  logic tracked_commit;
  logic picked;

  assign commit         = commit_i && tx_rst_n;
  assign tracked_commit = commit && pick_i && !picked;

  always_ff @(posedge tx_clk or negedge tx_rst_n) begin
    if (!tx_rst_n) begin
      toggle  <= 1'b0;
      flipped <= 1'b0;
      mark    <= 1'b0;
      phase   <= 1'b0;
    end else begin
      flipped <= commit;
      if (flipped) toggle <= !toggle;
      if (commit) begin
        mark  <= tracked_commit;
        phase <= !phase;
      end
    end
  end

  // Every commit changes the low bit of the snapshot, and only the tracked one sets the next. Bit 2 is set in
  // every snapshot and clear in the reset value, so it shows a loaded receive copy. Bit 3 is the poison,
  // which no snapshot carries.
  always_comb begin
    snap    = CFG_RESET;
    snap[0] = CFG_RESET[0] ^ phase;
    snap[1] = CFG_RESET[1] ^ mark;
    snap[2] = !CFG_RESET[2];
  end

  // Receive edges from a transmit reset's assertion up to the first one that finds it released sample the
  // clear. They see a free value with the poison bit.
  logic clearing;

  always_ff @(posedge rx_clk or negedge tx_rst_n) begin
    if (!tx_rst_n) begin
      clearing <= 1'b1;
    end else begin
      clearing <= 1'b0;
    end
  end

  // An edge just before the assertion can sample the clear as well. early_i poisons any edge, and the
  // reset must then assert before the next receive edge.
  logic owed;
  logic broken;

  always_ff @(posedge rx_clk or negedge por_n) begin
    if (!por_n) begin
      owed   <= 1'b0;
      broken <= 1'b0;
    end else begin
      owed <= early_i && !clearing;
      if (owed && !clearing) broken <= 1'b1;
    end
  end

  // A sample can also meet a commit's change of the snapshot. meet_i poisons the first receive edge after the
  // change, seen by fresh, and any other edge on the condition that the change falls in the same step.
  logic flip_mark;
  logic flip_seen;
  logic fresh;
  logic meet_owed;

  assign fresh = (flip_mark != flip_seen);

  always_ff @(posedge tx_clk or negedge por_n) begin
    if (!por_n) begin
      flip_mark <= 1'b0;
    end else if (commit) begin
      flip_mark <= !flip_mark;
    end
  end

  always_ff @(posedge rx_clk or negedge por_n) begin
    if (!por_n) begin
      flip_seen <= 1'b0;
      meet_owed <= 1'b0;
    end else begin
      flip_seen <= flip_mark;
      meet_owed <= meet_i && !fresh;
    end
  end

  always_comb begin
    sample = snap;
    if (clearing || early_i || meet_i) begin
      sample[2:0] = noise_i;
      sample[3]   = !CFG_RESET[3];
    end
  end

  cpd_cfg_cdc u_dut (
      .rx_clk  (rx_clk),
      .rx_rst_n(rx_rst_n),
      .rx_fs   (rx_fs_i),
      .tx_rst_n(tx_rst_n),
      .snap_i  (sample),
      .toggle_i(toggle),
      .cfg_o   (cfg)
  );

  assign cfg_phase  = cfg[0] ^ CFG_RESET[0];
  assign cfg_mark   = cfg[1] ^ CFG_RESET[1];
  assign cfg_loaded = cfg[2] ^ CFG_RESET[2];
  assign cfg_poison = cfg[3] ^ CFG_RESET[3];

  // tracked commit, the first one made with pick_i high
  always_ff @(posedge tx_clk or negedge por_n) begin
    if (!por_n) begin
      picked <= 1'b0;
    end else if (tracked_commit) begin
      picked <= 1'b1;
    end
  end

  // receive edges since the transmit reset released
  logic [2:0] tx_up;

  always_ff @(posedge rx_clk or negedge tx_rst_n) begin
    if (!tx_rst_n) begin
      tx_up <= '0;
    end else if (tx_up != 3'(TX_RESET_EDGES)) begin
      tx_up <= tx_up + 1'b1;
    end
  end

  // receive edges since the receive reset released, restarted until the transmit reset is six edges past
  logic [3:0] quiet;

  always_ff @(posedge rx_clk or negedge rx_rst_n) begin
    if (!rx_rst_n) begin
      quiet <= '0;
    end else if (tx_up != 3'(TX_RESET_EDGES)) begin
      quiet <= '0;
    end else if (quiet != LOAD_EDGES) begin
      quiet <= quiet + 1'b1;
    end
  end

  // progress of the last toggle change, done after five receive edges and then a frame start
  logic       toggle_ref;
  logic [2:0] gap;
  logic       settled;
  logic       last_mark;
  logic       last_phase;

  // the snapshot behind a toggle change outside a transmit reset is the last commit's
  always_ff @(posedge rx_clk or negedge por_n) begin
    if (!por_n) begin
      toggle_ref <= 1'b0;
      gap        <= GAP_DONE;
      last_mark  <= 1'b0;
      last_phase <= 1'b0;
    end else if (toggle != toggle_ref) begin
      toggle_ref <= toggle;
      gap        <= '0;
      if (tx_up == 3'(TX_RESET_EDGES)) begin
        last_mark  <= mark;
        last_phase <= phase;
      end
    end else if (gap < 3'(SYNC_EDGES)) begin
      gap <= gap + 1'b1;
    end else if (gap == 3'(SYNC_EDGES) && rx_fs_i) begin
      gap <= GAP_DONE;
    end
  end

  assign settled = (gap == GAP_DONE) && (toggle == toggle_ref) && !flipped;

  // rises of the tracked mark in a loaded copy, the start-up load excluded
  logic       mark_q;
  logic       phase_q;
  logic       loaded_q;
  logic       fs_q;
  logic       rise;
  logic       moved;
  logic [1:0] shown;

  assign rise  = loaded_q && cfg_loaded && cfg_mark && !mark_q;
  assign moved = loaded_q && cfg_loaded && ({cfg_mark, cfg_phase} != {mark_q, phase_q});

  always_ff @(posedge rx_clk or negedge por_n) begin
    if (!por_n) begin
      mark_q   <= 1'b0;
      phase_q  <= 1'b0;
      loaded_q <= 1'b0;
      fs_q     <= 1'b0;
      shown    <= '0;
    end else begin
      mark_q   <= cfg_mark;
      phase_q  <= cfg_phase;
      loaded_q <= cfg_loaded;
      fs_q     <= rx_fs_i;
      if (rise && shown != 2'd2) shown <= shown + 1'b1;
    end
  end

  // a start-up capture discarded by the transmit reset level, seen inside the unit for the cover only
  logic boot_discarded;

  always_ff @(posedge rx_clk or negedge rx_rst_n) begin
    if (!rx_rst_n) begin
      boot_discarded <= 1'b0;
    end else if (!cfg_loaded && u_dut.staged && u_dut.tx_in_reset) begin
      boot_discarded <= 1'b1;
    end
  end

  // a start-up capture of a sample that met a commit, seen inside the unit for the cover only
  logic boot_met;

  always_ff @(posedge rx_clk or negedge rx_rst_n) begin
    if (!rx_rst_n) begin
      boot_met <= 1'b0;
    end else if (u_dut.loading && u_dut.capture && meet_i && !clearing && !early_i) begin
      boot_met <= 1'b1;
    end
  end

`ifdef FORMAL
  (* gclk *)logic step_clk;
  logic started = 1'b0;

  always_ff @(posedge step_clk) started <= 1'b1;

  // neither clock ticks three times between two edges of the other, so they are at most 2:1 apart
  logic [1:0] tx_count = '0;
  logic [1:0] rx_count = '0;
  logic [1:0] tx_seen = '0;
  logic [1:0] rx_seen = '0;
  logic [1:0] tx_since;
  logic [1:0] rx_since;

  assign tx_since = tx_count - tx_seen;
  assign rx_since = rx_count - rx_seen;

  always_ff @(posedge tx_clk) begin
    tx_count <= tx_count + 1'b1;
    rx_seen  <= rx_count;
  end

  always_ff @(posedge rx_clk) begin
    rx_count <= rx_count + 1'b1;
    tx_seen  <= tx_count;
  end

  // the host commits at most once per frame and never in the first frame after a reset
  always_comb begin
    if (!started)
      assume (!por_n && !tx_rst_in_n && !rx_rst_in_n);
      else assume (por_n);
    if (!settled || tx_up != 3'(TX_RESET_EDGES)) assume (!commit_i);
    assume (!broken);
    if (meet_owed) assume (fresh);
    assume (tx_since <= 2'd2);
    assume (rx_since <= 2'd2);
  end

  always_comb begin
    if (por_n) begin
      assert (2'(shown + 2'(rise)) <= 2'd1);
      if (cfg_mark) assert (picked);
      if (mark && settled && cfg_loaded) assert (cfg_mark);
      if (quiet == LOAD_EDGES) assert (cfg_loaded);
      if (moved) assert (fs_q);
      if (moved) assert ({cfg_mark, cfg_phase} == {last_mark, last_phase});
      assert (!cfg_poison);
    end
  end

  always_comb begin
    cover (por_n && shown == 2'd1 && !cfg_mark && cfg_loaded);
    cover (por_n && shown == 2'd1 && !tx_rst_n);
    cover (por_n && boot_discarded && cfg_loaded);
    cover (por_n && u_dut.staged && (u_dut.stage_cfg[3] != CFG_RESET[3]));
    cover (por_n && boot_met && cfg_loaded);
  end
`else
  a_tracked_once :
  assert property (@(posedge rx_clk) disable iff (!por_n) shown + 2'(rise) <= 2'd1);

  a_tracked_not_early :
  assert property (@(posedge rx_clk) disable iff (!por_n) cfg_mark |-> picked);

  a_loaded :
  assert property (@(posedge rx_clk) disable iff (!por_n) quiet == LOAD_EDGES |-> cfg_loaded);

  a_tracked_delivered :
  assert property (@(posedge rx_clk) disable iff (!por_n) mark && settled && cfg_loaded |-> cfg_mark);

  a_change_at_fs :
  assert property (@(posedge rx_clk) disable iff (!por_n) moved |-> fs_q);

  a_change_to_last_commit :
  assert property (@(posedge rx_clk) disable iff (!por_n) moved |-> {cfg_mark, cfg_phase} == {last_mark, last_phase});

  a_no_poison :
  assert property (@(posedge rx_clk) disable iff (!por_n) !cfg_poison);

  // the stimulus keeps the host's own spacing of commits
  a_commit_spacing :
  assert property (@(posedge tx_clk) disable iff (!por_n) commit_i |-> settled && tx_up == 3'(TX_RESET_EDGES));

  // and poisons an edge outside a clear only when the reset asserts before the next one
  a_early_before_reset :
  assert property (@(posedge rx_clk) disable iff (!por_n) owed |-> clearing);

  // and for a commit only at the first edge after a change or at an edge that meets it
  a_meet_at_change :
  assert property (@(posedge rx_clk) disable iff (!por_n) meet_owed |-> fresh);

  c_delivered_and_replaced :
  cover property (@(posedge rx_clk) shown == 2'd1 && !cfg_mark && cfg_loaded);

  c_start_up_discarded_and_made :
  cover property (@(posedge rx_clk) boot_discarded && cfg_loaded);

  c_poison_staged :
  cover property (@(posedge rx_clk) u_dut.staged && (u_dut.stage_cfg[3] != CFG_RESET[3]));

  c_start_up_met_and_made :
  cover property (@(posedge rx_clk) boot_met && cfg_loaded);
`endif

endmodule
