`ifndef CPD_N
`define CPD_N 1
`endif

package cpd_pkg;

  // build size
  localparam int unsigned N = `CPD_N;

  // frame geometry
  localparam int unsigned ROWS = 9;
  localparam int unsigned STM1_COLS = 270;
  localparam int unsigned COLS = STM1_COLS * N;
  localparam int unsigned SOH_COLS = 9 * N;
  localparam int unsigned FRAME_CYCLES = ROWS * COLS;
  localparam int unsigned VC4_COLS = 261;
  localparam int unsigned TU12_PER_VC4 = 63;
  localparam int unsigned E1S = TU12_PER_VC4 * N;
  localparam int unsigned TU12_BYTES = 144;
  localparam int unsigned VC12_BYTES = 140;
  localparam int unsigned HUNT_BYTES = (3 * N < 8) ? 3 * N : 8;
  localparam int unsigned FRAMES_PER_SECOND = 8000;

  // field widths
  localparam int unsigned ROW_W = 4;
  localparam int unsigned COL_W = $clog2(COLS);
  localparam int unsigned SLOT_W = (N > 1) ? $clog2(N) : 1;
  localparam int unsigned E1_W = $clog2(E1S);
  localparam int unsigned VC4_COL_W = 9;
  localparam int unsigned MFI_W = 8;
  localparam int unsigned PTR_W = 10;
  localparam int unsigned TU_PTR_W = 8;
  localparam int unsigned TTB_W = 16;
  localparam int unsigned STAMP_W = 16;
  localparam int unsigned FRAME_W = 16;
  localparam int unsigned MSP_WTR_W = 24;
  localparam int unsigned REG_ADDR_W = 16;
  localparam int unsigned REG_DATA_W = 32;
  localparam int unsigned TBL_INDEX_W = 16;
  localparam int unsigned TBL_W = 5;

  // tributary time base, in sixteenths of an E1 unit interval
  localparam int unsigned TTB_MOD = 1215;
  localparam int unsigned TTB_STEP = 2048 / N;
  localparam int unsigned TTB_PER_FRAME = 4096;
  localparam int unsigned EGRESS_LEAD = 512;
  localparam int unsigned EGRESS_WINDOW = 128;

  // section overhead columns, zero-based; M1 is S(9,6,1) at STM-1 and S(9,6,3) at STM-16
  localparam int unsigned COL_A2 = 3 * N;
  localparam int unsigned COL_J0 = 6 * N;
  localparam int unsigned COL_M1 = (N == 1) ? 5 : 5 * N + 2;

  // fixed pointer of every add VC-4, which puts J1 at row 0 of the first payload column
  localparam int unsigned ADD_AU4_PTR = 522;

  // byte values
  localparam logic [7:0] A1_BYTE = 8'hF6;
  localparam logic [7:0] A2_BYTE = 8'h28;
  localparam logic [7:0] FIXED_STUFF = 8'h00;
  localparam logic [7:0] H1_CONCAT = 8'h93;
  localparam logic [7:0] H2_CONCAT = 8'hFF;
  localparam logic [7:0] H1_FIXED_Y = 8'h9B;
  localparam logic [7:0] H2_FIXED_ONES = 8'hFF;
  localparam logic [7:0] C2_TUG = 8'h02;
  localparam logic [7:0] C2_UNEQ = 8'h00;
  localparam logic [2:0] V5_LABEL_ASYNC = 3'b010;
  localparam logic [2:0] V5_LABEL_UNEQ = 3'b000;
  localparam logic [3:0] NDF_ENABLE = 4'b1001;
  localparam logic [3:0] NDF_NORMAL = 4'b0110;

  // cross-domain and pipeline constants
  localparam int unsigned MAP_LAT = 16;
  localparam int unsigned POHGEN_LAT = 4;
  localparam int unsigned HOPP_TX_LAT = 12;
  localparam int unsigned POHMON_LAT = 4;
  localparam int unsigned XC_LAT = N + 2;
  localparam int unsigned ADD_PATH_LAT = MAP_LAT + POHGEN_LAT;
  localparam int unsigned LINE_PATH_LAT = HOPP_TX_LAT + POHMON_LAT;
  localparam int unsigned XC_IN_LAT = (ADD_PATH_LAT > LINE_PATH_LAT) ? ADD_PATH_LAT : LINE_PATH_LAT;
  localparam int unsigned SNCP_LAT = 8;
  localparam int unsigned ADD_LOOKUP_LAT = 2;
  localparam int unsigned LO_STS_LAT = 1;

  // scalar types
  typedef logic [7:0] byte_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [COL_W-1:0] col_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [E1_W-1:0] e1_t;
  typedef logic [E1_W-1:0] tpos_t;
  typedef logic [VC4_COL_W-1:0] vc4_col_t;
  typedef logic [MFI_W-1:0] mfi_t;
  typedef logic [TTB_W-1:0] ttb_t;
  typedef logic [STAMP_W-1:0] stamp_t;
  typedef logic [PTR_W-1:0] au_ptr_t;
  typedef logic [TU_PTR_W-1:0] tu_ptr_t;

  // line position of one byte, slot = column mod N
  typedef struct packed {
    logic  fs;
    row_t  row;
    col_t  col;
    slot_t slot;
  } cpd_pos_t;

  // transmit timing, from the tx timing generator
  typedef struct packed {
    cpd_pos_t             pos;
    logic [1:0]           mf;
    logic [FRAME_W-1:0]   frame;
    logic                 sec;
    ttb_t                 ttb;
    logic                 ttb_tick;
    e1_t                  trib_slot;
  } cpd_tx_time_t;

  // concatenated group that a byte belongs to, as its pointer generator sends it
  typedef enum logic [1:0] {
    GROUP_NONE = 2'd0,
    GROUP_4C   = 2'd1,
    GROUP_16C  = 2'd2
  } cpd_group_e;

  // per-slot side band of the transmit-domain streams
  typedef struct packed {
    logic       au_ais;
    logic       squelch;
    logic       renew;
    logic       mf_valid;
    logic [1:0] mf;
    vc4_col_t   vc4_col;
    row_t       vc4_row;
    cpd_group_e group;
  } cpd_side_t;

  // one transmit-domain byte
  typedef struct packed {
    cpd_pos_t  pos;
    logic      soh;
    logic      hptr;
    logic      pl;
    logic      j1;
    byte_t     data;
    cpd_side_t side;
  } cpd_tx_beat_t;

  // one receive-domain byte after alignment
  typedef struct packed {
    logic     valid;
    cpd_pos_t pos;
    byte_t    scr;
    byte_t    data;
  } cpd_rx_beat_t;

  // one VC-12 byte from a low-order lane
  typedef struct packed {
    logic    valid;
    tpos_t   pos;
    mfi_t    mfi;
    byte_t   data;
    logic    inc;
    logic    dec;
    logic    ndf;
    tu_ptr_t ptr;
  } cpd_vc12_beat_t;

  // TU-12 address, zero-based internally (registers show K, L, M from 1)
  typedef struct packed {
    slot_t      slot;
    logic [1:0] k;
    logic [2:0] l;
    logic [1:0] m;
  } cpd_tu12_addr_t;

  // decode of one VC-4 column
  typedef struct packed {
    logic       poh;
    logic       stuff;
    logic       tu;
    logic [1:0] k;
    logic [2:0] l;
    logic [1:0] m;
    logic [1:0] tucol;
  } cpd_vc4_col_info_t;

  // CRC-7 of the J0 and J2 traces, x^7 + x^3 + 1, MSB first
  function automatic logic [6:0] crc7_update(logic [6:0] c, byte_t b);
    logic [6:0] r;
    logic       feedback;
    r = c;
    for (int i = 7; i >= 0; i--) begin
      feedback = b[i] ^ r[6];
      r = {r[5:0], 1'b0} ^ (feedback ? 7'h09 : 7'h00);
    end
    return r;
  endfunction

  function automatic tpos_t tu12_pos(cpd_tu12_addr_t a);
    return tpos_t'(int'(a.slot) * 63 + int'(a.k) * 21 + int'(a.l) * 3 + int'(a.m));
  endfunction

  // column decode by comparison, all zero from VC4_COLS up
  function automatic cpd_vc4_col_info_t vc4_col_info(vc4_col_t c);
    cpd_vc4_col_info_t info;
    logic [7:0] rest;
    info = '0;
    rest = '0;
    if (c == '0) begin
      info.poh = 1'b1;
    end else if (c < VC4_COL_W'(9)) begin
      info.stuff = 1'b1;
      if (c >= VC4_COL_W'(3)) begin
        rest   = 8'(c - VC4_COL_W'(3));
        info.k = (rest >= 8'd3) ? 2'(rest - 8'd3) : 2'(rest);
      end
    end else if (c < VC4_COL_W'(VC4_COLS)) begin
      // c - 9 = 63 tucol + 21 m + 3 l + k
      info.tu = 1'b1;
      rest    = 8'(c - VC4_COL_W'(9));
      for (int step = 3; step >= 1; step--) begin
        if ((info.tucol == '0) && (rest >= 8'(63 * step))) info.tucol = 2'(step);
      end
      rest = rest - 8'(63 * int'(info.tucol));
      for (int step = 2; step >= 1; step--) begin
        if ((info.m == '0) && (rest >= 8'(21 * step))) info.m = 2'(step);
      end
      rest = rest - 8'(21 * int'(info.m));
      for (int step = 6; step >= 1; step--) begin
        if ((info.l == '0) && (rest >= 8'(3 * step))) info.l = 3'(step);
      end
      info.k = 2'(rest - 8'(3 * int'(info.l)));
    end
    return info;
  endfunction

  // line receive status, receive domain, quasi-static levels
  typedef struct packed {
    logic los;
    logic oof;
    logic lof;
    logic ms_ais;
    logic ms_rdi;
    logic b2_exc;
    logic b2_deg;
    logic j0_tim;
  } cpd_line_sts_t;

  // once-per-frame report from a receive domain to the transmit domain
  typedef struct packed {
    logic [3:0]         b1_err;
    logic [9:0]         b2_err;
    logic [9:0]         m1_rei;
    logic [7:0]         k1;
    logic [7:0]         k2;
    logic               k_change;
    logic [3:0]         s1;
    logic               s1_change;
    logic               j0_change;
    logic [15:0][7:0]   j0;
    logic [7:0]         e1;
    logic [7:0]         f1;
    logic [7:0]         e2;
    logic               ow_valid;
    logic [N-1:0]       ptr_inc;
    logic [N-1:0]       ptr_dec;
    logic [N-1:0]       ptr_ndf;
  } cpd_rx_report_t;

  // AU-4 interpreter state per slot, receive domain
  typedef enum logic [1:0] {
    AU_NORM = 2'd0,
    AU_AIS  = 2'd1,
    AU_LOP  = 2'd2
  } cpd_au_state_e;

  // high-order path status per slot, from a POH monitor
  typedef struct packed {
    logic       ais;
    logic       lop;
    logic       tim;
    logic       uneq;
    logic       plm;
    logic       rdi;
    logic       lom;
    logic       concat;
  } cpd_ho_sts_t;

  // one checked J1 byte, published by a POH monitor for the host
  typedef struct packed {
    logic       valid;
    slot_t      slot;
    logic [5:0] pos;
    byte_t      data;
    logic       last;
    logic       len64;
  } cpd_j1_pub_t;

  // accepted J2 trace of the selected VC-12, from a low-order lane
  typedef struct packed {
    logic             valid;
    logic             change;
    logic [15:0][7:0] trace;
  } cpd_j2_acc_t;

  // per-frame high-order counts per slot
  typedef struct packed {
    logic [3:0] b3_err;
    logic [3:0] g1_rei;
  } cpd_ho_cnt_t;

  // line and slot that a cross-connect output byte was taken from
  typedef struct packed {
    logic  line;
    logic  east;
    slot_t slot;
  } cpd_xc_from_t;

  // TU-12 pointer that a line tracker hands to a low-order lane after a change of source
  localparam logic [1:0] TU_JUST_NONE = 2'd0;
  localparam logic [1:0] TU_JUST_INC = 2'd1;
  localparam logic [1:0] TU_JUST_DEC = 2'd2;

  typedef struct packed {
    logic       ok;
    tu_ptr_t    ptr;
    logic [1:0] just;
  } cpd_lo_take_t;

  // low-order path status per position, read by the SNCP selector
  typedef struct packed {
    logic ais;
    logic lop;
    logic uneq;
    logic tim;
    logic plm;
    logic exc;
    logic deg;
    logic rdi;
  } cpd_lo_sts_t;

  // published per-position low-order counts, read by the mapper for V5 REI and RDI
  typedef struct packed {
    logic [7:0] bip_cnt;
    logic       rdi;
    logic       rfi;
  } cpd_lo_pub_t;

  // published per-position destuffer fields, read by the desynchronizer egress
  localparam int unsigned DESYNC_TTB_W = 12;

  typedef struct packed {
    logic [15:0]             wbits;
    logic signed [11:0]      gap;
    logic [7:0]              adj;
    logic                    cls;
    logic [5:0]              since;
    logic [15:0]             frame;
    logic [DESYNC_TTB_W-1:0] ttb;
  } cpd_desync_pub_t;

  // desynchronizer NCO state and egress visit record, passed between the egress pipeline halves
  localparam int unsigned DESYNC_FRAC = 24;
  localparam int unsigned DESYNC_RD_W = 13;
  localparam int unsigned DESYNC_ACC_W = 20;
  localparam int unsigned DESYNC_T_W = 16 + DESYNC_FRAC;
  localparam int unsigned DESYNC_CENTRE_BYTES = 13;
  localparam int signed DESYNC_AVAIL_MIN = 2;
  localparam int signed DESYNC_AVAIL_MAX = 24;
  localparam logic [31:0] DESYNC_P_NOM = 32'h8000_0000;
  // mean age of the last beat at an E1 visit, in TTB units
  localparam int unsigned DESYNC_BEAT_AGE = 60 + (10 * 2048 + 1215 * N / 2) / (1215 * N);

  typedef struct packed {
    logic                           run;
    logic                           ais;
    logic                           lane;
    tpos_t                          pos;
    logic [DESYNC_RD_W-1:0]         rd;
    logic [2:0]                     lag;
    logic [6:0]                     held;
    logic [DESYNC_T_W-1:0]          t;
    logic [31:0]                    p;
    logic signed [DESYNC_ACC_W-1:0] acc;
    logic [7:0]                     seen;
    logic [7:0]                     acq;
    logic                           fbit;
    logic                           lbit;
  } cpd_desync_nco_t;

  typedef struct packed {
    logic                   valid;
    e1_t                    e1;
    tpos_t                  pos_a;
    tpos_t                  pos_b;
    logic                   sel_b;
    logic                   squelch;
    logic                   fbit;
    logic                   lbit;
    logic                   fresh;
    logic                   handover;
    logic                   entry;
    tpos_t                  x_pos;
    logic [DESYNC_RD_W-1:0] x_rd;
    logic [2:0]             x_lag;
    logic [6:0]             x_held;
    logic                   data;
    logic                   slip;
    cpd_desync_pub_t        py;
    cpd_desync_nco_t        st;
  } cpd_desync_visit_t;

  // per-E1 selection, from the SNCP selector to the desynchronizer
  typedef struct packed {
    logic  valid;
    e1_t   e1;
    tpos_t pos_a;
    tpos_t pos_b;
    logic  sel_b;
    logic  switched;
    logic  squelch;
  } cpd_sncp_sel_t;

  // add inverse table lookup, from the mapper to the VC-12 cross-connect
  typedef struct packed {
    logic  valid;
    tpos_t pos;
  } cpd_add_lookup_req_t;

  typedef struct packed {
    logic equipped;
    e1_t  e1;
  } cpd_add_lookup_rsp_t;

  // mapper byte kind and context, from its locate stages to the builder
  typedef enum logic [3:0] {
    MAP_NONE,
    MAP_VPTR,
    MAP_V5,
    MAP_J2,
    MAP_ZERO,
    MAP_CBITS,
    MAP_S1,
    MAP_S2,
    MAP_DATA
  } cpd_map_kind_e;

  typedef struct packed {
    cpd_pos_t   pos;
    logic [1:0] mf;
    ttb_t       ttb;
    logic [3:0] j2_sel;
    logic       pl;
    logic       soh;
    logic       hptr;
    vc4_col_t   col;
    row_t       row;
    logic       tu;
    tpos_t      tpos;
    logic [5:0] idx;
    mfi_t       mfi;
    byte_t      fixed;
  } cpd_map_ctx_t;

  // VC-4 cross-connect source of one output slot
  typedef enum logic [2:0] {
    XC_UNEQ = 3'd0,
    XC_WEST = 3'd1,
    XC_EAST = 3'd2,
    XC_ADD  = 3'd3,
    XC_MSP  = 3'd4
  } cpd_xc_src_e;

  typedef struct packed {
    cpd_xc_src_e src;
    slot_t       slot;
  } cpd_xc_map_t;

  // MSP host commands, highest priority first
  typedef enum logic [2:0] {
    MSP_CLEAR     = 3'd0,
    MSP_LOCKOUT   = 3'd1,
    MSP_FORCED_P  = 3'd2,
    MSP_FORCED_W  = 3'd3,
    MSP_MANUAL_P  = 3'd4,
    MSP_MANUAL_W  = 3'd5
  } cpd_msp_cmd_e;

  // register and table access from the host to a unit
  typedef struct packed {
    logic                   valid;
    logic                   write;
    logic [TBL_W-1:0]       tbl;
    logic [TBL_INDEX_W-1:0] index;
    logic [REG_DATA_W-1:0]  wdata;
  } cpd_reg_req_t;

  typedef struct packed {
    logic                  ready;
    logic                  err;
    logic [REG_DATA_W-1:0] rdata;
  } cpd_reg_rsp_t;

  // table numbers on the indirect access port
  typedef enum logic [TBL_W-1:0] {
    TBL_VC12_XC    = 5'd0,
    TBL_SNCP_CMD   = 5'd1,
    TBL_J2_TX      = 5'd2,
    TBL_J2_EXP     = 5'd3,
    TBL_LO_STS_A   = 5'd4,
    TBL_LO_STS_B   = 5'd5,
    TBL_J1_TX      = 5'd6,
    TBL_J1_EXP     = 5'd7,
    TBL_J1_RX      = 5'd8,
    TBL_GROUP      = 5'd9,
    TBL_DESYNC     = 5'd10,
    TBL_MAPPER     = 5'd11,
    TBL_COUNTERS   = 5'd12,
    TBL_HO_STS     = 5'd13,
    TBL_TUG3       = 5'd14,
    TBL_VC3_STS    = 5'd15,
    TBL_VC3_J1_TX  = 5'd16,
    TBL_VC3_J1_EXP = 5'd17,
    TBL_VC3_J1_RX  = 5'd18
  } cpd_tbl_e;

  // framer settings
  typedef struct packed {
    logic [3:0] oof_bad;
    logic [3:0] if_good;
    logic [7:0] lof_set;
    logic [7:0] lof_clr;
    logic [7:0] los_bits;
  } cpd_cfg_framer_t;

  // receive section settings
  typedef struct packed {
    logic [9:0] b2_exc_thr;
    logic [9:0] b2_deg_thr;
    logic [3:0] b2_window;
    logic       j0_tim_en;
  } cpd_cfg_rxsoh_t;

  // transmit section settings, per port
  typedef struct packed {
    logic       force_ms_ais;
    logic       force_ms_rdi;
    logic       auto_ms_rdi;
    logic [7:0] k1;
    logic [7:0] k2;
    logic [3:0] s1;
    logic [7:0] e1;
    logic [7:0] e2;
    logic [7:0] f1;
    logic       b1_inv;
    logic       b2_inv;
    logic [15:0][7:0] j0;
  } cpd_cfg_txport_t;

  // receive section settings, per line
  typedef struct packed {
    logic [15:0][7:0] j0_exp;
  } cpd_cfg_rxline_t;

  // high-order path settings
  typedef struct packed {
    logic [7:0] c2_tx;
    logic [7:0] c2_exp;
    logic       tim_en;
    logic       ais_on_tim;
    logic       ais_on_uneq;
    logic       j1_len64;
    logic [N-1:0] b3_inv;
  } cpd_cfg_ho_t;

  // MSP selector settings
  typedef struct packed {
    logic                 enable;
    logic                 work_east;
    logic                 revertive;
    logic [MSP_WTR_W-1:0] wtr_frames;
    cpd_msp_cmd_e         cmd;
  } cpd_cfg_msp_t;

  // VC-12 whose J2 trace the host reads, fields as in the register
  typedef struct packed {
    logic       lane;
    logic [3:0] slot;
    logic [1:0] k;
    logic [2:0] l;
    logic [1:0] m;
  } cpd_j2_sel_t;

  // low-order path settings
  typedef struct packed {
    logic [2:0] v5_label_exp;
    logic       tim_en;
    logic       ais_on_tim;
    logic       ais_on_uneq;
    logic [7:0] exc_thr;
    logic [7:0] deg_thr;
    cpd_j2_sel_t j2_sel;
  } cpd_cfg_lo_t;

  // SNCP settings
  localparam int unsigned SNCP_HOLDOFF_W = 20;
  localparam int unsigned SNCP_WTR_W = 24;

  typedef struct packed {
    logic [SNCP_HOLDOFF_W-1:0] holdoff_frames;
    logic [SNCP_WTR_W-1:0]     wtr_frames;
    logic                      revertive;
    logic                      sd_enable;
    logic                      tim_sf;
  } cpd_cfg_sncp_t;

  // desynchronizer and mapper settings
  typedef struct packed {
    logic [2:0] leak_rate;
    logic [7:0] acq_frames;
    logic [3:0] kp_shift;
    logic [3:0] ki_shift;
    logic [3:0] acq_kp_shift;
    logic [3:0] acq_ki_shift;
  } cpd_cfg_desync_t;

  typedef struct packed {
    logic [7:0] loss_visits;
  } cpd_cfg_mapper_t;

  // VC-3 trace settings
  typedef struct packed {
    logic j1_len64;
  } cpd_cfg_vc3_t;

  // the one configuration struct, shadow and active copies live in the host unit
  typedef struct packed {
    cpd_cfg_framer_t          framer;
    cpd_cfg_rxsoh_t           rxsoh;
    cpd_cfg_rxline_t [1:0]    rxline;
    cpd_cfg_txport_t [1:0]    txport;
    cpd_cfg_ho_t              ho;
    cpd_xc_map_t [N-1:0]      xc_tx;
    cpd_xc_map_t [N-1:0]      xc_a;
    cpd_xc_map_t [N-1:0]      xc_b;
    cpd_cfg_msp_t             msp;
    cpd_cfg_lo_t              lo;
    cpd_cfg_sncp_t            sncp;
    cpd_cfg_desync_t          desync;
    cpd_cfg_mapper_t          mapper;
    cpd_cfg_vc3_t             vc3;
  } cpd_cfg_t;

  function automatic cpd_cfg_t cfg_reset_value();
    cpd_cfg_t c;
    c = '0;
    c.framer.oof_bad = 4'd4;
    c.framer.if_good = 4'd2;
    c.framer.lof_set = 8'd24;
    c.framer.lof_clr = 8'd24;
    c.framer.los_bits = 8'd255;
    c.rxsoh.b2_exc_thr = 10'd100;
    c.rxsoh.b2_deg_thr = 10'd10;
    c.rxsoh.b2_window = 4'd8;
    for (int p = 0; p < 2; p++) begin
      c.txport[p].auto_ms_rdi = 1'b1;
      c.txport[p].s1 = 4'hF;
    end
    c.ho.c2_tx = C2_TUG;
    c.ho.c2_exp = C2_TUG;
    for (int s = 0; s < int'(N); s++) begin
      c.xc_tx[s].src = XC_ADD;
      c.xc_tx[s].slot = slot_t'(s);
      c.xc_a[s].src = XC_WEST;
      c.xc_a[s].slot = slot_t'(s);
      c.xc_b[s].src = XC_EAST;
      c.xc_b[s].slot = slot_t'(s);
    end
    c.msp.wtr_frames = MSP_WTR_W'(2_400_000);
    c.lo.v5_label_exp = V5_LABEL_ASYNC;
    c.lo.exc_thr = 8'd8;
    c.lo.deg_thr = 8'd2;
    c.sncp.wtr_frames = 24'd40000;
    c.desync.leak_rate = 3'd0;
    c.desync.acq_frames = 8'd16;
    c.desync.kp_shift = 4'd6;
    c.desync.ki_shift = 4'd12;
    c.desync.acq_kp_shift = 4'd3;
    c.desync.acq_ki_shift = 4'd8;
    c.mapper.loss_visits = 8'd32;
    return c;
  endfunction

  // VC-3 tributaries: E3 or DS3 in a C-3, carried as a TU-3 in one TUG-3
  localparam int unsigned TUG3_PER_VC4 = 3;
  localparam int unsigned TUG3S = TUG3_PER_VC4 * N;
  localparam int unsigned TRIB_GROUPS = TUG3S;
  localparam int unsigned TRIB_GROUP_SLOTS = 21;
  localparam int unsigned TUG3_COLS = 86;
  localparam int unsigned VC3_COLS = 85;
  localparam int unsigned C3_COLS = 84;
  localparam int unsigned TU3_OFFSETS = ROWS * VC3_COLS;
  localparam int unsigned TU3_PTR_W = 10;
  localparam int unsigned TU3_ALIGNED_PTR = 595;
  localparam int unsigned TUG3_W = (TUG3S > 1) ? $clog2(TUG3S) : 1;
  localparam int unsigned VC3_COL_W = 7;
  localparam logic [7:0] C2_ASYNC_C3 = 8'h04;

  // group time bases, sixteenths of the tributary's own UI, modulo-405 accumulators
  localparam int unsigned GTB_MOD = 405;
  localparam int unsigned GTB_STEP_E3 = 11456 / N;
  localparam int unsigned GTB_STEP_DS3 = 14912 / N;
  localparam int unsigned GROUP_EGRESS_LEAD = 4096;
  // cycles from a group's first visit at the desynchronizer to its byte at the egress port
  localparam int unsigned DESYNC_GTB_LEAD = 13;

  typedef logic [TUG3_W-1:0] tug3_t;
  typedef logic [TU3_PTR_W-1:0] tu3_ptr_t;

  typedef enum logic [1:0] {
    TRIB_E1  = 2'd0,
    TRIB_E3  = 2'd1,
    TRIB_DS3 = 2'd2
  } cpd_trib_mode_e;

  typedef enum logic {
    TUG3_TUG2 = 1'b0,
    TUG3_TU3  = 1'b1
  } cpd_tug3_struct_e;

  // one VC-3 byte from a TU-3 interpreter of a low-order lane, column 0 is the POH, with the AU-4 pointer of
  // the drop copy's slot modulo 87 at that byte
  localparam int unsigned AU_PHASE_W = 7;

  typedef struct packed {
    logic                  valid;
    tug3_t                 tug3;
    row_t                  row;
    logic [VC3_COL_W-1:0]  col;
    byte_t                 data;
    logic                  inc;
    logic                  dec;
    logic                  ndf;
    tu3_ptr_t              ptr;
    logic [AU_PHASE_W-1:0] au_phase;
  } cpd_vc3_beat_t;

  // TU-3 interpreter state per TUG-3
  typedef struct packed {
    logic ais;
    logic lop;
  } cpd_tu3_sts_t;

  // TUG-3 index of a VC-4 slot and TUG-3 number k
  function automatic tug3_t tug3_index(slot_t slot, logic [1:0] k);
    return tug3_t'(int'(slot) * 3 + int'(k));
  endfunction

  // desynchronizer store and loop of a group
  localparam int unsigned C3_STORE_WORDS = 16;
  localparam int unsigned C3_STORE_WORD_W = $clog2(C3_STORE_WORDS);
  localparam int unsigned C3_STORE_AW = TUG3_W + C3_STORE_WORD_W;
  localparam int unsigned C3_SINCE_W = 7;
  localparam int unsigned C3_RD_W = 13;

  // published per-TUG-3 destuffer fields, read by the group engine
  localparam int unsigned C3_PHI_W = 20;
  localparam int unsigned C3_BITS_W = 4;
  localparam int unsigned C3_AGE_W = 12;

  typedef struct packed {
    logic [15:0]           wbits;
    logic [C3_PHI_W-1:0]   phi;
    logic [C3_BITS_W-1:0]  last;
    logic [C3_BITS_W-1:0]  prev;
    logic [C3_AGE_W-1:0]   age;
    logic [C3_SINCE_W-1:0] since;
    logic [FRAME_W-1:0]    frame;
  } cpd_c3_pub_t;

  // group selection, presented with the group's first visit
  typedef struct packed {
    tug3_t tug3_a;
    tug3_t tug3_b;
    logic  sel_b;
    logic  squelch;
  } cpd_group_sel_t;

  // group and TUG-3 tables, active bank as the VC-12 cross-connect holds it
  typedef struct packed {
    logic       en;
    slot_t      slot;
    logic [1:0] k;
  } cpd_grp_addr_t;

  typedef struct packed {
    cpd_trib_mode_e mode;
    cpd_grp_addr_t  add;
    cpd_grp_addr_t  a;
    cpd_grp_addr_t  b;
  } cpd_grp_entry_t;

  typedef struct packed {
    cpd_tug3_struct_e add;
    cpd_tug3_struct_e a;
    cpd_tug3_struct_e b;
  } cpd_tug3_entry_t;

  typedef struct packed {
    cpd_grp_entry_t [TRIB_GROUPS-1:0] grp;
    cpd_tug3_entry_t [TUG3S-1:0]      tug3;
  } cpd_grp_tbl_t;

  // VC-3 path defects of one lane and TUG-3, levels for the group SNCP selector and the add G1
  typedef struct packed {
    logic ais;
    logic lop;
    logic uneq;
    logic plm;
    logic tim;
    logic exc;
    logic deg;
    logic rdi_tx;
  } cpd_vc3_def_t;

  // VC-3 counts of one lane and TUG-3 for one frame of the drop copy stream
  typedef struct packed {
    logic [3:0] b3_err;
    logic [3:0] rei;
    logic       inc;
    logic       dec;
    logic       ndf;
  } cpd_vc3_cnt_t;

  // group SNCP selection, held for a whole pass of the group
  typedef struct packed {
    logic sel_b;
    logic squelch;
  } cpd_grp_sncp_t;

  // Group and TUG-3 views served by the VC-12 cross-connect, and VC-3 status served by the low-order lanes.
  // Each is a lookup port: the reader drives an index in one cycle and takes the value in the next, as with
  // the E1 status and publication ports. Readers with 3 x N entries to serve keep no copies of their own.
  typedef struct packed {
    cpd_grp_entry_t entry;
    cpd_grp_sncp_t  sel;
  } cpd_grp_view_t;

  typedef struct packed {
    cpd_tug3_entry_t st;
    logic            add_en;
    tug3_t           add_group;
    cpd_trib_mode_e  add_mode;
    cpd_trib_mode_e  rate_a;
    cpd_trib_mode_e  rate_b;
  } cpd_tug3_view_t;

  // defects and a running B3 error count of one lane and TUG-3, for the add G1
  localparam int unsigned VC3_B3_SUM_W = 8;

  typedef struct packed {
    cpd_vc3_def_t              def;
    logic [VC3_B3_SUM_W-1:0]   b3_sum;
  } cpd_vc3_pub_t;

  // per-frame counts of one lane, one TUG-3 a beat
  typedef struct packed {
    logic         valid;
    tug3_t        tug3;
    cpd_vc3_cnt_t cnt;
  } cpd_vc3_cnt_ev_t;

  // group NCO and loop
  localparam int unsigned GROUP_FRAC = 24;
  localparam int unsigned GROUP_T_W = 16 + GROUP_FRAC;
  localparam int unsigned GROUP_ACC_W = 20;
  localparam int unsigned GROUP_CENTRE_BYTES = 56;
  localparam int signed GROUP_AVAIL_MIN = 21;
  localparam int signed GROUP_AVAIL_MAX = 96;
  localparam int unsigned GROUP_START_LEAD_E3 = 2378;
  localparam int unsigned GROUP_START_LEAD_DS3 = 1840;
  localparam int unsigned GROUP_KP_BASE = 11;
  localparam int unsigned GROUP_KI_BASE = 20;
  localparam int unsigned GROUP_ACQ_FRAMES = 180;
  localparam int unsigned GROUP_GEAR_FRAMES = 32;
  localparam int unsigned GROUP_GEARS = 4;
  localparam int unsigned GROUP_PULL_FRAMES = 16;
  localparam int unsigned GROUP_PULL_KP = 11;
  localparam int unsigned GROUP_ACQ_KP = 12;
  localparam int unsigned GROUP_ACQ_KI = 21;
  localparam int unsigned GROUP_SMOOTH = 4;
  localparam int unsigned GROUP_AVG_W = 30;
  localparam logic [31:0] GROUP_P_NOM = 32'h8000_0000;
  localparam logic [31:0] GROUP_P_MIN = 32'h7800_0000;
  localparam logic [31:0] GROUP_P_MAX = 32'h8800_0000;

  typedef struct packed {
    logic                          run;
    cpd_trib_mode_e                mode;
    logic                          ais;
    logic                          lane;
    tug3_t                         pos;
    logic [C3_RD_W-1:0]            rd;
    logic [GROUP_T_W-1:0]          t;
    logic [31:0]                   p;
    logic signed [GROUP_ACC_W-1:0] acc;
    logic signed [GROUP_AVG_W-1:0] avg;
    logic [C3_PHI_W-1:0]           seen;
    logic [7:0]                    acq;
    logic                          fbit;
    logic                          lbit;
    logic                          room;
  } cpd_group_nco_t;

  // one rotation of a group, passed between the engine and its loop
  typedef struct packed {
    logic           valid;
    tug3_t          group;
    cpd_trib_mode_e mode;
    stamp_t         t;
    logic           fbit;
    logic           lbit;
    logic           data;
    logic           slip;
    logic [15:0]    wbits;
    cpd_group_nco_t st;
  } cpd_group_rot_t;

  function automatic int unsigned group_start_lead(input cpd_trib_mode_e mode);
    return (mode == TRIB_DS3) ? GROUP_START_LEAD_DS3 : GROUP_START_LEAD_E3;
  endfunction

  function automatic int unsigned group_fill_centre(input cpd_trib_mode_e mode);
    return (GROUP_CENTRE_BYTES << 7) + group_start_lead(mode);
  endfunction

  // a host that asks for a longer acquisition gets it, never a shorter one
  function automatic logic [7:0] group_acq_frames(input logic [7:0] acq_frames);
    return (acq_frames > 8'(GROUP_ACQ_FRAMES)) ? acq_frames : 8'(GROUP_ACQ_FRAMES);
  endfunction

  // status and events gathered at the top for the alarm tree, transmit domain
  typedef struct packed {
    cpd_line_sts_t [1:0]          line;
    logic [1:0]                   rx_reset;
    logic [1:0]                   clk_dead;
    cpd_ho_sts_t [1:0][N-1:0]     ho;
    logic [1:0][N-1:0]            hopp_slip;
    logic                         msp_east;
    logic                         msp_switch;
    logic                         trib_seq_err;
    logic [1:0][1:0]              dcc_ovf;
    logic [1:0]                   lo_change;
    logic                         sncp_switch;
    logic                         desync_slip;
    logic                         mapper_slip;
    logic [1:0]                   vc3_change;
  } cpd_status_t;

  localparam cpd_cfg_t CFG_RESET = cfg_reset_value();

endpackage
