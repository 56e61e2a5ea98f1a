module cpd_lo_rx
  import cpd_pkg::*;
#(
    parameter int unsigned LANE = 0
) (
    input  logic           clk,
    input  logic           rst_n,
    input  cpd_cfg_lo_t    cfg_i,
    input  cpd_tx_beat_t   beat_i,
    input  cpd_xc_from_t   from_i,
    input  cpd_tx_beat_t   west_i,
    input  cpd_tx_beat_t   east_i,
    output cpd_vc12_beat_t vc12_o,
    input  tpos_t          sts_addr_i,
    output cpd_lo_sts_t    sts_o,
    input  tpos_t          pub_addr_i,
    output cpd_lo_pub_t    pub_o,
    input  logic           commit_i,
    output logic           commit_busy_o,
    input  cpd_reg_req_t   reg_req_i,
    output cpd_reg_rsp_t   reg_rsp_o,
    output cpd_j2_acc_t    j2_o,
    output logic           change_o,

    // TU-3 path
    /* verilator lint_off UNUSEDSIGNAL */
    // only the AIS enables of TIM and UNEQ bear on the TU-3s
    input  cpd_cfg_ho_t                           ho_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  cpd_ho_sts_t     [N-1:0]               ho_sts_i     [2],
    output tug3_t                                 tug3_idx_o,
    input  cpd_tug3_view_t                        tug3_i,
    input  logic                                  j1_len64_i,
    output cpd_vc3_beat_t                         vc3_o,
    input  tug3_t                                 vc3_sts_idx_i,
    output cpd_vc3_def_t                          vc3_sts_o,
    input  tug3_t                                 vc3_pub_idx_i,
    output cpd_vc3_pub_t                          vc3_pub_o,
    output cpd_vc3_cnt_ev_t                       vc3_cnt_o,
    output logic                                  vc3_change_o
);

  localparam int unsigned EXP_DEPTH = E1S * 16;
  localparam int unsigned EXP_W = $clog2(EXP_DEPTH);
  localparam int unsigned HOST_W = 64;
  localparam int unsigned HIT_FRAMES = 5;
  localparam int unsigned HIT_W = $clog2(HIT_FRAMES + 1);
  localparam int unsigned TU12_PER_TUG3 = 21;

  function automatic slot_t slot_of(tpos_t pos);
    slot_t slot;
    slot = '0;
    for (int unsigned s = 1; s < N; s++) begin
      if (int'(pos) >= int'(s * TU12_PER_VC4)) slot = slot_t'(s);
    end
    return slot;
  endfunction

  function automatic tug3_t tug3_of(tpos_t pos);
    int unsigned rest;
    logic [1:0] k;
    rest = int'(pos) - int'(slot_of(pos)) * int'(TU12_PER_VC4);
    k = (rest >= 2 * TU12_PER_TUG3) ? 2'd2 : ((rest >= TU12_PER_TUG3) ? 2'd1 : 2'd0);
    return tug3_index(slot_of(pos), k);
  endfunction

  // input register
  /* verilator lint_off UNUSEDSIGNAL */
  // j1 is not needed, the labels locate every byte
  cpd_tx_beat_t beat_q;
  /* verilator lint_on UNUSEDSIGNAL */
  cpd_xc_from_t from_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
      from_q <= '0;
    end else begin
      beat_q <= beat_i;
      from_q <= from_i;
    end
  end

  // reset sweep over every RAM of the lane
  logic             init;
  logic [EXP_W-1:0] init_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init       <= 1'b1;
      init_count <= '0;
    end else if (init) begin
      init_count <= init_count + 1'b1;
      if (init_count == EXP_W'(EXP_DEPTH - 1)) init <= 1'b0;
    end
  end

  logic  init_state;
  tpos_t init_addr;

  assign init_state = init && (int'(init_count) < int'(E1S));
  assign init_addr  = tpos_t'(init_count);

  // per-slot AIS and squelch, with a generation count per rising edge
  logic [N-1:0]      slot_ais;
  logic [N-1:0]      slot_ptr_ais;
  logic [N-1:0][1:0] slot_gen;
  logic              beat_ais;

  assign beat_ais = beat_q.side.au_ais | beat_q.side.squelch;

  // the generation counts edges on the pointer bytes only, once per frame, because a justification
  // stuff byte may carry a different squelch flag and a count that wraps would hide an AIS episode
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_ais     <= '0;
      slot_ptr_ais <= '0;
      slot_gen     <= '0;
    end else if (!beat_q.soh) begin
      slot_ais[beat_q.pos.slot] <= beat_ais;
      if (beat_q.hptr) begin
        slot_ptr_ais[beat_q.pos.slot] <= beat_ais;
        if (beat_ais && !slot_ptr_ais[beat_q.pos.slot]) begin
          slot_gen[beat_q.pos.slot] <= slot_gen[beat_q.pos.slot] + 1'b1;
        end
      end
    end
  end

  // slot hit on a line source change
  logic [N-1:0][HIT_W-1:0] slot_hit_count;
  logic [N-1:0]            slot_hit;
  logic [N-1:0]            slot_down;
  logic                    hit_load;

  assign hit_load = !beat_q.soh && beat_q.side.renew && from_q.line && !init;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_hit_count <= '0;
    end else begin
      if (beat_q.pos.fs) begin
        for (int s = 0; s < int'(N); s++) begin
          if (slot_hit_count[s] != '0) slot_hit_count[s] <= slot_hit_count[s] - 1'b1;
        end
      end
      if (hit_load) begin
        slot_hit_count[beat_q.pos.slot] <= HIT_W'(HIT_FRAMES);
      end
    end
  end

  always_comb begin
    for (int s = 0; s < int'(N); s++) begin
      slot_hit[s] = (slot_hit_count[s] != '0);
    end
  end

  assign slot_down = slot_ais | slot_hit;

  // TU-3 path, which also holds this copy's TUG-3 structure
  logic         [TUG3S-1:0] tu3;
  cpd_reg_rsp_t             vc3_rsp;
  logic                     vc3_busy;

  cpd_lo_vc3 #(
      .LANE(LANE)
  ) u_vc3 (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_i           (cfg_i),
      .j1_len64_i      (j1_len64_i),
      .beat_i          (beat_i),
      .from_i          (from_i),
      .ho_ais_on_tim_i (ho_cfg_i.ais_on_tim),
      .ho_ais_on_uneq_i(ho_cfg_i.ais_on_uneq),
      .ho_sts_i        (ho_sts_i),
      .tug3_idx_o      (tug3_idx_o),
      .tug3_i          (tug3_i),
      .hit_i           (slot_hit),
      .commit_i        (commit_i),
      .commit_busy_o   (vc3_busy),
      .reg_req_i       (reg_req_i),
      .reg_rsp_o       (vc3_rsp),
      .tu3_o           (tu3),
      .vc3_o           (vc3_o),
      .vc3_sts_idx_i   (vc3_sts_idx_i),
      .vc3_sts_o       (vc3_sts_o),
      .vc3_pub_idx_i   (vc3_pub_idx_i),
      .vc3_pub_o       (vc3_pub_o),
      .vc3_cnt_o       (vc3_cnt_o),
      .vc3_change_o    (vc3_change_o)
  );

  // column decode from the labels
  /* verilator lint_off UNUSEDSIGNAL */
  // poh and stuff columns carry no TU-12 byte, so only tu is tested
  cpd_vc4_col_info_t       col_info;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    dec_tu;
  logic                    dec_tu_col;
  tpos_t                   dec_pos;
  tpos_t                   dec_src_pos;
  logic              [7:0] dec_idx;

  always_comb begin
    col_info = vc4_col_info(beat_q.side.vc4_col);
    dec_tu_col = beat_q.pl && col_info.tu && (int'(beat_q.side.vc4_row) < int'(ROWS));
    dec_tu = dec_tu_col && beat_q.side.mf_valid && !tu3[tug3_index(beat_q.pos.slot, col_info.k)];
    dec_pos  = tpos_t'(int'(beat_q.pos.slot) * 63 + int'(col_info.k) * 21 + int'(col_info.l) * 3 +
                       int'(col_info.m));
    dec_src_pos = tpos_t'(int'(from_q.slot) * 63 + int'(col_info.k) * 21 + int'(col_info.l) * 3 +
                          int'(col_info.m));
    dec_idx = 8'(int'(beat_q.side.mf) * 36 + int'(beat_q.side.vc4_row) * 4 + int'(col_info.tucol));
  end

  // per-slot count of multiframe phase losses, so a position learns that bytes went by unlabelled
  logic [N-1:0]      slot_mf;
  logic [N-1:0][1:0] slot_sync;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_mf   <= '0;
      slot_sync <= '0;
    end else if (dec_tu_col && !beat_ais) begin
      slot_mf[beat_q.pos.slot] <= beat_q.side.mf_valid;
      if (!beat_q.side.mf_valid && slot_mf[beat_q.pos.slot]) begin
        slot_sync[beat_q.pos.slot] <= slot_sync[beat_q.pos.slot] + 1'b1;
      end
    end
  end

  logic               tu_valid;
  tpos_t              tu_pos;
  logic         [7:0] tu_idx;
  byte_t              tu_data;
  logic               tu_renew;
  logic               tu_ais;
  logic         [1:0] tu_gen;
  logic         [1:0] tu_sync;
  logic               tu_fs;
  logic               proc_fs;
  logic               ptr_fs;
  tpos_t              tu_src_pos;
  cpd_xc_from_t       tu_from;
  logic               proc_line;
  logic               proc_east;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tu_valid <= 1'b0;
      tu_pos   <= '0;
      tu_idx   <= '0;
      tu_data  <= '0;
      tu_renew <= 1'b0;
      tu_ais   <= 1'b0;
      tu_gen   <= '0;
      tu_sync  <= '0;
      tu_fs    <= 1'b0;
      proc_fs  <= 1'b0;
      ptr_fs   <= 1'b0;
      tu_src_pos <= '0;
      tu_from  <= '0;
      proc_line <= 1'b0;
      proc_east <= 1'b0;
    end else begin
      tu_valid <= dec_tu & ~init;
      tu_pos   <= dec_pos;
      tu_idx   <= dec_idx;
      tu_data  <= beat_q.data;
      tu_renew <= beat_q.side.renew;
      tu_ais   <= beat_ais;
      tu_gen   <= slot_gen[beat_q.pos.slot];
      tu_sync  <= slot_sync[beat_q.pos.slot];
      tu_fs    <= beat_q.pos.fs;
      proc_fs  <= tu_fs;
      ptr_fs   <= proc_fs;
      tu_src_pos <= dec_src_pos;
      tu_from  <= from_q;
      proc_line <= tu_from.line;
      proc_east <= tu_from.east;
    end
  end

  // both lines' TU-12 pointers, handed over when a position's source changes
  cpd_lo_take_t take_w;
  cpd_lo_take_t take_e;
  cpd_lo_take_t take;
  logic         take_ais_w;
  logic         take_ais_e;
  logic         take_ais;

  cpd_lo_track u_track_w (
      .clk        (clk),
      .rst_n      (rst_n),
      .init_i     (init_state),
      .init_addr_i(init_addr),
      .beat_i     (west_i),
      .rd_en_i    (tu_valid && tu_from.line && !tu_from.east),
      .rd_addr_i  (tu_src_pos),
      .rd_slot_i  (tu_from.slot),
      .rd_o       (take_w),
      .rd_ais_o   (take_ais_w)
  );

  cpd_lo_track u_track_e (
      .clk        (clk),
      .rst_n      (rst_n),
      .init_i     (init_state),
      .init_addr_i(init_addr),
      .beat_i     (east_i),
      .rd_en_i    (tu_valid && tu_from.line && tu_from.east),
      .rd_addr_i  (tu_src_pos),
      .rd_slot_i  (tu_from.slot),
      .rd_o       (take_e),
      .rd_ais_o   (take_ais_e)
  );

  always_comb begin
    take = proc_east ? take_e : take_w;
    take_ais = proc_line && (proc_east ? take_ais_e : take_ais_w);
    if (!proc_line) take.ok = 1'b0;
  end

  // pointer interpreters
  logic                exp_re;
  logic    [EXP_W-1:0] exp_addr;
  logic                ptr_valid;
  tpos_t               ptr_pos;
  byte_t               ptr_data;
  logic                ptr_vc12;
  mfi_t                ptr_mfi;
  logic                ptr_inc;
  logic                ptr_dec;
  logic                ptr_ndf;
  tu_ptr_t             ptr_value;
  logic    [      1:0] ptr_state;
  logic                ptr_ais;
  logic                ptr_lop;
  logic                ptr_wait;
  logic                ptr_j2;
  logic    [      3:0] ptr_j2_idx;
  logic                ptr_j2_early;

  cpd_lo_ptr u_ptr (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_i        (init_state),
      .init_addr_i   (init_addr),
      .in_valid_i    (tu_valid),
      .in_pos_i      (tu_pos),
      .in_idx_i      (tu_idx),
      .in_data_i     (tu_data),
      .in_renew_i    (tu_renew),
      .in_ais_i      (tu_ais),
      .in_gen_i      (tu_gen),
      .in_sync_i     (tu_sync),
      .in_take_i     (take),
      .in_take_ais_i (take_ais),
      .in_line_i     (proc_line),
      .exp_re_o      (exp_re),
      .exp_addr_o    (exp_addr),
      .out_valid_o   (ptr_valid),
      .out_pos_o     (ptr_pos),
      .out_data_o    (ptr_data),
      .out_vc12_o    (ptr_vc12),
      .out_mfi_o     (ptr_mfi),
      .out_inc_o     (ptr_inc),
      .out_dec_o     (ptr_dec),
      .out_ndf_o     (ptr_ndf),
      .out_ptr_o     (ptr_value),
      .out_state_o   (ptr_state),
      .out_ais_o     (ptr_ais),
      .out_lop_o     (ptr_lop),
      .out_wait_o    (ptr_wait),
      .out_j2_o      (ptr_j2),
      .out_j2_idx_o  (ptr_j2_idx),
      .out_j2_early_o(ptr_j2_early)
  );

  // expected J2 trace and host table access
  tpos_t                     host_pos;
  logic                      host_re;
  logic         [HOST_W-1:0] host_rdata;
  cpd_reg_rsp_t              host_rsp;
  logic                      busy;
  byte_t                     j2_exp;

  cpd_lo_host #(
      .LANE     (LANE),
      .EXP_DEPTH(EXP_DEPTH),
      .HOST_W   (HOST_W)
  ) u_host (
      .clk         (clk),
      .rst_n       (rst_n),
      .init_i      (init),
      .init_count_i(init_count),
      .fs_i        (proc_fs),
      .commit_i    (commit_i),
      .busy_o      (busy),
      .exp_re_i    (exp_re),
      .exp_addr_i  (exp_addr),
      .j2_exp_o    (j2_exp),
      .reg_req_i   (reg_req_i),
      .reg_rsp_o   (host_rsp),
      .host_pos_o  (host_pos),
      .host_re_o   (host_re),
      .host_rdata_i(host_rdata),
      .tu3_i       (tu3[tug3_of(host_pos)]),
      .slot_ais_i  (slot_ais[slot_of(host_pos)]),
      .slot_hit_i  (slot_hit[slot_of(host_pos)])
  );

  assign commit_busy_o = busy | vc3_busy;

  // the TU-3 path answers its own tables, so at most one of the two responses is ready
  assign reg_rsp_o = host_rsp | vc3_rsp;


  // The monitor takes the settings when the frame start reaches its input, not straight from cfg_i, because
  // the lane lags the timing generator whose frame end flips the active copy.
  cpd_cfg_lo_t mon_cfg;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_cfg <= '0;
    end else if (ptr_fs) begin
      mon_cfg <= cfg_i;
    end
  end

  // VC-12 monitor and status RAMs
  cpd_lo_sts_t sts_raw;
  cpd_lo_pub_t pub_raw;
  logic        sts_slot_ais;
  logic        pub_slot_ais;
  logic        mon_change;

  cpd_lo_mon u_mon (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_i        (mon_cfg),
      .init_i       (init_state),
      .init_addr_i  (init_addr),
      .in_valid_i   (ptr_valid),
      .in_pos_i     (ptr_pos),
      .in_data_i    (ptr_data),
      .in_vc12_i    (ptr_vc12),
      .in_mfi_i     (ptr_mfi),
      .in_inc_i     (ptr_inc),
      .in_dec_i     (ptr_dec),
      .in_ndf_i     (ptr_ndf),
      .in_ptr_i     (ptr_value),
      .in_state_i   (ptr_state),
      .in_ais_i     (ptr_ais),
      .in_lop_i     (ptr_lop),
      .in_wait_i    (ptr_wait),
      .in_j2_i      (ptr_j2),
      .in_j2_idx_i  (ptr_j2_idx),
      .in_j2_early_i(ptr_j2_early),
      .in_j2_exp_i  (j2_exp),
      .vc12_o       (vc12_o),
      .sts_addr_i   (sts_addr_i),
      .sts_o        (sts_raw),
      .pub_addr_i   (pub_addr_i),
      .pub_o        (pub_raw),
      .host_re_i    (host_re),
      .host_addr_i  (host_pos),
      .host_o       (host_rdata),
      .j2_o         (j2_o),
      .change_o     (mon_change)
  );

  // a slot in AU-AIS or squelch shows TU-AIS on all its positions at once, and a hit only to the
  // selector, because a local switch is no defect that the far end or the host should see
  logic [N-1:0] slot_ais_last;
  logic [N-1:0] slot_tu12;

  always_comb begin
    for (int s = 0; s < int'(N); s++) begin
      slot_tu12[s] = !(&tu3[s*3+:3]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sts_slot_ais  <= 1'b0;
      pub_slot_ais  <= 1'b0;
      slot_ais_last <= '0;
      change_o      <= 1'b0;
    end else begin
      sts_slot_ais  <= slot_down[slot_of(sts_addr_i)];
      pub_slot_ais  <= slot_ais[slot_of(pub_addr_i)];
      slot_ais_last <= slot_ais;
      change_o      <= mon_change | (((slot_ais ^ slot_ais_last) & slot_tu12) != '0);
    end
  end

  // nothing is known about a path until the sweep is done
  always_comb begin
    sts_o     = sts_raw;
    sts_o.ais = sts_raw.ais | sts_slot_ais;
    pub_o     = pub_raw;
    pub_o.rdi = pub_raw.rdi | pub_slot_ais;
    if (init) begin
      sts_o     = '0;
      sts_o.ais = 1'b1;
      pub_o     = '0;
      pub_o.rdi = 1'b1;
    end
  end

`ifndef SYNTHESIS
  // frame starts since the last hit load, counted up
  localparam int unsigned HIT_SEEN_W = $clog2(HIT_FRAMES + 1);

  logic [N-1:0]                 hit_armed;
  logic [N-1:0][HIT_SEEN_W-1:0] hit_frames_seen;
  logic [N-1:0]                 hit_expected;
  logic                         sts_hit;
  logic                         pub_ais;

  assign sts_hit = slot_hit[slot_of(sts_addr_i)];
  assign pub_ais = slot_ais[slot_of(pub_addr_i)];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_armed       <= '0;
      hit_frames_seen <= '0;
    end else begin
      for (int s = 0; s < int'(N); s++) begin
        if (hit_load && int'(beat_q.pos.slot) == s) begin
          hit_armed[s]       <= 1'b1;
          hit_frames_seen[s] <= '0;
        end else if (beat_q.pos.fs && hit_frames_seen[s] != HIT_SEEN_W'(HIT_FRAMES)) begin
          hit_frames_seen[s] <= hit_frames_seen[s] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int s = 0; s < int'(N); s++) begin
      hit_expected[s] = hit_armed[s] && (hit_frames_seen[s] != HIT_SEEN_W'(HIT_FRAMES));
    end
  end

  a_rsp_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) reg_rsp_o.ready |=> !reg_rsp_o.ready);
  a_err_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) reg_rsp_o.err |-> reg_rsp_o.ready);
  a_busy_on_commit :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) commit_i |-> commit_busy_o);
  a_hit_reported :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) !init && sts_hit |=> sts_o.ais);
  a_hit_not_published :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    !init && !pub_ais |=> pub_o.rdi == pub_raw.rdi);
  a_slot_ais_published :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) !init && pub_ais |=> pub_o.rdi);
  a_hit_no_change :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    !mon_change && slot_ais == slot_ais_last |=> !change_o);
  a_one_responder :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    !(host_rsp.ready && vc3_rsp.ready));
  a_hit_length :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) slot_hit == hit_expected);
`endif

endmodule
