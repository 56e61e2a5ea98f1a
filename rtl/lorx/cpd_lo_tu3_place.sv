module cpd_lo_tu3_place
  import cpd_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  logic          valid_i,
    input  logic          fs_i,
    input  tug3_t         index_i,
    input  tu3_ptr_t      offset_i,
    input  tu3_ptr_t      ptr_i,
    input  byte_t         data_i,
    input  logic          inc_i,
    input  logic          dec_i,
    input  logic          ndf_i,
    output cpd_vc3_beat_t vc3_o,
    output logic          fs_o
);

  typedef struct packed {
    logic     valid;
    logic     fs;
    tug3_t    index;
    tu3_ptr_t offset;
    tu3_ptr_t ptr;
    byte_t    data;
    logic     inc;
    logic     dec;
    logic     ndf;
  } issue_t;

  typedef struct packed {
    logic     valid;
    logic     fs;
    tug3_t    index;
    tu3_ptr_t ptr;
    byte_t    data;
    logic     inc;
    logic     dec;
    logic     ndf;
  } place_t;

  issue_t                 issue_q;
  place_t                 place_q;
  tu3_ptr_t               place_index;
  logic     [TU3_PTR_W:0] place_diff;
  row_t                   place_row;

  // index in the VC-3, (offset - pointer) mod 765
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_q <= '0;
    end else begin
      issue_q <= '{
          valid: valid_i,
          fs: fs_i,
          index: index_i,
          offset: offset_i,
          ptr: ptr_i,
          data: data_i,
          inc: inc_i,
          dec: dec_i,
          ndf: ndf_i
      };
    end
  end

  assign place_diff = {1'b0, issue_q.offset} - {1'b0, issue_q.ptr};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      place_q     <= '0;
      place_index <= '0;
    end else begin
      place_q <= '{
          valid: issue_q.valid,
          fs: issue_q.fs,
          index: issue_q.index,
          ptr: issue_q.ptr,
          data: issue_q.data,
          inc: issue_q.inc,
          dec: issue_q.dec,
          ndf: issue_q.ndf
      };
      place_index <= place_diff[TU3_PTR_W] ? place_diff[TU3_PTR_W-1:0] + tu3_ptr_t'(TU3_OFFSETS) :
          place_diff[TU3_PTR_W-1:0];
    end
  end

  // row and column
  always_comb begin
    place_row = '0;
    for (int r = 1; r < int'(ROWS); r++) begin
      if (place_index >= tu3_ptr_t'(r * VC3_COLS)) place_row = row_t'(r);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vc3_o <= '0;
      fs_o  <= 1'b0;
    end else begin
      vc3_o <= '{
          valid: place_q.valid,
          tug3: place_q.index,
          row: place_row,
          col: VC3_COL_W'(place_index - tu3_ptr_t'(place_row) * tu3_ptr_t'(VC3_COLS)),
          data: place_q.data,
          inc: place_q.inc,
          dec: place_q.dec,
          ndf: place_q.ndf,
          ptr: place_q.ptr
      };
      fs_o <= place_q.fs;
    end
  end

`ifndef SYNTHESIS
  a_offset_range :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    issue_q.valid |-> (issue_q.ptr < tu3_ptr_t'(TU3_OFFSETS)) && (issue_q.offset < tu3_ptr_t'(TU3_OFFSETS)));
  a_vc3_range :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    vc3_o.valid |-> (vc3_o.row < row_t'(ROWS)) && (vc3_o.col < VC3_COL_W'(VC3_COLS)));
  a_frame_start_alone :
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) fs_o |-> !vc3_o.valid);
`endif

endmodule
