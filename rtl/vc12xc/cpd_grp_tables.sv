module cpd_grp_tables
  import cpd_pkg::*;
#(
    localparam int unsigned SIDES = 3,
    localparam int unsigned MODES = 3,
    localparam int unsigned E1_COUNT_W = $clog2(E1S + 1),
    localparam int unsigned GRP_COUNT_W = $clog2(TRIB_GROUPS + 1)
) (
    input logic clk,
    input logic rst_n,

    // cross-connect state: start-up clear, commit busy, flips of the drop and add banks
    input logic init_i,
    input logic busy_i,
    input logic drop_flip_i,
    input logic add_flip_i,

    input  cpd_reg_req_t reg_req_i,
    output cpd_reg_rsp_t reg_rsp_o,
    output logic         quiet_o,

    // structure seen by an E1 address word on its side, and the reference it moves
    input  logic  [1:0] e1_side_i,
    input  tug3_t       e1_tug3_i,
    output logic        e1_tu3_o,
    input  logic        e1_move_i,
    input  logic        e1_old_en_i,
    input  tug3_t       e1_old_tug3_i,
    input  logic        e1_new_en_i,
    input  tug3_t       e1_new_tug3_i,

    output cpd_grp_tbl_t grp_shadow_o,
    output cpd_grp_tbl_t grp_add_o,
    output cpd_grp_tbl_t grp_drop_o
);

  localparam int unsigned SIDE_ADD = 0;
  localparam int unsigned SIDE_A = 1;
  localparam int unsigned SIDE_B = 2;
  localparam int unsigned E1_PER_TUG3 = 21;

  typedef logic [E1_COUNT_W-1:0] e1_count_t;
  typedef logic [GRP_COUNT_W-1:0] grp_count_t;

  typedef struct packed {
    logic en;
    tug3_t tug3;
    logic [1:0] mode;
  } ref_t;

  // register view of a group address: enable in 7, slot in 5:2, k in 1:0
  function automatic logic [7:0] addr_byte(cpd_grp_addr_t a);
    logic [7:0] b;
    b      = '0;
    b[7]   = a.en;
    b[5:2] = 4'(a.slot);
    b[1:0] = a.k;
    return b;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  // bit 6 and the slot bits above the build are checked by byte_ok
  function automatic cpd_grp_addr_t byte_addr(logic [7:0] b);
    cpd_grp_addr_t a;
    a.en   = b[7];
    a.slot = slot_t'(b[5:2]);
    a.k    = b[1:0];
    return a;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_off UNUSEDSIGNAL */
  // the enable takes any value, and the mode is not part of an address
  function automatic logic byte_ok(logic [7:0] b);
    return !b[6] && (int'(b[5:2]) < int'(N)) && (b[1:0] != 2'd3);
  endfunction

  // a field out of range stays inside the build here, its write is refused anyway
  function automatic tug3_t addr_tug3(cpd_grp_addr_t a);
    if ((int'(a.slot) < int'(N)) && (a.k != 2'd3)) return tug3_index(a.slot, a.k);
    return '0;
  endfunction

  function automatic cpd_grp_addr_t side_addr(cpd_grp_entry_t e, int unsigned side);
    if (side == SIDE_ADD) return e.add;
    if (side == SIDE_A) return e.a;
    return e.b;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic cpd_tug3_struct_e side_struct(cpd_tug3_entry_t e, int unsigned side);
    if (side == SIDE_ADD) return e.add;
    if (side == SIDE_A) return e.a;
    return e.b;
  endfunction

  // banks
  cpd_grp_tbl_t shadow;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grp_add_o  <= '0;
      grp_drop_o <= '0;
    end else begin
      if (add_flip_i) grp_add_o <= shadow;
      if (drop_flip_i) grp_drop_o <= shadow;
    end
  end

  assign grp_shadow_o = shadow;

  // reference counts of the shadow bank
  e1_count_t  e1_count [SIDES][TUG3S];
  grp_count_t grp_count[SIDES][MODES] [TUG3S];

  // host access
  typedef enum logic [1:0] {
    HOST_IDLE  = 2'd0,
    HOST_CHECK = 2'd1,
    HOST_APPLY = 2'd2,
    HOST_DONE  = 2'd3
  } host_state_e;

  host_state_e                   host_state;
  cpd_reg_rsp_t                  rsp;
  logic                          req_grp;
  logic                          req_tug3;
  logic                          req_in_range;
  logic                          op_tug3;
  tug3_t                         op_index;
  logic         [REG_DATA_W-1:0] op_wdata;

  assign req_grp = reg_req_i.tbl == TBL_GROUP;
  assign req_tug3 = reg_req_i.tbl == TBL_TUG3;
  assign req_in_range = int'(reg_req_i.index) < int'(TUG3S);
  assign quiet_o = (host_state == HOST_IDLE) || (host_state == HOST_DONE);

  // decode of the written entry
  cpd_grp_entry_t  new_grp;
  cpd_grp_entry_t  old_grp;
  cpd_tug3_entry_t new_tug3;
  cpd_tug3_entry_t old_tug3;
  logic            fields_ok;

  always_comb begin
    new_grp.mode = cpd_trib_mode_e'(op_wdata[1:0]);
    new_grp.add  = byte_addr(op_wdata[15:8]);
    new_grp.a    = byte_addr(op_wdata[23:16]);
    new_grp.b    = byte_addr(op_wdata[31:24]);
    new_tug3.add = cpd_tug3_struct_e'(op_wdata[0]);
    new_tug3.a   = cpd_tug3_struct_e'(op_wdata[1]);
    new_tug3.b   = cpd_tug3_struct_e'(op_wdata[2]);
    old_grp      = shadow.grp[op_index];
    old_tug3     = shadow.tug3[op_index];
    if (op_tug3) begin
      fields_ok = op_wdata[31:3] == '0;
    end else begin
      fields_ok = (op_wdata[1:0] != 2'd3) && (op_wdata[7:2] == '0) && byte_ok(op_wdata[15:8]) &&
          byte_ok(op_wdata[23:16]) && byte_ok(op_wdata[31:24]);
    end
  end

  // checks, each a single look at the structure or a count
  ref_t old_ref[SIDES];
  ref_t new_ref[SIDES];
  logic refuse;

  always_comb begin
    refuse = !fields_ok;
    for (int s = 0; s < int'(SIDES); s++) begin
      old_ref[s].en   = side_addr(old_grp, s).en;
      old_ref[s].tug3 = addr_tug3(side_addr(old_grp, s));
      old_ref[s].mode = old_grp.mode;
      new_ref[s].en   = side_addr(new_grp, s).en;
      new_ref[s].tug3 = addr_tug3(side_addr(new_grp, s));
      new_ref[s].mode = new_grp.mode;
    end

    if (op_tug3) begin
      for (int s = 0; s < int'(SIDES); s++) begin
        if (side_struct(
                new_tug3, s
            ) == TUG3_TU3 && side_struct(
                old_tug3, s
            ) == TUG3_TUG2 && e1_count[s][op_index] != '0)
          refuse = 1'b1;
        if (side_struct(
                new_tug3, s
            ) == TUG3_TUG2 && side_struct(
                old_tug3, s
            ) == TUG3_TU3 && (grp_count[s][0][op_index] != '0 || grp_count[s][1][op_index] != '0 ||
                              grp_count[s][2][op_index] != '0))
          refuse = 1'b1;
      end
    end else begin
      for (int s = 0; s < int'(SIDES); s++) begin
        if (new_ref[s].en && side_struct(shadow.tug3[new_ref[s].tug3], s) == TUG3_TUG2)
          refuse = 1'b1;
      end

      // the entry's own old reference does not count against it
      if (new_ref[SIDE_ADD].en &&
          (grp_count[SIDE_ADD][0][new_ref[SIDE_ADD].tug3] + grp_count[SIDE_ADD][1][new_ref[SIDE_ADD].tug3] +
           grp_count[SIDE_ADD][2][new_ref[SIDE_ADD].tug3] -
           GRP_COUNT_W'(old_ref[SIDE_ADD].en && old_ref[SIDE_ADD].tug3 == new_ref[SIDE_ADD].tug3)) != '0)
        refuse = 1'b1;

      for (int s = int'(SIDE_A); s <= int'(SIDE_B); s++) begin
        for (int m = int'(TRIB_E3); m <= int'(TRIB_DS3); m++) begin
          if (new_ref[s].en && int'(new_grp.mode) == (int'(TRIB_E3) + int'(TRIB_DS3) - m) &&
              (grp_count[s][m][new_ref[s].tug3] -
               GRP_COUNT_W'(old_ref[s].en && int'(old_ref[s].mode) == m &&
                            old_ref[s].tug3 == new_ref[s].tug3)) != '0)
            refuse = 1'b1;
        end
      end
    end
  end

  // moves of a group write, applied the cycle after the check
  logic move_grp;
  ref_t move_old [SIDES];
  ref_t move_new [SIDES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_state <= HOST_IDLE;
      rsp        <= '0;
      op_tug3    <= 1'b0;
      op_index   <= '0;
      op_wdata   <= '0;
      shadow     <= '0;
      move_grp   <= 1'b0;
      for (int s = 0; s < int'(SIDES); s++) begin
        move_old[s] <= '0;
        move_new[s] <= '0;
      end
    end else begin
      move_grp <= 1'b0;
      unique case (host_state)
        HOST_IDLE: begin
          rsp      <= '0;
          op_tug3  <= req_tug3;
          op_index <= tug3_t'(reg_req_i.index);
          op_wdata <= reg_req_i.wdata;
          if (reg_req_i.valid && (req_grp || req_tug3) && !init_i) begin
            if (!req_in_range) begin
              rsp.err    <= 1'b1;
              host_state <= HOST_DONE;
            end else if (!reg_req_i.write) begin
              if (req_tug3) begin
                rsp.rdata <= REG_DATA_W'({
                  shadow.tug3[tug3_t'(reg_req_i.index)].b,
                  shadow.tug3[tug3_t'(reg_req_i.index)].a,
                  shadow.tug3[tug3_t'(reg_req_i.index)].add
                });
              end else begin
                rsp.rdata <= {
                  addr_byte(shadow.grp[tug3_t'(reg_req_i.index)].b),
                  addr_byte(shadow.grp[tug3_t'(reg_req_i.index)].a),
                  addr_byte(shadow.grp[tug3_t'(reg_req_i.index)].add),
                  6'd0,
                  shadow.grp[tug3_t'(reg_req_i.index)].mode
                };
              end
              host_state <= HOST_DONE;
            end else if (!busy_i) begin
              host_state <= HOST_CHECK;
            end
          end
        end

        HOST_CHECK: begin
          if (refuse) begin
            rsp.err    <= 1'b1;
            host_state <= HOST_DONE;
          end else begin
            if (op_tug3) begin
              shadow.tug3[op_index] <= new_tug3;
            end else begin
              shadow.grp[op_index] <= new_grp;
              move_grp             <= 1'b1;
              move_old             <= old_ref;
              move_new             <= new_ref;
            end
            host_state <= HOST_APPLY;
          end
        end

        HOST_APPLY: host_state <= HOST_DONE;

        default: begin
          rsp        <= '0;
          host_state <= HOST_IDLE;
        end
      endcase
    end
  end

  always_comb begin
    reg_rsp_o       = rsp;
    reg_rsp_o.ready = (host_state == HOST_DONE);
    if (host_state != HOST_DONE) begin
      reg_rsp_o.err   = 1'b0;
      reg_rsp_o.rdata = '0;
    end
  end

  // E1 side of the checks
  assign e1_tu3_o = side_struct(shadow.tug3[e1_tug3_i], int'(e1_side_i)) == TUG3_TU3;

  logic e1_move_q;
  logic [1:0] e1_side_q;
  logic e1_old_en_q;
  tug3_t e1_old_tug3_q;
  logic e1_new_en_q;
  tug3_t e1_new_tug3_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e1_move_q     <= 1'b0;
      e1_side_q     <= '0;
      e1_old_en_q   <= 1'b0;
      e1_old_tug3_q <= '0;
      e1_new_en_q   <= 1'b0;
      e1_new_tug3_q <= '0;
    end else begin
      e1_move_q     <= e1_move_i;
      e1_side_q     <= e1_side_i;
      e1_old_en_q   <= e1_old_en_i;
      e1_old_tug3_q <= e1_old_tug3_i;
      e1_new_en_q   <= e1_new_en_i;
      e1_new_tug3_q <= e1_new_tug3_i;
    end
  end

  // count updates, one reference out and one in per side
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < int'(SIDES); s++) begin
        for (int t = 0; t < int'(TUG3S); t++) begin
          e1_count[s][t] <= E1_COUNT_W'(E1_PER_TUG3);
          for (int m = 0; m < int'(MODES); m++) grp_count[s][m][t] <= '0;
        end
      end
    end else begin
      for (int s = 0; s < int'(SIDES); s++) begin
        for (int t = 0; t < int'(TUG3S); t++) begin
          if (e1_move_q && int'(e1_side_q) == s) begin
            e1_count[s][t] <= e1_count[s][t] +
                E1_COUNT_W'(e1_new_en_q && int'(e1_new_tug3_q) == t) -
                E1_COUNT_W'(e1_old_en_q && int'(e1_old_tug3_q) == t);
          end
          for (int m = 0; m < int'(MODES); m++) begin
            if (move_grp) begin
              grp_count[s][m][t] <= grp_count[s][m][t] +
                  GRP_COUNT_W'(move_new[s].en && int'(move_new[s].tug3) == t && int'(move_new[s].mode) == m) -
                  GRP_COUNT_W'(move_old[s].en && int'(move_old[s].tug3) == t && int'(move_old[s].mode) == m);
            end
          end
        end
      end
    end
  end

`ifndef SYNTHESIS
  a_rsp_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    reg_rsp_o.ready |=> !reg_rsp_o.ready);
  a_no_flip_mid_write :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    (drop_flip_i || add_flip_i) |-> quiet_o);
  a_no_move_overlap :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) !(e1_move_q && move_grp));
`endif

endmodule
