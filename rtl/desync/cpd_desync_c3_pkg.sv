package cpd_desync_c3_pkg;
  import cpd_pkg::*;

  localparam int unsigned C3_STORE_WORDS = 16;
  localparam int unsigned C3_STORE_WORD_W = $clog2(C3_STORE_WORDS);
  localparam int unsigned C3_STORE_AW = TUG3_W + C3_STORE_WORD_W;
  localparam int unsigned C3_SINCE_W = 7;
  localparam int unsigned C3_RD_W = 13;
  localparam int unsigned C3_ADJ_W = 8;

  // published per-TUG-3 destuffer fields, read by the group engine
  typedef struct packed {
    logic [15:0]           wbits;
    logic [C3_ADJ_W-1:0]   adj;
    logic [1:0]            cls;
    logic [1:0]            acls;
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

  // group NCO and loop
  localparam int unsigned GROUP_FRAC = 24;
  localparam int unsigned GROUP_T_W = 16 + GROUP_FRAC;
  localparam int unsigned GROUP_ACC_W = 20;
  localparam int unsigned GROUP_CENTRE_BYTES = 56;
  localparam int signed GROUP_AVAIL_MIN = 21;
  localparam int signed GROUP_AVAIL_MAX = 96;
  localparam int unsigned GROUP_START_LEAD_E3 = 2378;
  localparam int unsigned GROUP_START_LEAD_DS3 = 1840;
  localparam int unsigned GROUP_KP_BASE = 10;
  localparam int unsigned GROUP_KI_BASE = 19;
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
    logic [C3_ADJ_W-1:0]           seen;
    logic [C3_ADJ_W-1:0]           seen_au;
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

endpackage
