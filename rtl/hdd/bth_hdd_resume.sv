// Erasures of a resumed word

module bth_hdd_resume
  import bth_pkg::*;
  import bth_hdd_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_req_valid,
    output logic         o_req_ready,
    input  resume_hard_t i_req,
    output logic         o_rd_valid,
    input  logic         i_rd_ready,
    output ws_rd_req_t   o_rd,
    input  logic         i_rd_rsp_valid,
    input  ws_row_data_t i_rd_rsp_data,
    output logic         o_rec_valid,
    input  logic         i_rec_ready,
    output synd_rec_t    o_rec,
    output logic         o_busy
);

  import bth_gf_pkg::gf_mul;
  import bth_gf_pkg::gf_alpha_pow;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_SCAN,
    ST_DONE
  } state_e;

  localparam int unsigned ROW_COUNT_W = WS_ROW_W + 1;
  localparam int unsigned ROW_ERASED_W = $clog2(WS_ROW_SYMS + 1);

  typedef logic [ROW_COUNT_W-1:0] row_count_t;
  localparam int unsigned GROUP_W = 16;
  localparam int unsigned GROUPS = N_MAX / GROUP_W;
  localparam int unsigned GROUP_IDX_W = $clog2(GROUPS);
  localparam int unsigned BIT_IDX_W = $clog2(GROUP_W);

  typedef logic [N_MAX-1:0] pos_map_t;
  typedef logic [GROUP_IDX_W-1:0] group_idx_t;
  typedef logic [BIT_IDX_W-1:0] bit_idx_t;

  // Index of the lowest set position, 0 when none is set. The search runs over sixteen groups
  // and then inside the chosen group, because one chain over 256 positions misses the clock.
  function automatic pos_t first_set(pos_map_t map);
    logic [GROUPS-1:0] group_any;
    logic [GROUP_W-1:0] group_bits;
    group_idx_t group;
    bit_idx_t bit_index;
    for (int g = 0; g < int'(GROUPS); g++) begin
      group_any[g] = |map[g*GROUP_W+:GROUP_W];
    end
    group = '0;
    for (int g = int'(GROUPS) - 1; g >= 0; g--) begin
      if (group_any[g]) begin
        group = group_idx_t'(g);
      end
    end
    group_bits = map[32'(group)*GROUP_W+:GROUP_W];
    bit_index  = '0;
    for (int b = int'(GROUP_W) - 1; b >= 0; b--) begin
      if (group_bits[b]) begin
        bit_index = bit_idx_t'(b);
      end
    end
    return {group, bit_index};
  endfunction

  state_e                     state_r;
  job_hdr_t                   hdr_r;
  ws_slot_t                   slot_r;
  chk_mask_t                  held_r;
  sym_t         [CHK_MAX-1:0] synd_r;
  logic                       zero;
  len_t                       data_count_r;
  len_t                       cyclic_len_r;

  // Row reads
  logic                       reader_ready;
  logic                       reader_idle;
  logic                       row_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the reliabilities find the erasures
  ws_row_data_t               row;
  /* verilator lint_on UNUSEDSIGNAL */
  ws_row_t                    rsp_row_r;
  row_count_t                 rows_left_r;

  // Erased positions found so far, and the factors taken from them
  pos_map_t                   erased_r;
  pos_map_t                   erased_nxt;
  len_t                       count_r;
  logic                       ext_erased_r;
  chk_t                       factors_r;
  logic                       pick;
  pos_t                       pick_pos;
  logic                       pick_valid_r;
  pos_t                       pick_pos_r;
  logic                       factor_valid_r;
  sym_t                       factor_r;
  sym_t         [  CHK_MAX:1] loc_r;

  logic                       accept;
  logic                       scan_done;

  assign o_req_ready = i_rst_n && (state_r == ST_IDLE) && reader_ready;
  assign accept = i_req_valid && o_req_ready;

  // Latch the request, with the lanes past d-1 cleared
  always_ff @(posedge i_clk) begin
    if (accept) begin
      hdr_r <= i_req.hdr;
      slot_r <= i_req.slot;
      held_r <= i_req.held;
      data_count_r <= data_len(i_req.hdr.profile.n, i_req.hdr.profile.check);
      cyclic_len_r <= cyclic_len(i_req.hdr.profile.n, i_req.hdr.profile.ext);
      for (int j = 0; j < int'(CHK_MAX); j++) begin
        synd_r[j] <= (chk_t'(j) < i_req.hdr.profile.check) ? i_req.synd[j] : '0;
      end
    end
  end

  always_comb begin
    zero = 1'b1;
    for (int j = 0; j < int'(CHK_MAX); j++) begin
      if (synd_r[j] != '0) begin
        zero = 1'b0;
      end
    end
  end

  // Read every row of the word, one a cycle. Rows are not buffered, because each is
  // classified in the cycle it returns.
  bth_ws_reader #(
      .BUFFERED(1'b0)
  ) u_reader (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start_valid (accept),
      .o_start_ready (reader_ready),
      .i_slot        (i_req.slot),
      .i_last        (ws_row_t'((i_req.hdr.profile.n - len_t'(1)) >> ROW_SYM_W)),
      .i_stop        (1'b0),
      .o_rd_valid    (o_rd_valid),
      .i_rd_ready    (i_rd_ready),
      .o_rd          (o_rd),
      .i_rd_rsp_valid(i_rd_rsp_valid),
      .i_rd_rsp_data (i_rd_rsp_data),
      .o_row_valid   (row_valid),
      .i_row_pop     (row_valid),
      .o_row         (row),
      .o_idle        (reader_idle)
  );

  // Classify the returned row. Held-back positions count as erased whatever the slot holds.
  logic [ WS_ROW_SYMS-1:0] row_erased;
  logic [ WS_ROW_SYMS-1:0] row_cyclic;
  logic [ROW_ERASED_W-1:0] row_count;

  always_comb begin
    row_count = '0;
    for (int lane = 0; lane < int'(WS_ROW_SYMS); lane++) begin
      len_t position;
      logic received;
      logic held;
      position = len_t'({rsp_row_r, ROW_SYM_W'(lane)});
      received = position < hdr_r.profile.n;
      held = (position >= data_count_r) && held_r[CHK_IDX_W'(position-data_count_r)];
      row_erased[lane] = received && (held || (row.rel[lane] < hdr_r.profile.erase_thresh));
      row_cyclic[lane] = position < cyclic_len_r;
      row_count = row_count + ROW_ERASED_W'(row_erased[lane]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      rsp_row_r <= '0;
      rows_left_r <= row_count_t'((i_req.hdr.profile.n - len_t'(1)) >> ROW_SYM_W) + row_count_t'(1);
    end else if (row_valid) begin
      rsp_row_r   <= rsp_row_r + ws_row_t'(1);
      rows_left_r <= rows_left_r - row_count_t'(1);
    end
  end

  // Count every erasure, the extension symbol included
  always_ff @(posedge i_clk) begin
    if (accept) begin
      count_r <= '0;
      ext_erased_r <= 1'b0;
    end else if (row_valid) begin
      count_r <= count_r + len_t'(row_count);
      if (hdr_r.profile.ext && (rsp_row_r == '1)) begin
        ext_erased_r <= row_erased[WS_ROW_SYMS-1];
      end
    end
  end

  // Take the lowest erased position of the rows returned so far, up to d-1 factors. Rows
  // return in order, so factors are taken in increasing position as bth_syn takes them.
  assign pick = (state_r == ST_SCAN) && (erased_r != '0) && (factors_r < hdr_r.profile.check);
  assign pick_pos = first_set(erased_r);

  always_comb begin
    erased_nxt = erased_r;
    if (pick) begin
      erased_nxt[pick_pos] = 1'b0;
    end
    if (row_valid) begin
      for (int lane = 0; lane < int'(WS_ROW_SYMS); lane++) begin
        erased_nxt[{rsp_row_r, ROW_SYM_W'(lane)}] = row_erased[lane] && row_cyclic[lane];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      erased_r  <= '0;
      factors_r <= '0;
    end else begin
      erased_r <= erased_nxt;
      if (pick) begin
        factors_r <= factors_r + chk_t'(1);
      end
    end
  end

  // Locator of the picked position, alpha^(n'-1-t), a cycle after the pick
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_valid_r   <= 1'b0;
      factor_valid_r <= 1'b0;
    end else begin
      pick_valid_r   <= pick;
      factor_valid_r <= pick_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pick) begin
      pick_pos_r <= pick_pos;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pick_valid_r) begin
      factor_r <= gf_alpha_pow(sym_t'(cyclic_len_r - len_t'(1) - len_t'(pick_pos_r)));
    end
  end

  // Multiply the erasure locator by (1 + X x)
  always_ff @(posedge i_clk) begin
    if (accept) begin
      loc_r <= '0;
    end else if (factor_valid_r) begin
      loc_r[1] <= loc_r[1] ^ factor_r;
      for (int i = 2; i <= int'(CHK_MAX); i++) begin
        loc_r[i] <= loc_r[i] ^ gf_mul(factor_r, loc_r[i-1]);
      end
    end
  end

  // Finish once every row is in and every factor applied
  assign scan_done = (rows_left_r == '0) && !pick && !pick_valid_r && !factor_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
    end else begin
      unique case (state_r)
        ST_IDLE: begin
          if (accept) begin
            state_r <= ST_SCAN;
          end
        end
        ST_SCAN: begin
          if (scan_done) begin
            state_r <= ST_DONE;
          end
        end
        ST_DONE: begin
          if (i_rec_ready) begin
            state_r <= ST_IDLE;
          end
        end
        default: state_r <= ST_IDLE;
      endcase
    end
  end

  assign o_rec_valid = i_rst_n && (state_r == ST_DONE);
  assign o_rec = '{
          hdr: hdr_r,
          slot: slot_r,
          in_err: 1'b0,
          zero: zero,
          too_many: count_r > len_t'(hdr_r.profile.check),
          erasures: count_r,
          synd: synd_r,
          eras_loc: {loc_r, sym_t'(1)},
          ext_erased: ext_erased_r
      };

  assign o_busy = (state_r != ST_IDLE) || !reader_idle;

`ifndef SYNTHESIS
  property p_rec_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (o_rec_valid && !i_rec_ready) |=> (o_rec_valid && $stable(
        o_rec
    ));
  endproperty
  a_rec_stable :
  assert property (p_rec_stable);

  // The held-back positions are those the header leaves out
  property p_held_matches_header;
    @(posedge i_clk) disable iff (!i_rst_n) accept |-> (i_req.held == i_req.hdr.profile.punct);
  endproperty
  a_held_matches_header :
  assert property (p_held_matches_header);

  property p_resume_policy;
    @(posedge i_clk) disable iff (!i_rst_n)
    accept |-> ((i_req.hdr.op == OP_RESUME) && (i_req.hdr.profile.policy != POLICY_SOFT_ALWAYS));
  endproperty
  a_resume_policy :
  assert property (p_resume_policy);

  property p_context_slot;
    @(posedge i_clk) disable iff (!i_rst_n)
    accept |-> (i_req.slot == ws_slot_t'(STREAM_SLOTS) + ws_slot_t'(i_req.hdr.ctx));
  endproperty
  a_context_slot :
  assert property (p_context_slot);

  property p_response_expected;
    @(posedge i_clk) disable iff (!i_rst_n) row_valid |-> ((state_r == ST_SCAN) && (rows_left_r != '0));
  endproperty
  a_response_expected :
  assert property (p_response_expected);

  property p_factors_bounded;
    @(posedge i_clk) disable iff (!i_rst_n) (state_r != ST_IDLE) |-> (factors_r <= hdr_r.profile.check);
  endproperty
  a_factors_bounded :
  assert property (p_factors_bounded);
`endif

endmodule
