// Hard-path decoder types

package bth_hdd_pkg;

  import bth_pkg::*;

  // Chien lanes and sizes
  localparam int unsigned CHIEN_LANES = 4;
  localparam int unsigned LOC_TERMS = CHK_MAX + 1;
  localparam int unsigned FIX_MAX = CHK_MAX;
  localparam int unsigned FIX_CNT_W = $clog2(FIX_MAX + 1);
  localparam int unsigned ROW_SYM_W = $clog2(WS_ROW_SYMS);

  // Verdicts of RESUME passes between bth_hdd and bth_sel, more than the soft engine can hold
  localparam int unsigned VERDICT_DEPTH = 8;
  localparam int unsigned VERDICT_COUNT_W = $clog2(VERDICT_DEPTH + 1);

  typedef sym_t [LOC_TERMS-1:0] loc_poly_t;
  typedef sym_t [CHK_MAX-1:0] eval_poly_t;
  typedef logic [FIX_CNT_W-1:0] fix_cnt_t;

  // Word identity and code fields carried down the pipeline
  typedef struct packed {
    tag_t     tag;
    logic     resume;
    ws_slot_t slot;
    len_t     n;
    logic     ext;
    chk_t     check;
    sym_t     first_root;
  } hdd_word_t;

  // Row reads of one word, issued ahead of its decision
  typedef struct packed {
    ws_slot_t slot;
    len_t     k;
  } read_job_t;

  // Stage 1 to stage 2: locator, evaluator and erasure locator
  typedef struct packed {
    hdd_word_t  word;
    logic       soft_always;
    logic       soft_on_fail;
    logic       decode;
    result_e    result;
    len_t       erasures;
    logic       ext_err;
    chk_t       length;
    chk_t       degree;
    loc_poly_t  lambda;
    eval_poly_t omega;
    loc_poly_t  gamma;
  } loc_job_t;

  // Stage 2 to stage 3: outcome and corrections of data positions
  typedef struct packed {
    tag_t               tag;
    logic               resume;
    ws_slot_t           slot;
    len_t               k;
    logic               fetched;
    logic               has_data;
    logic               to_soft;
    result_e            result;
    logic [7:0]         errors;
    logic [7:0]         erasures;
    fix_cnt_t           fix_count;
    pos_t [FIX_MAX-1:0] fix_pos;
    sym_t [FIX_MAX-1:0] fix_val;
  } fix_job_t;

  // Exponent of a 16-bit product reduced modulo 255 by folding
  function automatic sym_t exp_fold(logic [2*SYM_W-1:0] value);
    logic [SYM_W:0] sum;
    sum = {1'b0, value[2*SYM_W-1:SYM_W]} + {1'b0, value[SYM_W-1:0]};
    sum = {1'b0, sum[SYM_W-1:0]} + (SYM_W + 1)'(sum[SYM_W]);
    return (sum[SYM_W-1:0] == sym_t'(FIELD_ORDER)) ? '0 : sum[SYM_W-1:0];
  endfunction

  // Alpha to a negative power, for constant multipliers
  function automatic sym_t alpha_neg_pow(int unsigned power);
    int unsigned reduced;
    reduced = power % FIELD_ORDER;
    return bth_gf_pkg::gf_alpha_pow(SYM_W'((FIELD_ORDER - reduced) % FIELD_ORDER));
  endfunction

endpackage
