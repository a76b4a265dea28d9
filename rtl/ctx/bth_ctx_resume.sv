// Context resume and record

module bth_ctx_resume
  import bth_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_res_valid,
    output logic                         o_res_ready,
    input  in_beat_t                     i_res,
    input  logic                         i_sort_valid,
    output logic                         o_sort_ready,
    input  soft_req_t                    i_sort_req,
    input  pos_t          [ CHK_MAX-1:0] i_sort_tail,
    input  rel_t          [ CHK_MAX-1:0] i_sort_tail_rel,
    input  chk_t                         i_sort_tail_count,
    input  rel_sum_t                     i_sort_rel_sum,
    output logic                         o_tail_valid,
    input  logic                         i_tail_ready,
    output soft_req_t                    o_tail_req,
    output pos_t          [ CHK_MAX-1:0] o_tail,
    output rel_t          [ CHK_MAX-1:0] o_tail_rel,
    output chk_t                         o_tail_count,
    output rel_sum_t                     o_rel_sum,
    output resume_lanes_t                o_resume,
    output logic                         o_out_valid,
    input  logic                         i_out_ready,
    output out_beat_t                    o_out,
    input  logic          [NUM_TAGS-1:0] i_abort_tags,
    output logic                         o_busy
);

  import bth_gf_pkg::gf_mul;
  import bth_gf_pkg::gf_alpha_pow;
  import bth_gf_pkg::gf_exp_add;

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
  localparam int unsigned ROW_W = (RECORD_W + RECORD_ROWS - 1) / RECORD_ROWS;
  localparam int unsigned PADDED_W = ROW_W * RECORD_ROWS;
  localparam int unsigned ROW_IDX_W = $clog2(RECORD_ROWS);
  localparam int unsigned ROW_COUNT_W = ROW_IDX_W + 1;
  localparam int unsigned RAM_DEPTH = NUM_CTX * RECORD_ROWS;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int unsigned BINS = REL_MAX + 1;
  localparam int unsigned PROD_W = SYM_W + CHK_W;

  typedef logic [ROW_IDX_W-1:0] row_idx_t;
  typedef logic [ROW_COUNT_W-1:0] row_count_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [PADDED_W-1:0] padded_t;
  typedef logic [CHK_IDX_W-1:0] idx_t;

  typedef enum logic [1:0] {
    ST_IDLE,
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

  // Merge register toward bth_newt
  logic                                        tail_valid_r;
  soft_req_t                                   tail_req_r;
  pos_t          [   CHK_MAX-1:0]              tail_r;
  rel_t          [   CHK_MAX-1:0]              tail_rel_r;
  chk_t                                        tail_count_r;
  rel_sum_t                                    rel_sum_r;
  resume_lanes_t                               resume_r;
  logic                                        tail_fire;
  logic                                        tail_has_ctx;
  logic                                        merge_free;
  logic                                        load_resume;
  logic                                        load_sort;

  // Capture of the record after a context job leaves
  logic                                        capture_r;
  row_idx_t                                    capture_row_r;
  record_t                                     capture_record;
  padded_t                                     capture_bits;

  // Record RAM
  logic                                        ram_enable;
  logic          [RAM_ADDR_W-1:0]              ram_addr;
  row_t                                        ram_wdata;
  row_t                                        ram_rdata;

  // Resume job
  state_e                                      state_r;
  job_hdr_t                                    hdr_r;
  job_hdr_t                                    in_hdr;
  in_sym_t                                     in_data;
  logic                                        hdr_fire;
  pos_t                                        first_pos_r;
  chk_t                                        kept_r;
  chk_t                                        beats_left_r;
  logic                                        err_r;
  logic                                        aborted_r;
  logic                                        abort_now;
  logic                                        give_up;
  logic                                        resume_wait;
  logic                                        load_outcome;

  // Record load
  row_count_t                                  load_next_r;
  logic                                        load_issue;
  logic                                        load_rsp_r;
  row_idx_t                                    load_row_r;
  logic                                        load_done;
  record_t                                     load_place;
  record_t                                     load_enable;
  logic          [   CHK_MAX-1:0]              keep;
  sym_t          [   CHK_MAX-1:0]              synd_saved_r;
  rel_sum_t                                    rel_sum_saved_r;

  // Walk over the check positions
  logic                                        walking_r;
  idx_t                                        walk_idx_r;
  pos_t                                        walk_pos;
  logic                                        walk_new;
  logic                                        walk_held;
  logic                                        walk_old_held;
  logic                                        walk_last;
  logic                                        walk_fire;
  logic                                        upd_valid_r;
  logic                                        upd_cyclic_r;
  sym_t                                        upd_sym_r;
  sym_t                                        exp_r;
  sym_t                                        exp_step_r;
  sym_t                                        scaled;
  sym_t          [   CHK_MAX-1:0]              horner_synd;

  // New symbols by reliability, and the tail under construction
  rel_t          [   CHK_MAX-1:0]              new_rel_r;
  logic          [   CHK_MAX-1:0]              new_left_r;
  logic          [      BINS-1:0][CHK_MAX-1:0] bin;
  rel_sum_t                                    new_sum_r;
  logic                                        extract;
  rel_t                                        pick_rel;
  idx_t                                        pick_idx;
  chk_t                                        new_ptr_r;
  chk_t                                        held_ptr_r;
  pos_t          [   CHK_MAX-1:0]              build_tail_r;
  rel_t          [   CHK_MAX-1:0]              build_rel_r;
  pos_t          [   CHK_MAX-1:0]              build_tail_nxt;
  rel_t          [   CHK_MAX-1:0]              build_rel_nxt;

  // Lane of the last pass and value of every new symbol, and the lanes under construction
  idx_t                                        old_lane_r;
  idx_t          [   CHK_MAX-1:0]              new_source_r;
  sym_t          [   CHK_MAX-1:0]              new_sym_r;
  idx_t          [   CHK_MAX-1:0]              build_source_r;
  logic          [   CHK_MAX-1:0]              build_arrived_r;
  sym_t          [   CHK_MAX-1:0]              build_value_r;
  idx_t          [   CHK_MAX-1:0]              build_source_nxt;
  logic          [   CHK_MAX-1:0]              build_arrived_nxt;
  sym_t          [   CHK_MAX-1:0]              build_value_nxt;

  // Outcome register toward bth_dma
  logic                                        out_valid_r;
  out_beat_t                                   out_r;

  assign in_hdr = beat_hdr(i_res.payload);
  assign in_data = beat_sym(i_res.payload);

  // Serve a waiting resume ahead of the sort, and only into an empty register
  assign merge_free = !tail_valid_r && !capture_r;
  assign load_resume = merge_free && resume_wait;
  assign o_sort_ready = i_rst_n && merge_free && !resume_wait;
  assign load_sort = o_sort_ready && i_sort_valid;
  assign tail_fire = tail_valid_r && i_tail_ready;
  assign tail_has_ctx = holds_context(tail_req_r.hdr);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_valid_r <= 1'b0;
    end else if (load_resume || load_sort) begin
      tail_valid_r <= 1'b1;
    end else if (tail_fire) begin
      tail_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_resume) begin
      tail_req_r.hdr <= hdr_r;
      tail_req_r.slot <= ws_slot_t'(STREAM_SLOTS) + ws_slot_t'(hdr_r.ctx);
      tail_req_r.synd <= synd_saved_r ^ horner_synd;
      tail_r <= build_tail_r;
      tail_rel_r <= build_rel_r;
      tail_count_r <= hdr_r.profile.check;
      rel_sum_r <= rel_sum_saved_r + new_sum_r;
      resume_r.source <= build_source_r;
      resume_r.arrived <= build_arrived_r;
      resume_r.value <= build_value_r;
    end else if (load_sort) begin
      tail_req_r <= i_sort_req;
      tail_r <= i_sort_tail;
      tail_rel_r <= i_sort_tail_rel;
      tail_count_r <= i_sort_tail_count;
      rel_sum_r <= i_sort_rel_sum;
      for (int lane = 0; lane < CHK_MAX; lane++) begin
        resume_r.source[lane] <= idx_t'(lane);
      end
      resume_r.arrived <= '0;
      resume_r.value   <= '0;
    end
  end

  assign o_tail_valid = tail_valid_r;
  assign o_tail_req = tail_req_r;
  assign o_tail = tail_r;
  assign o_tail_rel = tail_rel_r;
  assign o_tail_count = tail_count_r;
  assign o_rel_sum = rel_sum_r;
  assign o_resume = resume_r;

  // Write the record of a context job row by row from the merge register, which holds still
  // until the last row is written
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      capture_r <= 1'b0;
      capture_row_r <= '0;
    end else if (tail_fire && tail_has_ctx) begin
      capture_r <= 1'b1;
      capture_row_r <= '0;
    end else if (capture_r) begin
      capture_r <= (capture_row_r != row_idx_t'(RECORD_ROWS - 1));
      capture_row_r <= capture_row_r + row_idx_t'(1);
    end
  end

  assign capture_record = '{
          synd: tail_req_r.synd,
          tail: tail_r,
          tail_rel: tail_rel_r,
          rel_sum: rel_sum_r
      };
  assign capture_bits = padded_t'(capture_record);

  // Give the RAM to the capture first, then to the record load
  assign load_issue = (state_r == ST_RUN) && (load_next_r != row_count_t'(RECORD_ROWS)) &&
      !capture_r;
  assign ram_enable = capture_r || load_issue;
  assign ram_addr = capture_r ? {tail_req_r.hdr.ctx, capture_row_r} :
      {hdr_r.ctx, row_idx_t'(load_next_r)};
  assign ram_wdata = row_t'(capture_bits >> (32'(capture_row_r) * ROW_W));

  bth_ram_sp #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(ROW_W)
  ) u_record_ram (
      .i_clk   (i_clk),
      .i_enable(ram_enable),
      .i_write (capture_r),
      .i_addr  (ram_addr),
      .i_wdata (ram_wdata),
      .o_rdata (ram_rdata)
  );

  // Accept the header when idle, then the new symbols as the walk reaches them
  assign o_res_ready = i_rst_n && ((state_r == ST_IDLE) || (walking_r && walk_new));
  assign hdr_fire = (state_r == ST_IDLE) && i_res_valid && o_res_ready;

  assign abort_now = i_abort_tags[hdr_r.tag];
  assign give_up = err_r || aborted_r || abort_now;
  assign resume_wait = (state_r == ST_DONE) && !give_up;
  assign load_outcome = (state_r == ST_DONE) && give_up && !out_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
    end else begin
      case (state_r)
        ST_IDLE: begin
          if (hdr_fire) begin
            state_r <= ST_RUN;
          end
        end
        ST_RUN: begin
          if (!walking_r && !upd_valid_r && load_done && (new_left_r == '0)) begin
            state_r <= ST_DONE;
          end
        end
        ST_DONE: begin
          if (load_resume || load_outcome) begin
            state_r <= ST_IDLE;
          end
        end
        default: state_r <= ST_IDLE;
      endcase
    end
  end

  // Latch the header with the tail split: kept entries, new symbols, then the held positions
  always_ff @(posedge i_clk) begin
    if (hdr_fire) begin
      hdr_r <= in_hdr;
      first_pos_r <= pos_t'(data_len(in_hdr.profile.n, in_hdr.profile.check));
      kept_r <= in_hdr.profile.check - mask_count(in_hdr.profile.punct | in_hdr.mask);
      exp_step_r <= (in_hdr.profile.first_root == '0 || in_hdr.profile.first_root == '1) ?
          '0 : sym_t'(FIELD_ORDER) - in_hdr.profile.first_root;
    end
  end

  // Track errors, aborts and outstanding beats of the job
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_r <= 1'b0;
      aborted_r <= 1'b0;
      beats_left_r <= '0;
    end else if (hdr_fire) begin
      err_r <= 1'b0;
      aborted_r <= i_abort_tags[in_hdr.tag];
      beats_left_r <= mask_count(in_hdr.mask);
    end else begin
      if (state_r != ST_IDLE) begin
        aborted_r <= aborted_r || abort_now;
      end
      if (walk_fire && walk_new) begin
        err_r <= err_r || in_data.err;
        beats_left_r <= beats_left_r - chk_t'(1);
      end
    end
  end

  // Read the record rows of the context
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_next_r <= '0;
      load_rsp_r  <= 1'b0;
    end else begin
      load_rsp_r <= load_issue;
      if (hdr_fire) begin
        load_next_r <= '0;
      end else if (load_issue) begin
        load_next_r <= load_next_r + row_count_t'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_issue) begin
      load_row_r <= row_idx_t'(load_next_r);
    end
  end

  assign load_done   = (load_next_r == row_count_t'(RECORD_ROWS)) && !load_rsp_r;
  assign load_place  = record_t'(RECORD_W'(padded_t'(ram_rdata) << (32'(load_row_r) * ROW_W)));
  assign load_enable = record_t'(RECORD_W'(padded_t'({ROW_W{1'b1}}) << (32'(load_row_r) * ROW_W)));

  always_ff @(posedge i_clk) begin
    if (load_rsp_r) begin
      synd_saved_r <= (synd_saved_r & ~load_enable.synd) | (load_place.synd & load_enable.synd);
      rel_sum_saved_r <= (rel_sum_saved_r & ~load_enable.rel_sum) |
          (load_place.rel_sum & load_enable.rel_sum);
    end
  end

  // Step through positions k to n-1, taking a beat at every new one
  assign walk_pos = first_pos_r + pos_t'(walk_idx_r);
  assign walk_new = hdr_r.mask[walk_idx_r];
  assign walk_held = hdr_r.profile.punct[walk_idx_r];
  assign walk_old_held = walk_new || walk_held;
  assign walk_last = chk_t'(walk_idx_r) == hdr_r.profile.check - chk_t'(1);
  assign walk_fire = walking_r && (!walk_new || i_res_valid);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walking_r   <= 1'b0;
      upd_valid_r <= 1'b0;
    end else begin
      upd_valid_r <= walk_fire;
      if (hdr_fire) begin
        walking_r <= 1'b1;
      end else if (walk_fire && walk_last) begin
        walking_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (hdr_fire) begin
      walk_idx_r <= '0;
    end else if (walk_fire) begin
      walk_idx_r <= walk_idx_r + idx_t'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (walk_fire) begin
      upd_cyclic_r <= !(hdr_r.profile.ext && (walk_pos == pos_t'(FIELD_ORDER)));
      upd_sym_r <= walk_new ? in_data.sym : '0;
    end
  end

  // Scale by alpha^(b(n'-1-t)), so every lane multiplies by its constant alpha^j
  assign scaled = gf_mul(upd_sym_r, gf_alpha_pow(exp_r));

  always_ff @(posedge i_clk) begin
    if (hdr_fire) begin
      exp_r <= exp_scale(
          (in_hdr.profile.first_root == '1) ? '0 : in_hdr.profile.first_root,
          in_hdr.profile.check - chk_t'(1) - chk_t'(in_hdr.profile.ext)
      );
    end else if (upd_valid_r && upd_cyclic_r) begin
      exp_r <= gf_exp_add(exp_r, exp_step_r);
    end
  end

  // Run the syndrome lanes of the new symbols, cleared at the header
  /* verilator lint_off UNUSEDSIGNAL */
  // The merge register reads the lanes after the walk, so the next value goes unread here
  sym_t [CHK_MAX-1:0] horner_nxt;
  /* verilator lint_on UNUSEDSIGNAL */

  bth_synd_lanes u_synd_lanes (
      .i_clk     (i_clk),
      .i_clear   (hdr_fire),
      .i_update  (upd_valid_r),
      .i_cyclic  (upd_cyclic_r),
      .i_scaled  (scaled),
      .i_symbol  (upd_sym_r),
      .i_check   (hdr_r.profile.check),
      .o_synd    (horner_synd),
      .o_synd_nxt(horner_nxt)
  );

  // Keep every new symbol's reliability until it is placed
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      new_left_r <= '0;
    end else if (hdr_fire) begin
      new_left_r <= '0;
    end else begin
      for (int i = 0; i < CHK_MAX; i++) begin
        if (walk_fire && walk_new && (walk_idx_r == idx_t'(i))) begin
          new_left_r[i] <= 1'b1;
        end else if (extract && (pick_idx == idx_t'(i))) begin
          new_left_r[i] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (walk_fire && walk_new) begin
      new_rel_r[walk_idx_r] <= in_data.rel;
      new_sym_r[walk_idx_r] <= in_data.sym;
      new_source_r[walk_idx_r] <= old_lane_r;
    end
  end

  // Count the lanes of the last pass's held positions, which sat last in increasing position
  always_ff @(posedge i_clk) begin
    if (hdr_fire) begin
      old_lane_r <= idx_t'(in_hdr.profile.check - mask_count(in_hdr.profile.punct | in_hdr.mask));
    end else if (walk_fire && walk_old_held) begin
      old_lane_r <= old_lane_r + idx_t'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (hdr_fire) begin
      new_sum_r <= '0;
    end else if (walk_fire && walk_new) begin
      new_sum_r <= new_sum_r + rel_sum_t'(in_data.rel);
    end
  end

  // Place one new symbol a cycle once all have arrived: the most reliable, then the lowest
  always_comb begin
    for (int r = 0; r < BINS; r++) begin
      for (int i = 0; i < CHK_MAX; i++) begin
        bin[r][i] = new_left_r[i] && (new_rel_r[i] == rel_t'(r));
      end
    end
  end

  always_comb begin
    pick_rel = '0;
    for (int r = 0; r < BINS; r++) begin
      if (bin[r] != '0) begin
        pick_rel = rel_t'(r);
      end
    end
  end

  always_comb begin
    pick_idx = '0;
    for (int i = CHK_MAX - 1; i >= 0; i--) begin
      if (bin[pick_rel][i]) begin
        pick_idx = idx_t'(i);
      end
    end
  end

  assign extract = (state_r == ST_RUN) && (beats_left_r == '0) && (new_left_r != '0);

  always_ff @(posedge i_clk) begin
    if (hdr_fire) begin
      new_ptr_r  <= in_hdr.profile.check - mask_count(in_hdr.profile.punct | in_hdr.mask);
      held_ptr_r <= in_hdr.profile.check - mask_count(in_hdr.profile.punct);
    end else begin
      if (extract) begin
        new_ptr_r <= new_ptr_r + chk_t'(1);
      end
      if (walk_fire && walk_held) begin
        held_ptr_r <= held_ptr_r + chk_t'(1);
      end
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
      if (extract && (new_ptr_r == chk_t'(e))) begin
        build_tail_nxt[e] = first_pos_r + pos_t'(pick_idx);
        build_rel_nxt[e]  = pick_rel;
      end
      if (walk_fire && walk_held && (held_ptr_r == chk_t'(e))) begin
        build_tail_nxt[e] = walk_pos;
        build_rel_nxt[e]  = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (hdr_fire) begin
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
      if (extract && (new_ptr_r == chk_t'(e))) begin
        build_source_nxt[e]  = new_source_r[pick_idx];
        build_arrived_nxt[e] = 1'b1;
        build_value_nxt[e]   = new_sym_r[pick_idx];
      end
      if (walk_fire && walk_held && (held_ptr_r == chk_t'(e))) begin
        build_source_nxt[e] = old_lane_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (hdr_fire) begin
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

  // Report a failed or aborted resume on its own
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else if (load_outcome) begin
      out_valid_r <= 1'b1;
    end else if (i_out_ready) begin
      out_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_outcome) begin
      out_r <= out_outcome_beat(
          hdr_r.tag, outcome_of((aborted_r || abort_now) ? RES_ABORTED : RES_DATA_READ_ERR, '0));
    end
  end

  assign o_out_valid = out_valid_r;
  assign o_out = out_r;

  assign o_busy = (state_r != ST_IDLE) || tail_valid_r || capture_r || out_valid_r;

`ifndef SYNTHESIS
  localparam int unsigned TAIL_PAYLOAD_W = $bits(
      soft_req_t
  ) + CHK_MAX * (POS_W + REL_W) + CHK_W + REL_SUM_W + $bits(
      resume_lanes_t
  );

  logic [TAIL_PAYLOAD_W-1:0] tail_payload;

  assign tail_payload = {o_tail_req, o_tail, o_tail_rel, o_tail_count, o_rel_sum, o_resume};

  property p_tail_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
    (o_tail_valid && !i_tail_ready) |=> (o_tail_valid && $stable(
        tail_payload
    ));
  endproperty
  a_tail_stable :
  assert property (p_tail_stable);

  property p_out_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (o_out_valid && !i_out_ready) |=> (o_out_valid && $stable(
        o_out
    ));
  endproperty
  a_out_stable :
  assert property (p_out_stable);

  property p_sort_input_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
    (i_sort_valid && !o_sort_ready) |=> (i_sort_valid && $stable(
        i_sort_req
    ) && $stable(
        i_sort_tail
    ) && $stable(
        i_sort_tail_rel
    ) && $stable(
        i_sort_tail_count
    ) && $stable(
        i_sort_rel_sum
    ));
  endproperty
  a_sort_input_stable :
  assert property (p_sort_input_stable);

  property p_header_first;
    @(posedge i_clk) disable iff (!i_rst_n) ((state_r == ST_IDLE) && i_res_valid) |-> i_res.is_hdr;
  endproperty
  a_header_first :
  assert property (p_header_first);

  // One job at a time: no header inside a job
  property p_one_job;
    @(posedge i_clk) disable iff (!i_rst_n)
    (i_res_valid && o_res_ready && (state_r != ST_IDLE)) |-> !i_res.is_hdr;
  endproperty
  a_one_job :
  assert property (p_one_job);

  property p_resume_header;
    @(posedge i_clk) disable iff (!i_rst_n)
    hdr_fire |-> ((in_hdr.op == OP_RESUME) && (in_hdr.mask != '0) &&
        ((in_hdr.mask & in_hdr.profile.punct) == '0) &&
        (((in_hdr.mask | in_hdr.profile.punct) >> in_hdr.profile.check) == '0));
  endproperty
  a_resume_header :
  assert property (p_resume_header);

  property p_last_beat;
    @(posedge i_clk) disable iff (!i_rst_n)
    (walk_fire && walk_new) |-> (i_res.last == (beats_left_r == chk_t'(1)));
  endproperty
  a_last_beat :
  assert property (p_last_beat);

  property p_no_beat_outside_walk;
    @(posedge i_clk) disable iff (!i_rst_n)
    ((state_r != ST_IDLE) && !walking_r && i_res_valid) |-> i_res.is_hdr;
  endproperty
  a_no_beat_outside_walk :
  assert property (p_no_beat_outside_walk);

  property p_capture_context_only;
    @(posedge i_clk) disable iff (!i_rst_n) (capture_r && (capture_row_r == '0)) |-> $past(
        tail_fire && tail_has_ctx
    );
  endproperty
  a_capture_context_only :
  assert property (p_capture_context_only);

  property p_capture_holds_merge;
    @(posedge i_clk) disable iff (!i_rst_n) capture_r |-> (!o_sort_ready && !o_tail_valid &&
        $stable(
        capture_record
    ));
  endproperty
  a_capture_holds_merge :
  assert property (p_capture_holds_merge);

  // The lanes take a clear with an update as the first update of a word, so the header must
  // never meet a pending update
  property p_clear_without_update;
    @(posedge i_clk) disable iff (!i_rst_n) hdr_fire |-> !upd_valid_r;
  endproperty
  a_clear_without_update :
  assert property (p_clear_without_update);

  property p_resume_first;
    @(posedge i_clk) disable iff (!i_rst_n) resume_wait |-> !load_sort;
  endproperty
  a_resume_first :
  assert property (p_resume_first);

  // Every tail place is filled exactly when the request leaves
  property p_tail_complete;
    @(posedge i_clk) disable iff (!i_rst_n)
    load_resume |-> ((new_ptr_r == hdr_r.profile.check - mask_count(
        hdr_r.profile.punct
    )) && (held_ptr_r == hdr_r.profile.check) && (beats_left_r == '0));
  endproperty
  a_tail_complete :
  assert property (p_tail_complete);

  // A sort record takes no new symbol, and a resume places one for every beat
  property p_sort_lanes;
    @(posedge i_clk) disable iff (!i_rst_n) load_sort |=> (o_resume.arrived == '0);
  endproperty
  a_sort_lanes :
  assert property (p_sort_lanes);

  property p_resume_lanes;
    @(posedge i_clk) disable iff (!i_rst_n) load_resume |-> (mask_count(
        build_arrived_r
    ) == mask_count(
        hdr_r.mask
    ));
  endproperty
  a_resume_lanes :
  assert property (p_resume_lanes);

  property p_no_request_after_failure;
    @(posedge i_clk) disable iff (!i_rst_n) load_resume |-> !(err_r || aborted_r || abort_now);
  endproperty
  a_no_request_after_failure :
  assert property (p_no_request_after_failure);

  property p_extract_in_range;
    @(posedge i_clk) disable iff (!i_rst_n)
    extract |-> (new_ptr_r < hdr_r.profile.check - mask_count(
        hdr_r.profile.punct
    ));
  endproperty
  a_extract_in_range :
  assert property (p_extract_in_range);

  property p_busy;
    @(posedge i_clk) disable iff (!i_rst_n)
    (o_tail_valid || o_out_valid || capture_r || (state_r != ST_IDLE)) |-> o_busy;
  endproperty
  a_busy :
  assert property (p_busy);
`endif

endmodule
