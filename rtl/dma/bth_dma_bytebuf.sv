// DMA input byte buffer

module bth_dma_bytebuf
  import bth_pkg::*;
#(
    parameter  int unsigned DEPTH      = 128,
    parameter  int unsigned BYTE_W     = SYM_W,
    localparam int unsigned BEAT_BYTES = AXI_STRB_W,
    localparam int unsigned LANE_W     = $clog2(BEAT_BYTES),
    localparam int unsigned COUNT_W    = $clog2(DEPTH + 1)
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_wr_valid,
    input  logic [BEAT_BYTES*BYTE_W-1:0] i_wr_data,
    input  logic [           LANE_W-1:0] i_wr_offset,
    input  logic [             LANE_W:0] i_wr_count,
    input  logic                         i_wr_err,
    output logic                         o_rd_valid,
    output logic [           BYTE_W-1:0] o_rd_data,
    output logic                         o_rd_err,
    input  logic                         i_rd_pop,
    output logic [          COUNT_W-1:0] o_count
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned ROWS = DEPTH / BEAT_BYTES;
  localparam int unsigned ROW_W = $clog2(ROWS);

  logic [      BYTE_W-1:0] data_r      [     DEPTH];
  logic [       DEPTH-1:0] err_r;
  logic [       PTR_W-1:0] wr_ptr_r;
  logic [       PTR_W-1:0] rd_ptr_r;
  logic [     COUNT_W-1:0] count_r;
  logic [      LANE_W-1:0] wr_lane;
  logic [       ROW_W-1:0] wr_row;
  logic [       ROW_W-1:0] wr_row_next;
  logic [2*BEAT_BYTES-1:0] window;
  logic [      LANE_W-1:0] rotate;
  logic [      BYTE_W-1:0] rotated     [BEAT_BYTES];

  assign wr_lane = wr_ptr_r[LANE_W-1:0];
  assign wr_row = wr_ptr_r[PTR_W-1:LANE_W];
  assign wr_row_next = wr_row + ROW_W'(1);

  // Mark the lanes of this row and the next that take bytes
  assign window = (((2 * BEAT_BYTES)'(1) << i_wr_count) - (2 * BEAT_BYTES)'(1)) << wr_lane;

  // Rotate the beat so its first byte lands on the write lane
  assign rotate = i_wr_offset - wr_lane;
  always_comb begin
    for (int m = 0; m < BEAT_BYTES; m++) begin
      rotated[m] = i_wr_data[int'(LANE_W'(LANE_W'(m)+rotate))*BYTE_W+:BYTE_W];
    end
  end

  // Store bytes, storage needs no reset
  always_ff @(posedge i_clk) begin
    if (i_wr_valid) begin
      for (int r = 0; r < ROWS; r++) begin
        for (int m = 0; m < BEAT_BYTES; m++) begin
          if ((ROW_W'(r) == wr_row && window[m]) ||
              (ROW_W'(r) == wr_row_next && window[BEAT_BYTES+m])) begin
            data_r[r*BEAT_BYTES+m] <= rotated[m];
            err_r[r*BEAT_BYTES+m]  <= i_wr_err;
          end
        end
      end
    end
  end

  // Advance pointers and count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      if (i_wr_valid) begin
        wr_ptr_r <= wr_ptr_r + PTR_W'(i_wr_count);
      end
      if (i_rd_pop) begin
        rd_ptr_r <= rd_ptr_r + PTR_W'(1);
      end
      count_r <= count_r + (i_wr_valid ? COUNT_W'(i_wr_count) : '0) - COUNT_W'(i_rd_pop);
    end
  end

  assign o_rd_valid = count_r != '0;
  assign o_rd_data = data_r[rd_ptr_r];
  assign o_rd_err = err_r[rd_ptr_r];
  assign o_count = count_r;

`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 2 * BEAT_BYTES && (DEPTH & (DEPTH - 1)) == 0)
    else $fatal(1, "bth_dma_bytebuf: DEPTH must be a power of two of at least two beats");
  end

  property p_write_shape;
    @(posedge i_clk) disable iff (!i_rst_n)
    i_wr_valid |-> (i_wr_count != '0) && (32'(i_wr_offset) + 32'(i_wr_count) <= BEAT_BYTES);
  endproperty
  a_write_shape :
  assert property (p_write_shape);

  property p_no_overflow;
    @(posedge i_clk) disable iff (!i_rst_n)
    i_wr_valid |-> 32'(count_r) + 32'(i_wr_count) <= DEPTH + 32'(i_rd_pop);
  endproperty
  a_no_overflow :
  assert property (p_no_overflow);

  property p_no_underflow;
    @(posedge i_clk) disable iff (!i_rst_n) i_rd_pop |-> o_rd_valid;
  endproperty
  a_no_underflow :
  assert property (p_no_underflow);
`endif

endmodule
