// Soft engine types

package bth_gmd_pkg;

  import bth_pkg::*;

  // Sizes of one pass
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned STEP_MAX = 2 * CHK_MAX;
  localparam int unsigned STEP_W = $clog2(STEP_MAX + 1);
  localparam int unsigned STEP_IDX_W = $clog2(STEP_MAX);
  localparam int unsigned ATTEMPT_W = CHK_W;
  localparam int unsigned ORDER_W = $clog2(2 * CHK_MAX + 2);
  localparam int unsigned CP_MAX = CHK_MAX / 2 + 1;
  localparam int unsigned CP_W = $clog2(CP_MAX + 1);
  localparam int unsigned CP_IDX_W = $clog2(CP_MAX);
  localparam int unsigned BODY_ROWS = N_MAX / LANES;
  localparam int unsigned ROW_W = $clog2(BODY_ROWS);

  typedef enum logic {
    STEP_SHIFT = 1'b0,
    STEP_FORCE = 1'b1
  } step_kind_e;

  typedef enum logic {
    SET_A = 1'b0,
    SET_B = 1'b1
  } reg_set_e;

  typedef logic [ATTEMPT_W-1:0] attempt_t;
  typedef logic [STEP_W-1:0] step_count_t;
  typedef logic [STEP_IDX_W-1:0] step_idx_t;
  typedef logic [ORDER_W-1:0] order_t;
  typedef logic [CP_W-1:0] cp_count_t;
  typedef logic [CP_IDX_W-1:0] cp_idx_t;
  typedef logic [ROW_W-1:0] body_row_t;
  typedef sym_t [LANES-1:0] lane_vec_t;

  // Step script word
  typedef struct packed {
    step_kind_e        kind;
    reg_set_e          target;
    logic [LANE_W-1:0] point;
    sym_t              location;
    sym_t              a;
    sym_t              b;
  } step_t;

  // Checkpoint of one attempt
  typedef struct packed {
    attempt_t    m;
    step_count_t steps;
    reg_set_e    low;
    order_t      order;
  } checkpoint_t;

  // Pass header toward bth_sel
  typedef struct packed {
    job_hdr_t           hdr;
    ws_slot_t           slot;
    chk_t               held;
    attempt_t           m_max;
    cp_count_t          base_cps;
    sym_t [CHK_MAX-1:0] synd;
    rel_sum_t           rel_sum;
    rel_t [CHK_MAX-1:0] tail_rel;
    pos_t [CHK_MAX-1:0] tail;
  } gmd_hdr_t;

  // Tail row values of the low set at one checkpoint
  typedef struct packed {
    checkpoint_t cp;
    lane_vec_t   lambda;
    lane_vec_t   dlambda;
    lane_vec_t   delta;
    lane_vec_t   ddelta;
  } gmd_tail_cp_t;

  // Body row values of the low set at one checkpoint
  typedef struct packed {
    body_row_t        row;
    checkpoint_t      cp;
    logic [LANES-1:0] roots;
    lane_vec_t        lambda;
    lane_vec_t        dlambda;
    lane_vec_t        k;
  } gmd_body_cp_t;

  // End of a pass
  typedef struct packed {
    logic        aborted;
    step_count_t steps;
    cp_count_t   checkpoints;
  } gmd_end_t;

  // Starting row and tail constants, held for the final replay
  typedef struct packed {
    chk_t             check;
    sym_t [LANES-1:0] tau;
    sym_t [LANES-1:0] sigma;
    sym_t [LANES-1:0] deriv;
    sym_t [CHK_MAX:0] poly;
  } gmd_start_t;

  // Body state bank, one word per context, row and register set
  localparam int unsigned BANK_DEPTH = NUM_CTX * BODY_ROWS * 2;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_DEPTH);

  typedef logic [BANK_ADDR_W-1:0] bank_addr_t;

  // Body row values of one register set
  typedef struct packed {
    lane_vec_t k;
    lane_vec_t dlambda;
    lane_vec_t lambda;
  } body_set_t;

  // Multiply by alpha
  function automatic sym_t gf_times_alpha(sym_t value);
    return {value[SYM_W-2:0], 1'b0} ^ (value[SYM_W-1] ? sym_t'(FIELD_POLY) : sym_t'(0));
  endfunction

  // Multiply with the multiples of the early operand formed first, so that the late
  // operand passes only an AND and an XOR tree
  function automatic sym_t gf_mul_late(sym_t early, sym_t late);
    sym_t multiple;
    sym_t product;
    multiple = early;
    product  = '0;
    for (int i = 0; i < SYM_W; i++) begin
      if (late[i]) begin
        product = product ^ multiple;
      end
      multiple = gf_times_alpha(multiple);
    end
    return product;
  endfunction

  // Multiply by a constant power of alpha
  function automatic sym_t gf_mul_alpha_pow(sym_t value, int unsigned power);
    return bth_gf_pkg::gf_mul(value, bth_gf_pkg::gf_alpha_pow(sym_t'(power % FIELD_ORDER)));
  endfunction

endpackage
