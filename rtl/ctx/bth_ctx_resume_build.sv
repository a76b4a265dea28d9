// Resume tail and syndromes

module bth_ctx_resume_build
  import bth_pkg::*;
  import bth_ctx_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_req_valid,
    output logic                         o_req_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // A RESUME's syndromes are formed here, so the request carries none
    input  soft_req_t                    i_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [ NUM_CTX-1:0] i_req_err,
    output logic                         o_rd_valid,
    input  logic                         i_rd_ready,
    output ws_rd_req_t                   o_rd,
    input  logic                         i_rd_rsp_valid,
    input  ws_row_data_t                 i_rd_rsp_data,
    output logic                         o_load_valid,
    input  logic                         i_load_grant,
    output record_addr_t                 o_load_addr,
    input  record_row_t                  i_load_data,
    output logic                         o_synd_valid,
    output logic                         o_done,
    input  logic                         i_release,
    output job_hdr_t                     o_hdr,
    output logic                         o_err,
    output logic                         o_aborted,
    output sym_t          [ CHK_MAX-1:0] o_synd,
    output pos_t          [ CHK_MAX-1:0] o_tail,
    output rel_t          [ CHK_MAX-1:0] o_tail_rel,
    output rel_sum_t                     o_rel_sum,
    output resume_lanes_t                o_lanes,
    input  logic          [NUM_TAGS-1:0] i_abort_tags,
    output logic                         o_busy
);

  import bth_gf_pkg::gf_mul;
  import bth_gf_pkg::gf_alpha_pow;
  import bth_gf_pkg::gf_exp_add;

  localparam int unsigned ROW_COUNT_W = RECORD_ROW_IDX_W + 1;
  localparam int unsigned PICK_NODES = 2 * CHK_MAX - 1;
  localparam int unsigned PROD_W = SYM_W + CHK_W;
  localparam int unsigned LANE_W = $clog2(WS_ROW_SYMS);
  // The syndromes sit in the top rows of a record, which are loaded first
  localparam int unsigned SYND_FIRST_ROW = (RECORD_W - CHK_MAX * SYM_W) / RECORD_ROW_W;
  localparam int unsigned SYND_ROWS = RECORD_ROWS - SYND_FIRST_ROW;
  localparam int unsigned GROUP = 4;
  localparam int unsigned GROUPS = CHK_MAX / GROUP;
  localparam int unsigned GROUP_W = $clog2(GROUPS);
  localparam int unsigned LANE_SLOT_W = $clog2(GROUP);
  localparam int unsigned PLACE_ROW_W = CHK_W - LANE_SLOT_W;

  typedef logic [ROW_COUNT_W-1:0] row_count_t;
  typedef logic [CHK_IDX_W-1:0] idx_t;
  typedef logic [LANE_W-1:0] lane_t;
  typedef logic [GROUP_W-1:0] group_t;
  typedef logic [PLACE_ROW_W-1:0] place_row_t;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_SETUP,
    ST_RUN,
    ST_DONE
  } state_e;

  // Exponent b*m modulo 255 of the scale at the first check position
  function automatic sym_t exp_scale(sym_t root, chk_t steps);
    logic [PROD_W-1:0] product;
    logic [SYM_W:0] sum;
    product = PROD_W'(root) * PROD_W'(steps);
    sum = {1'b0, product[SYM_W-1:0]} + (SYM_W + 1)'(product[PROD_W-1:SYM_W]);
    sum = {1'b0, sum[SYM_W-1:0]} + (SYM_W + 1)'(sum[SYM_W]);
    return (sum[SYM_W-1:0] == sym_t'(FIELD_ORDER)) ? '0 : sum[SYM_W-1:0];
  endfunction

  // Lowest and highest set bit of a check-symbol mask
  function automatic idx_t lowest_index(chk_mask_t mask);
    idx_t index;
    index = '0;
    for (int i = CHK_MAX - 1; i >= 0; i--) begin
      if (mask[i]) begin
        index = idx_t'(i);
      end
    end
    return index;
  endfunction

  function automatic idx_t highest_index(chk_mask_t mask);
    idx_t index;
    index = '0;
    for (int i = 0; i < CHK_MAX; i++) begin
      if (mask[i]) begin
        index = idx_t'(i);
      end
    end
    return index;
  endfunction

  // Resume job
  state_e                        state_r;
  job_hdr_t                      hdr_r;
  logic                          take;
  logic                          start;
  pos_t                          first_pos_r;
  len_t                          first_len;
  chk_t                          kept_r;
  logic                          err_r;
  logic                          aborted_r;
  logic                          abort_now;

  // Rows of the slot that hold the new symbols
  logic                          rd_busy_r;
  ws_slot_t                      rd_slot_r;
  ws_row_t                       rd_row_r;
  ws_row_t                       rd_last_r;
  ws_row_t                       rsp_row_r;
  logic            [CHK_MAX-1:0] captured_r;
  logic                          all_captured;

  // Record load
  row_count_t                    load_next_r;
  logic                          load_issue;
  logic                          load_rsp_r;
  record_row_idx_t               load_row_r;
  logic                          load_done;
  logic                          synd_loaded;
  record_row_idx_t               load_index;
  record_t                       load_place;
  record_t                       load_enable;
  logic            [CHK_MAX-1:0] keep;
  sym_t            [CHK_MAX-1:0] synd_saved_r;
  rel_sum_t                      rel_sum_saved_r;

  // Walk over the check positions
  logic                          walking_r;
  idx_t                          walk_idx_r;
  pos_t                          walk_pos;
  logic                          walk_new;
  logic                          walk_last;
  logic                          walk_fire;
  logic                          upd_valid_r;
  logic                          upd_cyclic_r;
  sym_t                          upd_sym_r;
  logic                          seed_r;
  sym_t                          exp_r;
  sym_t                          exp_step_r;
  sym_t                          scaled;
  sym_t            [CHK_MAX-1:0] horner_synd;

  // New symbols by reliability, and the tail under construction
  rel_t            [CHK_MAX-1:0] new_rel_r;
  logic            [CHK_MAX-1:0] new_left_r;
  rel_sum_t                      new_sum_r;
  logic                          extract;
  rel_t                          pick_rel;
  idx_t                          pick_idx;
  sym_t                          pick_sym;
  idx_t                          pick_source;
  logic                          pick_valid_r;
  pos_t                          pick_pos_r;
  rel_t                          pick_rel_r;
  idx_t                          pick_source_r;
  sym_t                          pick_sym_r;
  chk_t                          new_ptr_r;
  chk_t                          held_ptr_r;
  pos_t            [CHK_MAX-1:0] build_tail_r;
  rel_t            [CHK_MAX-1:0] build_rel_r;
  pos_t            [CHK_MAX-1:0] build_tail_nxt;
  rel_t            [CHK_MAX-1:0] build_rel_nxt;

  // Lane of the last pass and value of every new symbol, and the lanes under construction
  idx_t                          old_lane_r;

  // Pass over the check positions that places the held ones and names the old lanes
  logic                          placing_r;
  group_t                        group_r;
  logic            [  GROUP-1:0] group_new;
  logic            [  GROUP-1:0] group_held;
  idx_t            [  GROUP-1:0] group_source;
  chk_t            [  GROUP-1:0] group_entry;
  idx_t                          group_source_nxt;
  chk_t                          group_entry_nxt;
  pos_t                          group_pos;
  logic            [  GROUP-1:0] held_valid;
  place_row_t      [  GROUP-1:0] held_row;
  pos_t            [  GROUP-1:0] held_pos;
  idx_t            [  GROUP-1:0] held_source;
  idx_t            [CHK_MAX-1:0] new_source_r;
  sym_t            [CHK_MAX-1:0] new_sym_r;
  idx_t            [CHK_MAX-1:0] build_source_r;
  logic            [CHK_MAX-1:0] build_arrived_r;
  sym_t            [CHK_MAX-1:0] build_value_r;
  idx_t            [CHK_MAX-1:0] build_source_nxt;
  logic            [CHK_MAX-1:0] build_arrived_nxt;
  sym_t            [CHK_MAX-1:0] build_value_nxt;

  // Take a request when idle and hand the result back when released
  assign o_req_ready = i_rst_n && (state_r == ST_IDLE);
  assign take = i_req_valid && o_req_ready;
  assign start = state_r == ST_SETUP;
  assign first_len = data_len(hdr_r.profile.n, hdr_r.profile.check);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
    end else begin
      case (state_r)
        ST_IDLE: begin
          if (take) begin
            state_r <= ST_SETUP;
          end
        end
        ST_SETUP: begin
          state_r <= ST_RUN;
        end
        ST_RUN: begin
          if (!walking_r && !upd_valid_r && !placing_r && load_done && all_captured &&
              (new_left_r == '0)) begin
            state_r <= ST_DONE;
          end
        end
        ST_DONE: begin
          if (i_release) begin
            state_r <= ST_IDLE;
          end
        end
        default: state_r <= ST_IDLE;
      endcase
    end
  end

  // Latch the request as it is taken, and derive the positions, counts and starting values
  // from the copy in the next cycle, because the request arrives late in its cycle
  always_ff @(posedge i_clk) begin
    if (take) begin
      hdr_r <= i_req.hdr;
    end
  end

  // Split the tail into kept entries, new symbols, then the held positions
  always_ff @(posedge i_clk) begin
    if (start) begin
      first_pos_r <= pos_t'(first_len);
      kept_r <= hdr_r.profile.check - mask_count(hdr_r.profile.punct | hdr_r.mask);
      exp_step_r <= (hdr_r.profile.first_root == '0 || hdr_r.profile.first_root == '1) ?
          '0 : sym_t'(FIELD_ORDER) - hdr_r.profile.first_root;
    end
  end

  // Track the read error and aborts of the job. The abort is used from its register only, so the
  // tags never reach the sort ready. A pass that commits in the cycle its tag is aborted goes on
  // and is completed ABORTED downstream, where the tag is still aborted.
  assign abort_now = i_abort_tags[hdr_r.tag];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_r <= 1'b0;
      aborted_r <= 1'b0;
    end else if (take) begin
      err_r <= i_req_err[i_req.hdr.ctx];
      aborted_r <= i_abort_tags[i_req.hdr.tag];
    end else if (state_r != ST_IDLE) begin
      aborted_r <= aborted_r || abort_now;
    end
  end

  // Read the rows from the first to the last new position
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_busy_r <= 1'b0;
    end else if (start) begin
      rd_busy_r <= 1'b1;
    end else if (i_rd_ready && (rd_row_r == rd_last_r)) begin
      rd_busy_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      rd_slot_r <= i_req.slot;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      rd_row_r  <= ws_row_t'((first_len + len_t'(lowest_index(hdr_r.mask))) >> LANE_W);
      rd_last_r <= ws_row_t'((first_len + len_t'(highest_index(hdr_r.mask))) >> LANE_W);
      rsp_row_r <= ws_row_t'((first_len + len_t'(lowest_index(hdr_r.mask))) >> LANE_W);
    end else begin
      if (o_rd_valid && i_rd_ready) begin
        rd_row_r <= rd_row_r + ws_row_t'(1);
      end
      if (i_rd_rsp_valid) begin
        rsp_row_r <= rsp_row_r + ws_row_t'(1);
      end
    end
  end

  assign o_rd_valid = i_rst_n && rd_busy_r;
  assign o_rd = '{slot: rd_slot_r, row: rd_row_r};

  // Keep every new symbol and its reliability from its row
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      captured_r <= '0;
    end else if (take) begin
      captured_r <= '0;
    end else if (i_rd_rsp_valid) begin
      for (int i = 0; i < CHK_MAX; i++) begin
        if (hdr_r.mask[i] && (ws_row_t'((first_pos_r + pos_t'(i)) >> LANE_W) == rsp_row_r)) begin
          captured_r[i] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_rsp_valid) begin
      for (int i = 0; i < CHK_MAX; i++) begin
        if (hdr_r.mask[i] && (ws_row_t'((first_pos_r + pos_t'(i)) >> LANE_W) == rsp_row_r)) begin
          new_sym_r[i] <= i_rd_rsp_data.sym[lane_t'(first_pos_r+pos_t'(i))];
          new_rel_r[i] <= i_rd_rsp_data.rel[lane_t'(first_pos_r+pos_t'(i))];
        end
      end
    end
  end

  assign all_captured = captured_r == hdr_r.mask;

  // Read the record rows of the context, from the cycle after the request
  assign o_load_valid = ((state_r == ST_SETUP) || (state_r == ST_RUN)) &&
      (load_next_r != row_count_t'(RECORD_ROWS));
  assign load_issue = o_load_valid && i_load_grant;
  assign load_index = record_row_idx_t'(RECORD_ROWS - 1) - record_row_idx_t'(load_next_r);
  assign o_load_addr = {hdr_r.ctx, load_index};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_next_r <= '0;
      load_rsp_r  <= 1'b0;
    end else begin
      load_rsp_r <= load_issue;
      if (take) begin
        load_next_r <= '0;
      end else if (load_issue) begin
        load_next_r <= load_next_r + row_count_t'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_issue) begin
      load_row_r <= load_index;
    end
  end

  assign load_done = (load_next_r == row_count_t'(RECORD_ROWS)) && !load_rsp_r;
  assign synd_loaded = (load_next_r >= row_count_t'(SYND_ROWS)) &&
      !(load_rsp_r && (load_row_r >= record_row_idx_t'(SYND_FIRST_ROW)));
  assign load_place = record_t'(RECORD_W'(record_padded_t'(i_load_data) <<
      (32'(load_row_r) * RECORD_ROW_W)));
  assign load_enable = record_t'(RECORD_W'(record_padded_t'({RECORD_ROW_W{1'b1}}) <<
      (32'(load_row_r) * RECORD_ROW_W)));

  always_ff @(posedge i_clk) begin
    if (load_rsp_r) begin
      synd_saved_r <= (synd_saved_r & ~load_enable.synd) | (load_place.synd & load_enable.synd);
      rel_sum_saved_r <= (rel_sum_saved_r & ~load_enable.rel_sum) |
          (load_place.rel_sum & load_enable.rel_sum);
    end
  end

  // Run Horner from the first new position to n-1, waiting at every new one for its row. The
  // lanes start at zero, as the positions before the first new one would leave them.
  assign walk_pos  = first_pos_r + pos_t'(walk_idx_r);
  assign walk_new  = hdr_r.mask[walk_idx_r];
  assign walk_last = chk_t'(walk_idx_r) == hdr_r.profile.check - chk_t'(1);
  assign walk_fire = walking_r && (!walk_new || captured_r[walk_idx_r]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walking_r   <= 1'b0;
      upd_valid_r <= 1'b0;
    end else begin
      upd_valid_r <= walk_fire;
      if (start) begin
        walking_r <= 1'b1;
      end else if (walk_fire && walk_last) begin
        walking_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      walk_idx_r <= lowest_index(hdr_r.mask);
    end else if (walk_fire) begin
      walk_idx_r <= walk_idx_r + idx_t'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (walk_fire) begin
      upd_cyclic_r <= !(hdr_r.profile.ext && (walk_pos == pos_t'(FIELD_ORDER)));
      upd_sym_r <= walk_new ? new_sym_r[walk_idx_r] : '0;
    end
  end

  // Scale by alpha^(b(n'-1-t)), so every lane multiplies by its constant alpha^j
  assign scaled = gf_mul(upd_sym_r, gf_alpha_pow(exp_r));

  // Seed the scale from the first walk index in the cycle after it is set, to keep the
  // priority encoder and the product out of one path. The walk waits there for its first row.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seed_r <= 1'b0;
    end else begin
      seed_r <= start;
    end
  end

  always_ff @(posedge i_clk) begin
    if (seed_r) begin
      exp_r <= exp_scale(
          (hdr_r.profile.first_root == '1) ? '0 : hdr_r.profile.first_root,
          hdr_r.profile.check - chk_t'(1) - chk_t'(hdr_r.profile.ext) - chk_t'(walk_idx_r)
      );
    end else if (upd_valid_r && upd_cyclic_r) begin
      exp_r <= gf_exp_add(exp_r, exp_step_r);
    end
  end

  // Run the syndrome lanes of the new symbols, cleared at the request
  /* verilator lint_off UNUSEDSIGNAL */
  // The merge register reads the lanes after the walk, so the next value goes unread here
  sym_t [CHK_MAX-1:0] horner_nxt;
  /* verilator lint_on UNUSEDSIGNAL */

  bth_synd_lanes u_synd_lanes (
      .i_clk     (i_clk),
      .i_clear   (take),
      .i_update  (upd_valid_r),
      .i_cyclic  (upd_cyclic_r),
      .i_scaled  (scaled),
      .i_symbol  (upd_sym_r),
      .i_check   (hdr_r.profile.check),
      .o_synd    (horner_synd),
      .o_synd_nxt(horner_nxt)
  );

  // Pass the check positions four a cycle. Every position held back before this RESUME had a
  // lane of the last pass, after the kept ones in increasing position, and every position
  // still held back takes the next held place of the tail.
  always_comb begin
    idx_t source;
    chk_t entry;
    source = old_lane_r;
    entry  = held_ptr_r;
    for (int j = 0; j < GROUP; j++) begin
      group_new[j] = hdr_r.mask[idx_t'(32'(group_r)*GROUP+j)];
      group_held[j] = hdr_r.profile.punct[idx_t'(32'(group_r)*GROUP+j)];
      group_source[j] = source;
      group_entry[j] = entry;
      source = source + idx_t'(group_new[j] || group_held[j]);
      entry = entry + chk_t'(group_held[j]);
    end
    group_source_nxt = source;
    group_entry_nxt  = entry;
  end

  // Route every held position of the group to the write port of its place modulo GROUP. The held
  // places of one group are consecutive, so no two share a port, and every tail place is written
  // from one port instead of GROUP.
  assign group_pos = first_pos_r + pos_t'(32'(group_r) * GROUP);

  always_comb begin
    for (int k = 0; k < GROUP; k++) begin
      held_valid[k]  = 1'b0;
      held_row[k]    = '0;
      held_pos[k]    = '0;
      held_source[k] = '0;
      for (int j = 0; j < GROUP; j++) begin
        if (group_held[j] && (group_entry[j][LANE_SLOT_W-1:0] == LANE_SLOT_W'(k))) begin
          held_valid[k]  = 1'b1;
          held_row[k]    = group_entry[j][CHK_W-1:LANE_SLOT_W];
          held_pos[k]    = group_pos + pos_t'(j);
          held_source[k] = group_source[j];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      placing_r <= 1'b0;
    end else if (start) begin
      placing_r <= 1'b1;
    end else if (group_r == group_t'(GROUPS - 1)) begin
      placing_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      group_r <= '0;
      old_lane_r <= idx_t'(hdr_r.profile.check - mask_count(hdr_r.profile.punct | hdr_r.mask));
      held_ptr_r <= hdr_r.profile.check - mask_count(hdr_r.profile.punct);
    end else if (placing_r) begin
      group_r <= group_r + group_t'(1);
      old_lane_r <= group_source_nxt;
      held_ptr_r <= group_entry_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (placing_r) begin
      for (int j = 0; j < GROUP; j++) begin
        if (group_new[j]) begin
          new_source_r[idx_t'(32'(group_r)*GROUP+j)] <= group_source[j];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      new_sum_r <= '0;
    end else if (extract) begin
      new_sum_r <= new_sum_r + rel_sum_t'(pick_rel);
    end
  end

  // Keep every new symbol until it is placed
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      new_left_r <= '0;
    end else if (take) begin
      new_left_r <= i_req.hdr.mask;
    end else if (extract) begin
      new_left_r[pick_idx] <= 1'b0;
    end
  end

  // Pick one new symbol a cycle once all have been passed, by a tree of pairwise choices: the
  // more reliable, then the lower
  always_comb begin
    logic [PICK_NODES-1:0] node_valid;
    rel_t [PICK_NODES-1:0] node_rel;
    idx_t [PICK_NODES-1:0] node_idx;
    sym_t [PICK_NODES-1:0] node_sym;
    idx_t [PICK_NODES-1:0] node_source;
    logic right;
    for (int i = 0; i < CHK_MAX; i++) begin
      node_valid[CHK_MAX-1+i] = new_left_r[i];
      node_rel[CHK_MAX-1+i] = new_rel_r[i];
      node_idx[CHK_MAX-1+i] = idx_t'(i);
      node_sym[CHK_MAX-1+i] = new_sym_r[i];
      node_source[CHK_MAX-1+i] = new_source_r[i];
    end
    for (int n = CHK_MAX - 2; n >= 0; n--) begin
      right = node_valid[2*n+2] && (!node_valid[2*n+1] || (node_rel[2*n+2] > node_rel[2*n+1]));
      node_valid[n] = node_valid[2*n+1] || node_valid[2*n+2];
      node_rel[n] = right ? node_rel[2*n+2] : node_rel[2*n+1];
      node_idx[n] = right ? node_idx[2*n+2] : node_idx[2*n+1];
      node_sym[n] = right ? node_sym[2*n+2] : node_sym[2*n+1];
      node_source[n] = right ? node_source[2*n+2] : node_source[2*n+1];
    end
    pick_rel = node_rel[0];
    pick_idx = node_idx[0];
    pick_sym = node_sym[0];
    pick_source = node_source[0];
  end

  assign extract = (state_r == ST_RUN) && all_captured && !placing_r && (new_left_r != '0);

  // Hold the pick for a cycle before it is placed, so the choice and the write to every tail
  // place are not one path. The last pick is placed on the edge that enters ST_DONE, so the
  // state machine does not wait for it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_valid_r <= 1'b0;
    end else begin
      pick_valid_r <= extract;
    end
  end

  always_ff @(posedge i_clk) begin
    if (extract) begin
      pick_pos_r <= first_pos_r + pos_t'(pick_idx);
      pick_rel_r <= pick_rel;
      pick_source_r <= pick_source;
      pick_sym_r <= pick_sym;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      new_ptr_r <= hdr_r.profile.check - mask_count(hdr_r.profile.punct | hdr_r.mask);
    end else if (pick_valid_r) begin
      new_ptr_r <= new_ptr_r + chk_t'(1);
    end
  end

  // Fill the tail from the record, the placed symbols and the held positions, which never
  // write the same entry
  always_comb begin
    for (int e = 0; e < CHK_MAX; e++) begin
      keep[e] = chk_t'(e) < kept_r;
    end
  end

  always_comb begin
    for (int e = 0; e < CHK_MAX; e++) begin
      build_tail_nxt[e] = build_tail_r[e];
      build_rel_nxt[e]  = build_rel_r[e];
      if (load_rsp_r && keep[e]) begin
        build_tail_nxt[e] = (build_tail_r[e] & ~load_enable.tail[e]) |
            (load_place.tail[e] & load_enable.tail[e]);
        build_rel_nxt[e] = (build_rel_r[e] & ~load_enable.tail_rel[e]) |
            (load_place.tail_rel[e] & load_enable.tail_rel[e]);
      end
      if (pick_valid_r && (new_ptr_r == chk_t'(e))) begin
        build_tail_nxt[e] = pick_pos_r;
        build_rel_nxt[e]  = pick_rel_r;
      end
      if (placing_r && held_valid[e%GROUP] && (held_row[e%GROUP] == place_row_t'(e / GROUP))) begin
        build_tail_nxt[e] = held_pos[e%GROUP];
        build_rel_nxt[e]  = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      build_tail_r <= '0;
      build_rel_r  <= '0;
    end else begin
      build_tail_r <= build_tail_nxt;
      build_rel_r  <= build_rel_nxt;
    end
  end

  // Name the source lane of every place, and the value of every placed symbol
  always_comb begin
    for (int e = 0; e < CHK_MAX; e++) begin
      build_source_nxt[e]  = build_source_r[e];
      build_arrived_nxt[e] = build_arrived_r[e];
      build_value_nxt[e]   = build_value_r[e];
      if (pick_valid_r && (new_ptr_r == chk_t'(e))) begin
        build_source_nxt[e]  = pick_source_r;
        build_arrived_nxt[e] = 1'b1;
        build_value_nxt[e]   = pick_sym_r;
      end
      if (placing_r && held_valid[e%GROUP] && (held_row[e%GROUP] == place_row_t'(e / GROUP))) begin
        build_source_nxt[e] = held_source[e%GROUP];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      for (int e = 0; e < CHK_MAX; e++) begin
        build_source_r[e] <= idx_t'(e);
      end
      build_arrived_r <= '0;
      build_value_r   <= '0;
    end else begin
      build_source_r  <= build_source_nxt;
      build_arrived_r <= build_arrived_nxt;
      build_value_r   <= build_value_nxt;
    end
  end

  // Results of the finished job
  assign o_synd_valid = ((state_r == ST_RUN) || (state_r == ST_DONE)) && !walking_r &&
      !upd_valid_r && synd_loaded;
  assign o_done = state_r == ST_DONE;
  assign o_hdr = hdr_r;
  assign o_err = err_r;
  assign o_aborted = aborted_r;
  assign o_synd = synd_saved_r ^ horner_synd;
  assign o_tail = build_tail_r;
  assign o_tail_rel = build_rel_r;
  assign o_rel_sum = rel_sum_saved_r + new_sum_r;
  assign o_lanes = '{source: build_source_r, arrived: build_arrived_r, value: build_value_r};
  assign o_busy = (state_r != ST_IDLE) || rd_busy_r;

`ifndef SYNTHESIS
  property p_resume_request;
    @(posedge i_clk) disable iff (!i_rst_n)
    take |-> ((i_req.hdr.op == OP_RESUME) && (i_req.hdr.mask != '0) &&
        ((i_req.hdr.mask & i_req.hdr.profile.punct) == '0) &&
        (((i_req.hdr.mask | i_req.hdr.profile.punct) >> i_req.hdr.profile.check) == '0) &&
        (32'(i_req.slot) == STREAM_SLOTS + 32'(i_req.hdr.ctx)));
  endproperty
  a_resume_request :
  assert property (p_resume_request);

  property p_rows_in_job;
    @(posedge i_clk) disable iff (!i_rst_n) i_rd_rsp_valid |-> ((state_r == ST_RUN) &&
        (rsp_row_r <= rd_last_r));
  endproperty
  a_rows_in_job :
  assert property (p_rows_in_job);

  property p_read_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (o_rd_valid && !i_rd_ready) |=> (o_rd_valid && $stable(
        o_rd
    ));
  endproperty
  a_read_stable :
  assert property (p_read_stable);

  // The lanes take a clear with an update as the first update of a word, so the request must
  // never meet a pending update
  property p_clear_without_update;
    @(posedge i_clk) disable iff (!i_rst_n) take |-> !upd_valid_r;
  endproperty
  a_clear_without_update :
  assert property (p_clear_without_update);

  // The scale is seeded before the walk leaves its first index
  property p_seed_before_walk;
    @(posedge i_clk) disable iff (!i_rst_n)
    seed_r |-> (!walk_fire && !upd_valid_r && (walk_idx_r == lowest_index(
        hdr_r.mask
    )));
  endproperty
  a_seed_before_walk :
  assert property (p_seed_before_walk);

  // Every tail place is filled exactly when the job is done
  property p_tail_complete;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_done |-> ((new_ptr_r == hdr_r.profile.check - mask_count(
        hdr_r.profile.punct
    )) && (held_ptr_r == hdr_r.profile.check) && all_captured && !rd_busy_r);
  endproperty
  a_tail_complete :
  assert property (p_tail_complete);

  property p_pick_placed;
    @(posedge i_clk) disable iff (!i_rst_n) o_done |-> !pick_valid_r;
  endproperty
  a_pick_placed :
  assert property (p_pick_placed);

  property p_lanes_placed;
    @(posedge i_clk) disable iff (!i_rst_n) o_done |-> (mask_count(
        build_arrived_r
    ) == mask_count(
        hdr_r.mask
    ));
  endproperty
  a_lanes_placed :
  assert property (p_lanes_placed);

  property p_place_in_range;
    @(posedge i_clk) disable iff (!i_rst_n)
    pick_valid_r |-> (new_ptr_r < hdr_r.profile.check - mask_count(
        hdr_r.profile.punct
    ));
  endproperty
  a_place_in_range :
  assert property (p_place_in_range);

  // Every held position of a group has a write port of its own
  property p_held_ports;
    @(posedge i_clk) disable iff (!i_rst_n) placing_r |-> ($countones(
        held_valid
    ) == $countones(
        group_held
    ));
  endproperty
  a_held_ports :
  assert property (p_held_ports);

  // The tree picks the most reliable symbol left, the lowest on a tie
  logic pick_best;

  always_comb begin
    pick_best = new_left_r[pick_idx] && (new_rel_r[pick_idx] == pick_rel) &&
        (new_sym_r[pick_idx] == pick_sym) && (new_source_r[pick_idx] == pick_source);
    for (int i = 0; i < CHK_MAX; i++) begin
      if (new_left_r[i] && ((new_rel_r[i] > pick_rel) ||
                            ((new_rel_r[i] == pick_rel) && (idx_t'(i) < pick_idx)))) begin
        pick_best = 1'b0;
      end
    end
  end

  property p_pick_best;
    @(posedge i_clk) disable iff (!i_rst_n) extract |-> pick_best;
  endproperty
  a_pick_best :
  assert property (p_pick_best);

  // The syndromes hold from the hard decision request until the pass leaves
  property p_synd_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
    (o_synd_valid && !i_release) |=> (o_synd_valid && $stable(
        o_synd
    ));
  endproperty
  a_synd_stable :
  assert property (p_synd_stable);

  property p_release_when_done;
    @(posedge i_clk) disable iff (!i_rst_n) i_release |-> o_done;
  endproperty
  a_release_when_done :
  assert property (p_release_when_done);
`endif

endmodule
