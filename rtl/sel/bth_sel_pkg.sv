// Selection types

package bth_sel_pkg;

  import bth_pkg::*;
  import bth_gmd_pkg::*;

  // Candidates and their stores
  localparam int unsigned CAND_MAX = CP_MAX;
  localparam int unsigned CAND_W = $clog2(CAND_MAX);
  localparam int unsigned DEGREE_W = ORDER_W - 1;
  localparam int unsigned ROOTS_MAX = CHK_MAX / 2;
  localparam int unsigned ROOT_IDX_W = $clog2(ROOTS_MAX);
  localparam int unsigned ROOT_CNT_W = ROOT_IDX_W + 1;
  localparam int unsigned TABLE_ROWS = 4;
  localparam int unsigned TABLE_ROW_W = $clog2(TABLE_ROWS);
  localparam int unsigned TABLE_LANES = LANES / TABLE_ROWS;
  localparam int unsigned TABLE_DEPTH = (CAND_MAX - 1) * TABLE_ROWS;
  localparam int unsigned TABLE_ADDR_W = $clog2(TABLE_DEPTH);
  localparam int unsigned QUEUE_BANKS = 2;
  localparam int unsigned PAIRS_MAX = ROOTS_MAX / QUEUE_BANKS;
  localparam int unsigned PAIR_IDX_W = $clog2(PAIRS_MAX);
  localparam int unsigned QUEUE_DEPTH = (CAND_MAX - 1) * PAIRS_MAX;
  localparam int unsigned QUEUE_ADDR_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned REGIONS = NUM_CTX + 1;
  localparam int unsigned REGION_W = $clog2(REGIONS);
  localparam int unsigned SHARED_REGION = NUM_CTX;
  localparam int unsigned QUEUE_RAM_DEPTH = REGIONS * QUEUE_DEPTH;
  localparam int unsigned QUEUE_RAM_ADDR_W = $clog2(QUEUE_RAM_DEPTH);
  localparam int unsigned OLD_CAND_W = $clog2(CAND_MAX - 1);
  localparam int unsigned SUMMARY_WAYS = 4;
  localparam int unsigned SUMMARY_WAY_W = $clog2(SUMMARY_WAYS);
  localparam int unsigned SUMMARY_WORD_W = OLD_CAND_W - SUMMARY_WAY_W;
  localparam int unsigned SUMMARY_DEPTH = NUM_CTX * (CAND_MAX - 1) / SUMMARY_WAYS;
  localparam int unsigned SUMMARY_ADDR_W = $clog2(SUMMARY_DEPTH);
  localparam int unsigned FIX_MAX = CHK_MAX;
  localparam int unsigned FIX_W = $clog2(FIX_MAX + 1);
  localparam int unsigned TALLY_W = FIX_W + 1;
  localparam int unsigned DIST_W = GD_W + 1;

  typedef logic [CAND_W-1:0] cand_idx_t;
  typedef logic [CAND_MAX-1:0] cand_mask_t;
  typedef logic [DEGREE_W-1:0] degree_t;
  typedef logic [ROOT_CNT_W-1:0] root_count_t;
  typedef logic [FIX_W-1:0] fix_count_t;
  typedef logic [TALLY_W-1:0] tally_t;
  typedef logic [DIST_W-1:0] dist_t;
  typedef logic [TABLE_ADDR_W-1:0] table_addr_t;
  typedef logic [QUEUE_ADDR_W-1:0] queue_addr_t;
  typedef logic [REGION_W-1:0] region_t;
  typedef logic [QUEUE_RAM_ADDR_W-1:0] queue_ram_addr_t;
  typedef logic [SUMMARY_ADDR_W-1:0] summary_addr_t;

  // Candidate table lane, the numerator and denominator of its value
  typedef struct packed {
    sym_t num;
    sym_t den;
  } lane_pair_t;

  typedef lane_pair_t [TABLE_LANES-1:0] table_row_t;

  // Head-root queue entry, with alpha to the position for the location
  typedef struct packed {
    pos_t pos;
    sym_t power;
    sym_t k;
    sym_t dlambda;
  } root_t;

  typedef root_t [QUEUE_BANKS-1:0] root_pair_t;

  // Score of one candidate
  typedef struct packed {
    logic        seen;
    logic        has_locator;
    logic        over;
    degree_t     degree;
    fix_count_t  tail_roots;
    fix_count_t  erased;
    root_count_t head_roots;
    chk_mask_t   changed;
    rel_sum_t    tail_sum;
    rel_sum_t    head_sum;
  } score_t;

  typedef score_t [CAND_MAX-1:0] score_vec_t;

  // Head part of a score, kept per context for a later RESUME
  typedef struct packed {
    logic        over;
    root_count_t head_roots;
    rel_sum_t    head_sum;
  } head_part_t;

  typedef head_part_t [SUMMARY_WAYS-1:0] summary_word_t;

  // Correction on its way to a value
  typedef struct packed {
    pos_t pos;
    logic ext;
    sym_t num;
    sym_t first;
    sym_t second;
  } fix_item_t;

  // Corrected position and the value added to it
  typedef struct packed {
    pos_t pos;
    sym_t value;
  } fix_t;

  typedef fix_t [FIX_MAX-1:0] fix_list_t;

  // Exponent modulo 255 of a product of two exponents, by end-around-carry folds
  function automatic sym_t exp_fold(logic [2*SYM_W-1:0] product);
    logic [SYM_W:0] sum;
    sum = {1'b0, product[2*SYM_W-1:SYM_W]} + {1'b0, product[SYM_W-1:0]};
    return sum[SYM_W-1:0] + sym_t'(sum[SYM_W]);
  endfunction

  // Exponent times 2^shift modulo 255, a rotation because 2^8 is 1 modulo 255
  function automatic sym_t exp_rotate(sym_t exponent, int unsigned shift);
    int unsigned places;
    places = shift % SYM_W;
    return (exponent << places) | (exponent >> (SYM_W - places));
  endfunction

  // Square in GF(2^8): spread the bits to even powers, then reduce
  function automatic sym_t gf_square(sym_t a);
    logic [2*SYM_W-2:0] spread;
    spread = '0;
    for (int i = 0; i < int'(SYM_W); i++) begin
      spread[2*i] = a[i];
    end
    for (int i = 2 * SYM_W - 2; i >= int'(SYM_W); i--) begin
      if (spread[i]) begin
        spread = spread ^ ((2 * SYM_W - 1)'(FIELD_POLY) << (i - SYM_W));
      end
    end
    return spread[SYM_W-1:0];
  endfunction

  // Index of the lowest set bit of a lane mask, 0 when none is set
  function automatic logic [LANE_W-1:0] first_set(logic [LANES-1:0] mask);
    logic [LANE_W-1:0] index;
    index = '0;
    for (int i = LANES - 1; i >= 0; i--) begin
      if (mask[i]) begin
        index = LANE_W'(i);
      end
    end
    return index;
  endfunction

endpackage
