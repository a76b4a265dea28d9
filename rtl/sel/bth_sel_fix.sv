// Values and syndrome check of the chosen candidate

module bth_sel_fix
  import bth_pkg::*;
  import bth_gmd_pkg::*;
  import bth_sel_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_start,
    input  cand_idx_t                 i_cand,
    input  chk_mask_t                 i_changed,
    input  root_count_t               i_head_roots,
    input  chk_t                      i_check,
    input  logic                      i_ext,
    input  len_t                      i_cyclic_n,
    input  sym_t                      i_first_root,
    input  sym_t                      i_location_base,
    input  sym_t        [CHK_MAX-1:0] i_synd,
    input  pos_t        [CHK_MAX-1:0] i_tail,
    /* verilator lint_off UNUSEDSIGNAL */
    // The tail locations are not needed once the checkpoints are scored
    input  gmd_start_t                i_start_row,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                      o_table_rd_enable,
    output table_addr_t               o_table_rd_addr,
    input  table_row_t                i_table_rd_data,
    output logic                      o_queue_rd_enable,
    output queue_addr_t               o_queue_rd_addr,
    input  root_pair_t                i_queue_rd_data,
    output logic                      o_done,
    output logic                      o_pass,
    output logic                      o_idle,
    output fix_count_t                o_count,
    output fix_list_t                 o_list
);

  localparam int unsigned SLICE_LANE_W = $clog2(TABLE_LANES);
  localparam int unsigned VALUE_STAGES = 5;
  localparam int unsigned CHECK_GROUPS = 8;
  localparam int unsigned GROUP_LANES = LANES / CHECK_GROUPS;
  localparam int unsigned GROUP_SHIFT = $clog2(GROUP_LANES);
  localparam pos_t EXT_POS = pos_t'(N_MAX - 1);

  typedef enum logic [1:0] {
    TAIL_IDLE,
    TAIL_READ,
    TAIL_LOAD,
    TAIL_ISSUE
  } tail_state_e;

  typedef enum logic [1:0] {
    HEAD_IDLE,
    HEAD_LOAD,
    HEAD_HORNER,
    HEAD_ISSUE
  } head_state_e;

  typedef logic [TABLE_ROW_W-1:0] table_row_idx_t;
  typedef logic [TABLE_LANES-1:0] slice_mask_t;
  typedef logic [TABLE_ROWS-1:0] table_mask_t;

  // Pass constants
  cand_idx_t             cand_r;
  chk_mask_t             changed_r;
  root_count_t           head_count_r;
  pos_t                  last_pos_r;
  sym_t                  scale_exp_r;
  sym_t                  shift_exp_r;
  logic        [SYM_W:0] scale_sum;

  assign scale_sum = {1'b0, i_first_root} + (SYM_W + 1)'(i_check) - (SYM_W + 1)'(1);

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      cand_r <= i_cand;
      changed_r <= i_changed;
      head_count_r <= i_head_roots;
      last_pos_r <= pos_t'(i_cyclic_n - len_t'(1));
      scale_exp_r <= (scale_sum >= (SYM_W + 1)'(FIELD_ORDER)) ?
          sym_t'(scale_sum - (SYM_W + 1)'(FIELD_ORDER)) : sym_t'(scale_sum);
      shift_exp_r <= sym_t'(i_check) - sym_t'(1);
    end
  end

  // Tail corrections, one table row of eight lanes at a time. Rows with no change are skipped,
  // and the next row is read with the last correction of the row before it.
  tail_state_e                       tail_state_r;
  table_row_idx_t                    tail_slice_r;
  slice_mask_t                       tail_left_r;
  table_row_t                        tail_row_r;
  table_row_t                        sigma_row;
  slice_mask_t                       slice_changed;
  table_mask_t                       rows_changed;
  table_mask_t                       rows_after;
  table_row_idx_t                    read_slice;
  logic                              tail_issue;
  logic                              tail_row_end;
  logic                              tail_read;
  logic                              tail_done;
  logic           [SLICE_LANE_W-1:0] tail_pick;
  logic           [      LANE_W-1:0] tail_lane;

  always_comb begin
    for (int r = 0; r < int'(TABLE_ROWS); r++) begin
      rows_changed[r] = changed_r[r*int'(TABLE_LANES)+:TABLE_LANES] != '0;
      rows_after[r]   = rows_changed[r] && (table_row_idx_t'(r) > tail_slice_r);
    end
  end

  assign slice_changed = changed_r[{tail_slice_r, SLICE_LANE_W'(0)}+:TABLE_LANES];
  assign tail_issue = tail_state_r == TAIL_ISSUE;
  assign tail_row_end = tail_issue && ((tail_left_r & (tail_left_r - slice_mask_t'(1))) == '0);
  assign tail_read = ((tail_state_r == TAIL_READ) && (rows_changed != '0)) ||
      (tail_row_end && (rows_after != '0));
  assign read_slice = table_row_idx_t'(first_set(
      LANES'((tail_state_r == TAIL_READ) ? rows_changed : rows_after)
  ));
  assign tail_pick = SLICE_LANE_W'(first_set(LANES'(tail_left_r)));
  assign tail_lane = {tail_slice_r, tail_pick};
  assign tail_done = tail_state_r == TAIL_IDLE;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_state_r <= TAIL_IDLE;
      tail_slice_r <= '0;
    end else if (i_start) begin
      tail_state_r <= TAIL_READ;
      tail_slice_r <= '0;
    end else begin
      if (tail_read) begin
        tail_slice_r <= read_slice;
      end
      unique case (tail_state_r)
        TAIL_IDLE: ;
        TAIL_READ: tail_state_r <= tail_read ? TAIL_LOAD : TAIL_IDLE;
        TAIL_LOAD: tail_state_r <= TAIL_ISSUE;
        TAIL_ISSUE: begin
          if (tail_row_end) begin
            tail_state_r <= tail_read ? TAIL_LOAD : TAIL_IDLE;
          end
        end
        default:   tail_state_r <= TAIL_IDLE;
      endcase
    end
  end

  // Starting values of the m = 0 attempt
  always_comb begin
    for (int l = 0; l < int'(TABLE_LANES); l++) begin
      sigma_row[l] = '{num: i_start_row.sigma[{tail_slice_r, SLICE_LANE_W'(l)}], den: sym_t'(1)};
    end
  end

  always_ff @(posedge i_clk) begin
    if (tail_state_r == TAIL_LOAD) begin
      tail_row_r  <= (cand_r == '0) ? sigma_row : i_table_rd_data;
      tail_left_r <= slice_changed;
    end else if (tail_issue) begin
      tail_left_r <= tail_left_r & (tail_left_r - slice_mask_t'(1));
    end
  end

  assign o_table_rd_enable = i_rst_n && tail_read && (cand_r != '0);
  assign o_table_rd_addr   = table_addr_t'({cand_r - cand_idx_t'(1), read_slice});

  // Head roots, loaded two a cycle from the queue banks and evaluated in T(x) on parallel lanes
  head_state_e                  head_state_r;
  logic        [  PAIR_IDX_W:0] load_pair_r;
  logic        [  PAIR_IDX_W:0] pair_count_r;
  logic                         load_valid_r;
  logic        [PAIR_IDX_W-1:0] load_lane_r;
  chk_t                         coef_r;
  root_count_t                  issue_index_r;
  pos_t        [ ROOTS_MAX-1:0] head_pos_r;
  sym_t        [ ROOTS_MAX-1:0] head_z_r;
  sym_t        [ ROOTS_MAX-1:0] head_z2_r;
  sym_t        [ ROOTS_MAX-1:0] head_k_r;
  sym_t        [ ROOTS_MAX-1:0] head_dlambda_r;
  sym_t        [ ROOTS_MAX-1:0] head_t_r;
  logic                         load_read;
  logic                         head_ready;
  logic                         head_issue;
  logic                         head_done;
  logic        [ROOT_IDX_W-1:0] issue_lane;

  assign load_read = (head_state_r == HEAD_LOAD) && (load_pair_r != pair_count_r);
  assign head_ready = head_state_r == HEAD_ISSUE;
  assign head_issue = head_ready && !tail_issue;
  assign head_done = head_state_r == HEAD_IDLE;
  assign issue_lane = issue_index_r[ROOT_IDX_W-1:0];

  assign o_queue_rd_enable = i_rst_n && load_read;
  assign o_queue_rd_addr = queue_addr_t'({cand_r - cand_idx_t'(1), load_pair_r[PAIR_IDX_W-1:0]});

  // Start an odd count of Horner steps from zero, so that every step takes two coefficients.
  // The last pair of lanes is written at the same edge that enters the Horner steps.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_state_r <= HEAD_IDLE;
      load_pair_r <= '0;
      load_valid_r <= 1'b0;
      coef_r <= '0;
      issue_index_r <= '0;
    end else if (i_start) begin
      head_state_r <= (i_head_roots == '0) ? HEAD_IDLE : HEAD_LOAD;
      load_pair_r <= '0;
      load_valid_r <= 1'b0;
      coef_r <= i_check[0] ? i_check : i_check - chk_t'(1);
      issue_index_r <= '0;
    end else begin
      load_valid_r <= load_read;
      if (load_read) begin
        load_pair_r <= load_pair_r + (PAIR_IDX_W + 1)'(1);
      end
      unique case (head_state_r)
        HEAD_IDLE: ;
        HEAD_LOAD: begin
          if (!load_read) begin
            head_state_r <= HEAD_HORNER;
          end
        end
        HEAD_HORNER: begin
          coef_r <= coef_r - chk_t'(2);
          if (coef_r == chk_t'(1)) begin
            head_state_r <= HEAD_ISSUE;
          end
        end
        HEAD_ISSUE: begin
          if (head_issue) begin
            issue_index_r <= issue_index_r + root_count_t'(1);
            if (issue_index_r + root_count_t'(1) == head_count_r) begin
              head_state_r <= HEAD_IDLE;
            end
          end
        end
        default:   head_state_r <= HEAD_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      pair_count_r <= (PAIR_IDX_W + 1)'((i_head_roots + root_count_t'(1)) >> 1);
    end
    if (load_read) begin
      load_lane_r <= load_pair_r[PAIR_IDX_W-1:0];
    end
  end

  // Load a pair of lanes with their locations and squares, z = 0 for the extension symbol
  sym_t [QUEUE_BANKS-1:0] load_z;

  always_comb begin
    for (int b = 0; b < int'(QUEUE_BANKS); b++) begin
      load_z[b] = (i_ext && (i_queue_rd_data[b].pos == EXT_POS)) ? '0 :
          bth_gf_pkg::gf_mul(i_queue_rd_data[b].power, i_location_base);
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_valid_r) begin
      for (int b = 0; b < int'(QUEUE_BANKS); b++) begin
        head_pos_r[{load_lane_r, 1'(b)}] <= i_queue_rd_data[b].pos;
        head_z_r[{load_lane_r, 1'(b)}] <= load_z[b];
        head_z2_r[{load_lane_r, 1'(b)}] <= gf_square(load_z[b]);
        head_k_r[{load_lane_r, 1'(b)}] <= i_queue_rd_data[b].k;
        head_dlambda_r[{load_lane_r, 1'(b)}] <= i_queue_rd_data[b].dlambda;
      end
    end
  end

  // Horner steps over the coefficients of T, two a cycle, top first
  sym_t coef_high;
  sym_t coef_low;

  assign coef_high = i_start_row.poly[coef_r];
  assign coef_low  = i_start_row.poly[coef_r-chk_t'(1)];

  always_ff @(posedge i_clk) begin
    if (head_state_r == HEAD_LOAD) begin
      head_t_r <= {ROOTS_MAX{i_check[0] ? sym_t'(0) : i_start_row.poly[i_check]}};
    end else if (head_state_r == HEAD_HORNER) begin
      for (int h = 0; h < int'(ROOTS_MAX); h++) begin
        head_t_r[h] <= bth_gf_pkg::gf_mul(head_t_r[h], head_z2_r[h]) ^
            bth_gf_pkg::gf_mul(coef_high, head_z_r[h]) ^ coef_low;
      end
    end
  end

  // Issue one correction a cycle, a tail one whenever there is one
  fix_item_t item;
  logic      item_valid;

  always_comb begin
    item_valid = tail_issue || head_issue;
    if (tail_issue) begin
      item = '{
          pos: i_tail[tail_lane],
          ext: i_ext && (i_tail[tail_lane] == EXT_POS),
          num: tail_row_r[tail_pick].num,
          first: i_start_row.deriv[tail_lane],
          second: tail_row_r[tail_pick].den
      };
    end else begin
      item = '{
          pos: head_pos_r[issue_lane],
          ext: i_ext && (head_pos_r[issue_lane] == EXT_POS),
          num: head_k_r[issue_lane],
          first: head_t_r[issue_lane],
          second: head_dlambda_r[issue_lane]
      };
    end
  end

  // Value pipeline: e = num lambda / (first second), and e X^b = num X^-(d-2) / (first second)
  logic [VALUE_STAGES-1:0] stage_valid_r;
  fix_item_t item_r;
  pos_t pos_2_r;
  logic ext_2_r;
  sym_t num_2_r;
  sym_t den_2_r;
  pos_t power_2_r;
  pos_t pos_3_r;
  logic ext_3_r;
  sym_t num_3_r;
  sym_t inv_3_r;
  sym_t x_3_r;
  pos_t power_3_r;
  logic [2*SYM_W-1:0] scale_3_r;
  logic [2*SYM_W-1:0] shift_3_r;
  pos_t pos_4_r;
  logic ext_4_r;
  sym_t quot_4_r;
  sym_t x_4_r;
  sym_t scale_4_r;
  sym_t shift_4_r;
  sym_t [CHECK_GROUPS-1:0] ahead_4_r;
  pos_t pos_5_r;
  sym_t quot_5_r;
  sym_t x_5_r;
  sym_t lambda_5_r;
  sym_t [CHECK_GROUPS-1:0] step_5_r;
  logic ext_5_r;
  sym_t den;
  sym_t inv;
  sym_t quot;
  sym_t value;
  sym_t [CHECK_GROUPS-1:0] first_term;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= '0;
    end else begin
      stage_valid_r <= {stage_valid_r[VALUE_STAGES-2:0], item_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    if (item_valid) begin
      item_r <= item;
    end
  end

  bth_gf_mul u_den_mul (
      .i_a      (item_r.first),
      .i_b      (item_r.second),
      .o_product(den)
  );

  always_ff @(posedge i_clk) begin
    pos_2_r   <= item_r.pos;
    ext_2_r   <= item_r.ext;
    num_2_r   <= item_r.num;
    den_2_r   <= den;
    power_2_r <= last_pos_r - item_r.pos;
  end

  bth_gf_inv u_den_inv (
      .i_a      (den_2_r),
      .o_inverse(inv)
  );

  always_ff @(posedge i_clk) begin
    pos_3_r <= pos_2_r;
    ext_3_r <= ext_2_r;
    num_3_r <= num_2_r;
    inv_3_r <= inv;
    x_3_r <= bth_gf_pkg::gf_alpha_pow(power_2_r);
    power_3_r <= power_2_r;
    scale_3_r <= (2 * SYM_W)'(power_2_r) * (2 * SYM_W)'(scale_exp_r);
    shift_3_r <= (2 * SYM_W)'(power_2_r) * (2 * SYM_W)'(shift_exp_r);
  end

  bth_gf_mul u_quot_mul (
      .i_a      (num_3_r),
      .i_b      (inv_3_r),
      .o_product(quot)
  );

  always_ff @(posedge i_clk) begin
    pos_4_r <= pos_3_r;
    ext_4_r <= ext_3_r;
    quot_4_r <= quot;
    x_4_r <= x_3_r;
    scale_4_r <= exp_fold(scale_3_r);
    shift_4_r <= exp_fold(shift_3_r);
  end

  // Exponent of X^(4g) for the first lane of group g, as rotations of the exponent of X
  sym_t [CHECK_GROUPS-1:0] ahead;

  always_comb begin
    for (int g = 0; g < int'(CHECK_GROUPS); g++) begin
      ahead[g] = '0;
      for (int bit_index = 0; bit_index < $clog2(CHECK_GROUPS); bit_index++) begin
        if (g[bit_index]) begin
          ahead[g] =
              bth_gf_pkg::gf_exp_add(ahead[g], exp_rotate(power_3_r, GROUP_SHIFT + bit_index));
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    ahead_4_r <= ahead;
  end

  // Negated exponents: alpha^255 is 1, so the complement of 0 and of 255 both give 1
  always_ff @(posedge i_clk) begin
    pos_5_r <= pos_4_r;
    ext_5_r <= ext_4_r;
    quot_5_r <= quot_4_r;
    x_5_r <= ext_4_r ? sym_t'(1) : x_4_r;
    lambda_5_r <= ext_4_r ? sym_t'(1) : bth_gf_pkg::gf_alpha_pow(~scale_4_r);
    for (int g = 0; g < int'(CHECK_GROUPS); g++) begin
      step_5_r[g] <= ext_4_r ? sym_t'(1) :
          bth_gf_pkg::gf_alpha_pow(bth_gf_pkg::gf_exp_add(~shift_4_r, ahead_4_r[g]));
    end
  end

  bth_gf_mul u_value_mul (
      .i_a      (quot_5_r),
      .i_b      (lambda_5_r),
      .o_product(value)
  );

  for (genvar g = 0; g < int'(CHECK_GROUPS); g++) begin : g_term
    bth_gf_mul u_term_mul (
        .i_a      (quot_5_r),
        .i_b      (step_5_r[g]),
        .o_product(first_term[g])
    );
  end

  // Correction list
  fix_count_t count_r;
  fix_list_t  list_r;
  logic       fix_valid;

  assign fix_valid = stage_valid_r[VALUE_STAGES-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else if (i_start) begin
      count_r <= '0;
    end else if (fix_valid) begin
      count_r <= count_r + fix_count_t'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (fix_valid) begin
      list_r[count_r[FIX_W-2:0]] <= '{pos: pos_5_r, value: value};
    end
  end

  // Check lanes in groups of four, lane j adds e X^(b+j) and passes e X^(b+j+1) on within
  // its group
  logic [GROUP_LANES-1:0] lane_valid_r;
  sym_t [      LANES-1:0] lane_term_r;
  sym_t [GROUP_LANES-1:0] lane_x_r;
  logic [GROUP_LANES-1:0] lane_ext_r;
  sym_t [    CHK_MAX-1:0] synd_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane_valid_r <= '0;
    end else begin
      lane_valid_r <= {lane_valid_r[GROUP_LANES-2:0], fix_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    lane_x_r[0]   <= x_5_r;
    lane_ext_r[0] <= ext_5_r;
    for (int i = 1; i < int'(GROUP_LANES); i++) begin
      lane_x_r[i]   <= lane_x_r[i-1];
      lane_ext_r[i] <= lane_ext_r[i-1];
    end
    for (int j = 0; j < int'(LANES); j++) begin
      if (j % int'(GROUP_LANES) == 0) begin
        lane_term_r[j] <= first_term[j/int'(GROUP_LANES)];
      end else begin
        lane_term_r[j] <= bth_gf_pkg::gf_mul(lane_term_r[j-1], lane_x_r[j%int'(GROUP_LANES)-1]);
      end
    end
  end

  // The extension symbol adds to the last syndrome only
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      synd_r <= i_synd;
    end else begin
      for (int j = 0; j < int'(CHK_MAX); j++) begin
        if (lane_valid_r[j%int'(GROUP_LANES)] && (chk_t'(j) < i_check) &&
            (!lane_ext_r[j%int'(GROUP_LANES)] || (chk_t'(j) == i_check - chk_t'(1)))) begin
          synd_r[j] <= synd_r[j] ^ lane_term_r[j];
        end
      end
    end
  end

  // Finish when every correction has left the last lane
  logic busy_r;
  logic drained;
  logic synd_zero;

  assign drained = tail_done && head_done && (stage_valid_r == '0) && !item_valid &&
      (lane_valid_r == '0);

  always_comb begin
    synd_zero = 1'b1;
    for (int j = 0; j < int'(CHK_MAX); j++) begin
      if ((chk_t'(j) < i_check) && (synd_r[j] != '0)) begin
        synd_zero = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      o_done <= 1'b0;
    end else begin
      o_done <= busy_r && !i_start && drained;
      if (i_start) begin
        busy_r <= 1'b1;
      end else if (drained) begin
        busy_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (busy_r && drained) begin
      o_pass <= synd_zero;
    end
  end

  assign o_idle = !busy_r && tail_done && head_done && (stage_valid_r == '0) && (lane_valid_r == '0);
  assign o_count = count_r;
  assign o_list = list_r;

`ifndef SYNTHESIS
  property p_start_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_start |-> (!busy_r && tail_done && head_done);
  endproperty
  a_start_idle :
  assert property (p_start_idle);

  property p_one_item;
    @(posedge i_clk) disable iff (!i_rst_n) !(tail_issue && head_issue);
  endproperty
  a_one_item :
  assert property (p_one_item);

  property p_horner_odd;
    @(posedge i_clk) disable iff (!i_rst_n) (head_state_r == HEAD_HORNER) |-> coef_r[0];
  endproperty
  a_horner_odd :
  assert property (p_horner_odd);

  property p_pairs_bounded;
    @(posedge i_clk) disable iff (!i_rst_n)
    load_read |-> (load_pair_r < (PAIR_IDX_W + 1)'(PAIRS_MAX));
  endproperty
  a_pairs_bounded :
  assert property (p_pairs_bounded);

  property p_list_bounded;
    @(posedge i_clk) disable iff (!i_rst_n) fix_valid |-> (count_r < fix_count_t'(FIX_MAX));
  endproperty
  a_list_bounded :
  assert property (p_list_bounded);

  property p_heads_bounded;
    @(posedge i_clk) disable iff (!i_rst_n) i_start |-> (i_head_roots <= root_count_t'(ROOTS_MAX));
  endproperty
  a_heads_bounded :
  assert property (p_heads_bounded);

  property p_tail_pick_set;
    @(posedge i_clk) disable iff (!i_rst_n) tail_issue |-> (tail_left_r != '0);
  endproperty
  a_tail_pick_set :
  assert property (p_tail_pick_set);
`endif

endmodule
