// Candidate scoring as the checkpoints pass

module bth_sel_score
  import bth_pkg::*;
  import bth_gmd_pkg::*;
  import bth_sel_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_clear,
    input  logic                           i_active,
    input  chk_t                           i_check,
    input  attempt_t                       i_m_max,
    input  cp_count_t                      i_base_cps,
    input  body_row_t                      i_last_row,
    input  ws_row_t                        i_last_ws_row,
    input  rel_t         [    CHK_MAX-1:0] i_tail_rel,
    input  logic                           i_tail_valid,
    output logic                           o_tail_ready,
    input  gmd_tail_cp_t                   i_tail,
    input  logic                           i_body_valid,
    output logic                           o_body_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // Roots come as a mask, so the locator values of the body are not read
    input  gmd_body_cp_t                   i_body,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                           i_load_pending,
    input  logic                           i_load_valid,
    input  cand_idx_t                      i_load_cand,
    input  head_part_t                     i_load_head,
    input  logic                           i_row_valid,
    output logic                           o_row_pop,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the reliabilities of a row are scored
    input  ws_row_data_t                   i_row,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                           o_table_wr_enable,
    output table_addr_t                    o_table_wr_addr,
    output table_row_t                     o_table_wr_data,
    output logic         [QUEUE_BANKS-1:0] o_queue_wr_enable,
    output queue_addr_t  [QUEUE_BANKS-1:0] o_queue_wr_addr,
    output root_pair_t                     o_queue_wr_data,
    output score_vec_t                     o_score,
    output logic                           o_idle
);

  localparam int unsigned SLICE_SUM_W = REL_W + $clog2(TABLE_LANES);
  localparam int unsigned SLICE_CNT_W = $clog2(TABLE_LANES + 1);
  localparam int unsigned FILL_W = WS_ROW_W + 1;
  localparam int unsigned SLICE_LANE_W = $clog2(TABLE_LANES);

  typedef logic [TABLE_ROW_W-1:0] table_row_idx_t;
  typedef logic [TABLE_LANES-1:0] slice_mask_t;
  typedef logic [SLICE_SUM_W-1:0] slice_sum_t;
  typedef logic [SLICE_CNT_W-1:0] slice_count_t;
  typedef logic [FILL_W-1:0] fill_t;

  function automatic slice_count_t popcount(slice_mask_t mask);
    slice_count_t count;
    count = '0;
    for (int l = 0; l < int'(TABLE_LANES); l++) begin
      count = count + slice_count_t'(mask[l]);
    end
    return count;
  endfunction

  score_vec_t     score_r;

  // Tail checkpoint, read from the held beat one slice of eight lanes a cycle
  table_row_idx_t tail_slice_r;
  logic           tail_work;
  logic           tail_last;
  logic           take_tail;
  cand_idx_t      tail_cand;
  slice_mask_t    slice_root;
  slice_mask_t    slice_changed;
  slice_sum_t     slice_sum;
  table_row_t     slice_row;

  assign tail_work = i_active && i_tail_valid;
  assign tail_last = tail_slice_r == table_row_idx_t'(TABLE_ROWS - 1);
  assign o_tail_ready = i_rst_n && i_active && tail_last;
  assign take_tail = i_tail_valid && o_tail_ready;
  assign tail_cand = cand_idx_t'(i_tail.cp.m >> 1);

  // Hold the body off until the last tail checkpoint is in, because bth_gmd starts its body
  // rows while that beat can still be waiting here
  logic tail_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      tail_done_r <= 1'b0;
    end else if (take_tail && (i_tail.cp.m == i_m_max)) begin
      tail_done_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_slice_r <= '0;
    end else if (tail_work) begin
      tail_slice_r <= tail_slice_r + table_row_idx_t'(1);
    end else begin
      tail_slice_r <= '0;
    end
  end

  // Classify the slice: tail roots below m, changed erasures from m up
  always_comb begin
    slice_sum = '0;
    for (int l = 0; l < int'(TABLE_LANES); l++) begin
      logic [LANE_W-1:0] lane;
      logic kept;
      lane = {tail_slice_r, SLICE_LANE_W'(l)};
      kept = CHK_W'(lane) < CHK_W'(i_tail.cp.m);
      slice_root[l] = kept && (i_tail.lambda[lane] == '0);
      slice_changed[l] = !kept && (CHK_W'(lane) < i_check) && (i_tail.delta[lane] != '0);
      slice_row[l] = kept ?
      '{num: i_tail.ddelta[lane], den: i_tail.dlambda[lane]}
      :
      '{num: i_tail.delta[lane], den: i_tail.lambda[lane]};
      if (slice_root[l] || slice_changed[l]) begin
        slice_sum = slice_sum + slice_sum_t'(i_tail_rel[lane]);
      end
    end
  end

  // The m = 0 attempt keeps its starting values, sigma over 1, so it needs no table rows
  assign o_table_wr_enable = i_rst_n && tail_work && (tail_cand != '0);
  assign o_table_wr_addr   = table_addr_t'({tail_cand - cand_idx_t'(1), tail_slice_r});
  assign o_table_wr_data   = slice_row;

  // Register the slice tallies, added to the score the next cycle
  logic           tally_valid_r;
  cand_idx_t      tally_cand_r;
  table_row_idx_t tally_slice_r;
  slice_mask_t    tally_root_r;
  slice_mask_t    tally_changed_r;
  slice_sum_t     tally_sum_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tally_valid_r <= 1'b0;
    end else begin
      tally_valid_r <= tail_work;
    end
  end

  always_ff @(posedge i_clk) begin
    if (tail_work) begin
      tally_cand_r <= tail_cand;
      tally_slice_r <= tail_slice_r;
      tally_root_r <= slice_root;
      tally_changed_r <= slice_changed;
      tally_sum_r <= slice_sum;
    end
  end

  // Reliability rows of the body, two body rows deep
  rel_t      [1:0][LANES-1:0] body_rel_r;
  fill_t                      fill_r;
  body_row_t                  cur_row_r;
  logic                       fill_room;

  assign fill_room = (fill_r >> 2) <= (fill_t'(cur_row_r) + fill_t'(1));
  assign o_row_pop = i_active && fill_room;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_r <= '0;
    end else if (i_clear) begin
      fill_r <= '0;
    end else if (i_row_valid && o_row_pop) begin
      fill_r <= fill_r + fill_t'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_row_valid && o_row_pop) begin
      for (int s = 0; s < int'(WS_ROW_SYMS); s++) begin
        body_rel_r[fill_r[2]][{fill_r[1:0], SLICE_LANE_W'(s)}] <= i_row.rel[s];
      end
    end
  end

  // Body beat, two head roots a cycle
  logic                                    body_busy_r;
  cand_idx_t                               body_cand_r;
  logic      [      LANES-1:0]             left_r;
  lane_vec_t                               k_r;
  lane_vec_t                               body_dlambda_r;
  logic      [      LANES-1:0]             left_after_first;
  logic      [      LANES-1:0]             left_after_pair;
  logic                                    last_pick;
  logic                                    take_body;
  logic                                    rel_ready;
  body_row_t                               next_row;
  logic                                    rel_done;
  logic                                    pick;
  logic      [QUEUE_BANKS-1:0]             pick_valid;
  logic      [QUEUE_BANKS-1:0][LANE_W-1:0] pick_lane;

  // Wait for the next row as well, so that ready never depends on the beat
  assign next_row = (cur_row_r == i_last_row) ? cur_row_r : cur_row_r + body_row_t'(1);
  assign rel_done = fill_r > fill_t'(i_last_ws_row);
  assign rel_ready = rel_done || (fill_r > fill_t'({next_row, 2'b11}));
  assign left_after_first = left_r & (left_r - LANES'(1));
  assign left_after_pair = left_after_first & (left_after_first - LANES'(1));
  assign last_pick = left_after_pair == '0;
  assign o_body_ready = i_rst_n && i_active && tail_done_r && !i_load_pending &&
      (!body_busy_r || last_pick) && rel_ready;
  assign take_body = i_body_valid && o_body_ready;
  assign pick = body_busy_r && (left_r != '0);
  assign pick_valid = {left_after_first != '0, 1'b1} & {QUEUE_BANKS{pick}};
  assign pick_lane[0] = first_set(left_r);
  assign pick_lane[1] = first_set(left_after_first);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      body_busy_r <= 1'b0;
      cur_row_r   <= '0;
    end else if (i_clear) begin
      body_busy_r <= 1'b0;
      cur_row_r   <= '0;
    end else if (take_body) begin
      body_busy_r <= 1'b1;
      cur_row_r   <= i_body.row;
    end else if (last_pick) begin
      body_busy_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_body) begin
      body_cand_r <= cand_idx_t'(i_body.cp.m >> 1);
      left_r <= i_body.roots;
      k_r <= i_body.k;
      body_dlambda_r <= i_body.dlambda;
    end else if (pick) begin
      left_r <= left_after_pair;
    end
  end

  // Queue the roots, with alpha to their positions
  logic       [QUEUE_BANKS-1:0] root_valid_r;
  cand_idx_t                    root_cand_r;
  root_pair_t                   root_r;
  rel_t       [QUEUE_BANKS-1:0] root_rel_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      root_valid_r <= '0;
    end else begin
      root_valid_r <= pick_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pick) begin
      root_cand_r <= body_cand_r;
      for (int e = 0; e < int'(QUEUE_BANKS); e++) begin
        root_r[e].pos <= pos_t'({cur_row_r, pick_lane[e]});
        root_r[e].power <= bth_gf_pkg::gf_alpha_pow(pos_t'({cur_row_r, pick_lane[e]}));
        root_r[e].k <= k_r[pick_lane[e]];
        root_r[e].dlambda <= body_dlambda_r[pick_lane[e]];
        root_rel_r[e] <= body_rel_r[cur_row_r[0]][pick_lane[e]];
      end
    end
  end

  // The two roots of a cycle take consecutive queue places, so they fall in different banks
  root_count_t                   root_count;
  logic        [QUEUE_BANKS-1:0] root_room;
  logic        [QUEUE_BANKS-1:0] root_store;
  root_count_t                   roots_stored;
  rel_sum_t                      roots_rel;
  logic                          bank_swap;

  assign root_count = score_r[root_cand_r].head_roots;
  assign root_room[0] = (root_cand_r != '0) && (root_count < root_count_t'(ROOTS_MAX));
  assign root_room[1] = (root_cand_r != '0) && (root_count < root_count_t'(ROOTS_MAX - 1));
  assign root_store = root_valid_r & root_room;
  assign roots_stored = root_count_t'(root_store[0]) + root_count_t'(root_store[1]);
  assign roots_rel = (root_valid_r[0] ? rel_sum_t'(root_rel_r[0]) : '0) +
      (root_valid_r[1] ? rel_sum_t'(root_rel_r[1]) : '0);
  assign bank_swap = root_count[0];

  always_comb begin
    for (int b = 0; b < int'(QUEUE_BANKS); b++) begin
      logic                  entry;
      logic [PAIR_IDX_W-1:0] pair;
      entry = 1'(b) ^ bank_swap;
      pair = root_count[ROOT_IDX_W-1:1] + PAIR_IDX_W'(entry && bank_swap);
      o_queue_wr_enable[b] = i_rst_n && root_store[entry];
      o_queue_wr_addr[b] = queue_addr_t'({root_cand_r - cand_idx_t'(1), pair});
      o_queue_wr_data[b] = '{
          pos: root_r[entry].pos,
          power: root_r[entry].power,
          k: root_r[entry].k,
          dlambda: root_r[entry].dlambda
      };
    end
  end

  // Scores
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      score_r <= '0;
    end else if (i_clear) begin
      score_r <= '0;
    end else begin
      if (take_tail) begin
        score_r[tail_cand].seen <= 1'b1;
        score_r[tail_cand].has_locator <= !i_tail.cp.order[0];
        score_r[tail_cand].degree <= degree_t'(i_tail.cp.order >> 1);
      end
      if (tally_valid_r) begin
        score_r[tally_cand_r].tail_roots <= score_r[tally_cand_r].tail_roots +
            fix_count_t'(popcount(
            tally_root_r
        ));
        score_r[tally_cand_r].erased <= score_r[tally_cand_r].erased + fix_count_t'(popcount(
            tally_changed_r
        ));
        score_r[tally_cand_r].changed[{
          tally_slice_r, SLICE_LANE_W'(0)
        }+:TABLE_LANES] <= tally_root_r | tally_changed_r;
        score_r[tally_cand_r].tail_sum <= score_r[tally_cand_r].tail_sum + rel_sum_t'(tally_sum_r);
      end
      if (i_load_valid) begin
        score_r[i_load_cand].over <= i_load_head.over;
        score_r[i_load_cand].head_roots <= i_load_head.head_roots;
        score_r[i_load_cand].head_sum <= i_load_head.head_sum;
      end
      if (root_valid_r[0]) begin
        score_r[root_cand_r].head_roots <= root_count + roots_stored;
        if (root_valid_r != root_store) begin
          score_r[root_cand_r].over <= 1'b1;
        end
        score_r[root_cand_r].head_sum <= score_r[root_cand_r].head_sum + roots_rel;
      end
    end
  end

  assign o_score = score_r;
  assign o_idle  = (tail_slice_r == '0) && !tally_valid_r && !body_busy_r && (root_valid_r == '0) &&
      !i_load_pending;

`ifndef SYNTHESIS
  // Expected order of the beats within a pass
  attempt_t expect_m_r;
  logic body_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      expect_m_r  <= '0;
      body_seen_r <= 1'b0;
    end else begin
      if (take_tail) begin
        expect_m_r <= i_tail.cp.m + attempt_t'(2);
      end
      if (take_body) begin
        body_seen_r <= 1'b1;
      end
    end
  end

  property p_tail_order;
    @(posedge i_clk) disable iff (!i_rst_n) take_tail |-> (i_tail.cp.m == expect_m_r) && !body_seen_r;
  endproperty
  a_tail_order :
  assert property (p_tail_order);

  property p_tail_in_range;
    @(posedge i_clk) disable iff (!i_rst_n) take_tail |-> (i_tail.cp.m <= attempt_t'(i_check));
  endproperty
  a_tail_in_range :
  assert property (p_tail_in_range);

  property p_tail_m_even;
    @(posedge i_clk) disable iff (!i_rst_n) take_tail |-> !i_tail.cp.m[0];
  endproperty
  a_tail_m_even :
  assert property (p_tail_m_even);

  property p_body_after_tail;
    @(posedge i_clk) disable iff (!i_rst_n) take_body |-> score_r[cand_idx_t'(i_body.cp.m>>1)].seen;
  endproperty
  a_body_after_tail :
  assert property (p_body_after_tail);

  property p_body_new_only;
    @(posedge i_clk) disable iff (!i_rst_n) take_body |-> (cp_count_t'(i_body.cp.m >> 1) >= i_base_cps);
  endproperty
  a_body_new_only :
  assert property (p_body_new_only);

  property p_load_old_only;
    @(posedge i_clk) disable iff (!i_rst_n)
    i_load_valid |-> (i_load_cand != '0) && (cp_count_t'(i_load_cand) < i_base_cps) &&
        (root_valid_r == '0);
  endproperty
  a_load_old_only :
  assert property (p_load_old_only);

  property p_rel_present;
    @(posedge i_clk) disable iff (!i_rst_n) take_body |-> rel_done || (fill_r > fill_t'({i_body.row, 2'b11}));
  endproperty
  a_rel_present :
  assert property (p_rel_present);

  property p_rows_in_order;
    @(posedge i_clk) disable iff (!i_rst_n) take_body |-> (i_body.row >= cur_row_r);
  endproperty
  a_rows_in_order :
  assert property (p_rows_in_order);

  property p_no_clear_busy;
    @(posedge i_clk) disable iff (!i_rst_n) i_clear |-> o_idle;
  endproperty
  a_no_clear_busy :
  assert property (p_no_clear_busy);

  property p_roots_bounded;
    @(posedge i_clk) disable iff (!i_rst_n)
    (o_queue_wr_enable != '0) |-> (root_count + roots_stored <= root_count_t'(ROOTS_MAX));
  endproperty
  a_roots_bounded :
  assert property (p_roots_bounded);

  property p_second_with_first;
    @(posedge i_clk) disable iff (!i_rst_n) root_valid_r[1] |-> root_valid_r[0];
  endproperty
  a_second_with_first :
  assert property (p_second_with_first);
`endif

endmodule
