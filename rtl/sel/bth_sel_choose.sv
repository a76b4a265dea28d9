// Distances and choice of the next candidate

module bth_sel_choose
  import bth_pkg::*;
  import bth_sel_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  len_t       i_n,
    input  chk_t       i_check,
    input  gd_t        i_accept,
    input  rel_sum_t   i_rel_sum,
    /* verilator lint_off UNUSEDSIGNAL */
    // The changed mask of a score is not needed to rank it
    input  score_vec_t i_score,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       i_fill,
    input  logic       i_rank,
    input  logic       i_pick,
    output logic       o_found,
    output cand_idx_t  o_best,
    output gd_t        o_best_gd,
    output logic       o_fits
);

  localparam int unsigned GROUP_CANDS = 4;
  localparam int unsigned CAND_GROUPS = (CAND_MAX - 1) / GROUP_CANDS;

  // Pass constants
  dist_t base_r;
  dist_t limit_r;
  logic  always_r;

  always_ff @(posedge i_clk) begin
    base_r <= (dist_t'(i_n) << REL_W) - dist_t'(i_n) - dist_t'(i_rel_sum);
    limit_r <= (i_accept == '0) ? dist_t'(REL_MAX) * (dist_t'(i_check) + dist_t'(1)) :
        dist_t'(i_accept);
    always_r <= i_accept == gd_t'(GD_ALWAYS);
  end

  // Distances and acceptance, two register stages behind the scores
  rel_sum_t [CAND_MAX-1:0] sum_r;
  logic     [CAND_MAX-1:0] valid_r;
  dist_t    [CAND_MAX-1:0] dist_r;
  logic     [CAND_MAX-1:0] accepted_r;
  tally_t   [CAND_MAX-1:0] fixes_r;

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < int'(CAND_MAX); c++) begin
      sum_r[c] <= i_score[c].tail_sum + i_score[c].head_sum;
      valid_r[c] <= i_score[c].seen && i_score[c].has_locator && !i_score[c].over &&
          (tally_t'(i_score[c].tail_roots) + tally_t'(i_score[c].head_roots) == tally_t'(i_score[c].degree));
      fixes_r[c] <= tally_t'(i_score[c].tail_roots) + tally_t'(i_score[c].erased) +
          tally_t'(i_score[c].head_roots);
      dist_r[c] <= base_r + (dist_t'(sum_r[c]) << 1);
      accepted_r[c] <= valid_r[c] && (always_r || ((base_r + (dist_t'(sum_r[c]) << 1)) < limit_r));
    end
  end

  // Choose in two compare stages: the lowest distance, the higher m on a tie, and the d-1
  // attempt only when no other candidate is left
  cand_mask_t                   left_r;
  cand_mask_t                   eligible;
  logic       [CAND_GROUPS-1:0] group_found_r;
  cand_idx_t  [CAND_GROUPS-1:0] group_best_r;
  dist_t      [CAND_GROUPS-1:0] group_dist_r;
  logic                         found_r;
  cand_idx_t                    best_r;
  gd_t                          best_gd_r;
  logic                         pick_fits;

  assign eligible  = left_r & accepted_r;
  assign pick_fits = fixes_r[best_r] <= tally_t'(FIX_MAX);

  // Drop every candidate once it is tried
  always_ff @(posedge i_clk) begin
    if (i_fill) begin
      left_r <= '1;
    end else if (i_pick && found_r) begin
      left_r[best_r] <= 1'b0;
    end
  end

  // Best of each group of four, scanned from the top
  logic      [CAND_GROUPS-1:0] group_found;
  cand_idx_t [CAND_GROUPS-1:0] group_best;
  dist_t     [CAND_GROUPS-1:0] group_dist;

  always_comb begin
    for (int g = 0; g < int'(CAND_GROUPS); g++) begin
      group_found[g] = 1'b0;
      group_best[g]  = '0;
      group_dist[g]  = '0;
      for (int i = int'(GROUP_CANDS) - 1; i >= 0; i--) begin
        if (eligible[1+g*int'(GROUP_CANDS)+i] &&
            (!group_found[g] || (dist_r[1+g*int'(GROUP_CANDS)+i] < group_dist[g]))) begin
          group_found[g] = 1'b1;
          group_best[g]  = cand_idx_t'(1 + g * int'(GROUP_CANDS) + i);
          group_dist[g]  = dist_r[1+g*int'(GROUP_CANDS)+i];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    group_found_r <= group_found;
    group_best_r  <= group_best;
    group_dist_r  <= group_dist;
  end

  // Best of the groups, then the d-1 attempt
  logic      rank_found;
  cand_idx_t rank_best;
  dist_t     rank_dist;

  always_comb begin
    rank_found = 1'b0;
    rank_best  = '0;
    rank_dist  = '0;
    for (int g = int'(CAND_GROUPS) - 1; g >= 0; g--) begin
      if (group_found_r[g] && (!rank_found || (group_dist_r[g] < rank_dist))) begin
        rank_found = 1'b1;
        rank_best  = group_best_r[g];
        rank_dist  = group_dist_r[g];
      end
    end
    if (!rank_found && eligible[0]) begin
      rank_found = 1'b1;
      rank_best  = '0;
      rank_dist  = dist_r[0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      found_r <= 1'b0;
    end else if (i_rank) begin
      found_r <= rank_found;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rank) begin
      best_r <= rank_best;
      best_gd_r <= gd_t'(rank_dist);
    end
  end

  assign o_found   = found_r;
  assign o_best    = best_r;
  assign o_best_gd = best_gd_r;
  assign o_fits    = pick_fits;

`ifndef SYNTHESIS
  property p_one_step;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        {i_fill, i_rank, i_pick}
    );
  endproperty
  a_one_step :
  assert property (p_one_step);

  property p_tried_dropped;
    @(posedge i_clk) disable iff (!i_rst_n) (i_pick && found_r) |=> (i_fill || !left_r[$past(
        best_r
    )]);
  endproperty
  a_tried_dropped :
  assert property (p_tried_dropped);
`endif

endmodule
