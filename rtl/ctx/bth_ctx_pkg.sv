// Context record types

package bth_ctx_pkg;

  import bth_pkg::*;

  // Record of the last pass that held a context
  typedef struct packed {
    sym_t [CHK_MAX-1:0] synd;
    pos_t [CHK_MAX-1:0] tail;
    rel_t [CHK_MAX-1:0] tail_rel;
    rel_sum_t           rel_sum;
  } record_t;

  localparam int unsigned RECORD_W = $bits(record_t);
  // Sixteen narrow rows a context fit one 256 x 48 macro, half the area of 64 deeper rows
  localparam int unsigned RECORD_ROWS = 16;
  localparam int unsigned RECORD_ROW_W = (RECORD_W + RECORD_ROWS - 1) / RECORD_ROWS;
  localparam int unsigned RECORD_PADDED_W = RECORD_ROW_W * RECORD_ROWS;
  localparam int unsigned RECORD_ROW_IDX_W = $clog2(RECORD_ROWS);
  localparam int unsigned RECORD_DEPTH = NUM_CTX * RECORD_ROWS;
  localparam int unsigned RECORD_ADDR_W = $clog2(RECORD_DEPTH);

  typedef logic [RECORD_ROW_IDX_W-1:0] record_row_idx_t;
  typedef logic [RECORD_ROW_W-1:0] record_row_t;
  typedef logic [RECORD_PADDED_W-1:0] record_padded_t;
  typedef logic [RECORD_ADDR_W-1:0] record_addr_t;

endpackage
