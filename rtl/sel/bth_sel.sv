// Soft decision selection

module bth_sel
  import bth_pkg::*;
  import bth_gmd_pkg::*;
  import bth_sel_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_hdr_valid,
    output logic                         o_hdr_ready,
    input  gmd_hdr_t                     i_hdr,
    input  logic                         i_tail_valid,
    output logic                         o_tail_ready,
    input  gmd_tail_cp_t                 i_tail,
    input  logic                         i_body_valid,
    output logic                         o_body_ready,
    input  gmd_body_cp_t                 i_body,
    input  logic                         i_end_valid,
    output logic                         o_end_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // The step and checkpoint counts of the end beat are not needed here
    input  gmd_end_t                     i_end,
    /* verilator lint_on UNUSEDSIGNAL */
    input  gmd_start_t                   i_start_row,
    output logic                         o_rd_valid,
    input  logic                         i_rd_ready,
    output ws_rd_req_t                   o_rd,
    input  logic                         i_rd_rsp_valid,
    input  ws_row_data_t                 i_rd_rsp_data,
    output logic                         o_free_valid,
    output ws_slot_t                     o_free_slot,
    output logic                         o_out_valid,
    input  logic                         i_out_ready,
    output out_beat_t                    o_out,
    input  logic                         i_verdict_valid,
    output logic                         o_verdict_ready,
    input  hard_verdict_t                i_verdict,
    input  logic          [NUM_TAGS-1:0] i_abort_tags,
    output logic                         o_busy
);

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_PASS,
    ST_SCORE,
    ST_CHOOSE,
    ST_RANK,
    ST_PICK,
    ST_FIX,
    ST_RELEASE,
    ST_WRITE,
    ST_OUTCOME,
    ST_DRAIN,
    ST_VERDICT
  } state_e;

  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned ROW_SYM_W = $clog2(WS_ROW_SYMS);

  state_e state_r;
  result_e result_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // Queue and mask fields of the job header are not needed here
  gmd_hdr_t hdr_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic aborted_r;
  logic end_taken_r;
  logic abort_now;
  logic take_hdr;
  logic take_end;
  logic drain_sink;

  assign o_hdr_ready = i_rst_n && (state_r == ST_IDLE);
  assign take_hdr = i_hdr_valid && o_hdr_ready;
  assign abort_now = i_abort_tags[hdr_r.hdr.tag];

  always_ff @(posedge i_clk) begin
    if (take_hdr) begin
      hdr_r <= i_hdr;
    end
  end

  // A RESUME with policy 0 or 1 waits for its hard verdict before any output. Verdicts arrive in
  // pass order. An ok verdict means the hard path has completed the job, and the pass is dropped.
  logic hard_r;
  logic verdict_taken_r;
  logic verdict_wait;
  logic verdict_take;
  logic verdict_drop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hard_r <= 1'b0;
    end else if (take_hdr) begin
      hard_r <= (i_hdr.hdr.op == OP_RESUME) && (i_hdr.hdr.profile.policy != POLICY_SOFT_ALWAYS);
    end
  end

  assign verdict_wait = hard_r && !verdict_taken_r;
  assign verdict_take = verdict_wait && i_verdict_valid && (((state_r == ST_RELEASE) && take_end &&
      !abort_now) || ((state_r == ST_VERDICT) && !abort_now) || (state_r == ST_OUTCOME));
  assign verdict_drop = verdict_take && i_verdict.ok;
  assign o_verdict_ready = i_rst_n && verdict_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || take_hdr) begin
      verdict_taken_r <= 1'b0;
    end else if (verdict_take) begin
      verdict_taken_r <= 1'b1;
    end
  end

  // Queue region of the pass: its context, or the shared region
  logic    holds;
  region_t region_r;

  assign holds = holds_context(hdr_r.hdr);

  always_ff @(posedge i_clk) begin
    if (take_hdr) begin
      region_r <= holds_context(i_hdr.hdr) ? region_t'(i_hdr.hdr.ctx) : region_t'(SHARED_REGION);
    end
  end

  // Pass constants
  len_t cyclic_n;
  len_t data_n;
  sym_t location_base_r;
  ws_row_t data_last_r;

  assign cyclic_n = cyclic_len(hdr_r.hdr.profile.n, hdr_r.hdr.profile.ext);
  assign data_n   = data_len(hdr_r.hdr.profile.n, hdr_r.hdr.profile.check);

  always_ff @(posedge i_clk) begin
    location_base_r <= bth_gf_pkg::gf_alpha_pow(sym_t'(len_t'(N_MAX) - cyclic_n));
    data_last_r <= ws_row_t'((data_n - len_t'(1)) >> ROW_SYM_W);
  end

  // Word store rows: reliabilities during the pass, symbols for the write-out
  logic         rows_start;
  logic         rows_start_ready;
  ws_row_t      rows_last;
  logic         rows_stop;
  logic         row_valid;
  logic         row_pop;
  ws_row_data_t row;
  logic         rows_idle;
  logic         score_row_pop;
  logic         write_row_pop;

  // Start the write-out rows at the end of the pass, or at the verdict of a pass that waits for one
  assign rows_start = take_hdr || ((result_r == RES_CORRECTED_SOFT) && !abort_now &&
      (((state_r == ST_RELEASE) && take_end && (!hard_r || (verdict_take && !verdict_drop))) ||
       ((state_r == ST_VERDICT) && verdict_take && !verdict_drop)));
  assign rows_last = take_hdr ? ws_row_t'((i_hdr.hdr.profile.n - len_t'(1)) >> ROW_SYM_W) :
      data_last_r;
  assign rows_stop = !((state_r == ST_PASS) || (state_r == ST_WRITE)) || abort_now;
  assign row_pop = (state_r == ST_PASS) ? score_row_pop :
      (state_r == ST_WRITE) ? write_row_pop : 1'b1;

  bth_ws_reader u_rows (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start_valid (rows_start),
      .o_start_ready (rows_start_ready),
      .i_slot        (take_hdr ? i_hdr.slot : hdr_r.slot),
      .i_last        (rows_last),
      .i_stop        (rows_stop && !rows_start),
      .o_rd_valid    (o_rd_valid),
      .i_rd_ready    (i_rd_ready),
      .o_rd          (o_rd),
      .i_rd_rsp_valid(i_rd_rsp_valid),
      .i_rd_rsp_data (i_rd_rsp_data),
      .o_row_valid   (row_valid),
      .i_row_pop     (row_pop),
      .o_row         (row),
      .o_idle        (rows_idle)
  );

  // Scoring
  logic                          score_active;
  logic                          score_tail_ready;
  logic                          score_body_ready;
  logic                          score_idle;
  score_vec_t                    score;
  logic                          load_pending;
  logic                          load_valid;
  cand_idx_t                     load_cand;
  head_part_t                    load_head;
  logic                          table_wr_enable;
  table_addr_t                   table_wr_addr;
  table_row_t                    table_wr_data;
  logic        [QUEUE_BANKS-1:0] queue_wr_enable;
  queue_addr_t [QUEUE_BANKS-1:0] queue_wr_addr;
  root_pair_t                    queue_wr_data;

  assign score_active = state_r == ST_PASS;

  bth_sel_score u_score (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_clear          (take_hdr),
      .i_active         (score_active),
      .i_check          (hdr_r.hdr.profile.check),
      .i_m_max          (hdr_r.m_max),
      .i_base_cps       (hdr_r.base_cps),
      .i_last_row       (body_row_t'((hdr_r.hdr.profile.n - len_t'(1)) >> LANE_W)),
      .i_last_ws_row    (ws_row_t'((hdr_r.hdr.profile.n - len_t'(1)) >> ROW_SYM_W)),
      .i_tail_rel       (hdr_r.tail_rel),
      .i_tail_valid     (i_tail_valid),
      .o_tail_ready     (score_tail_ready),
      .i_tail           (i_tail),
      .i_body_valid     (i_body_valid),
      .o_body_ready     (score_body_ready),
      .i_body           (i_body),
      .i_load_pending   (load_pending),
      .i_load_valid     (load_valid),
      .i_load_cand      (load_cand),
      .i_load_head      (load_head),
      .i_row_valid      (row_valid),
      .o_row_pop        (score_row_pop),
      .i_row            (row),
      .o_table_wr_enable(table_wr_enable),
      .o_table_wr_addr  (table_wr_addr),
      .o_table_wr_data  (table_wr_data),
      .o_queue_wr_enable(queue_wr_enable),
      .o_queue_wr_addr  (queue_wr_addr),
      .o_queue_wr_data  (queue_wr_data),
      .o_score          (score),
      .o_idle           (score_idle)
  );

  // Sink the rest of an aborted pass. The sink closes once the end beat is taken, because the
  // engine offers the next pass's beats from then on, before this unit takes its header.
  assign drain_sink = i_rst_n && (state_r == ST_DRAIN) && !end_taken_r;
  assign o_tail_ready = drain_sink || score_tail_ready;
  assign o_body_ready = drain_sink || score_body_ready;

  // Candidate table and head-root queue
  logic        table_rd_enable;
  table_addr_t table_rd_addr;
  table_row_t  table_rd_data;
  logic        queue_rd_enable;
  queue_addr_t queue_rd_addr;
  root_pair_t  queue_rd_data;

  bth_ram_tp #(
      .DEPTH(TABLE_DEPTH),
      .WIDTH($bits(table_row_t))
  ) u_table (
      .i_clk      (i_clk),
      .i_wr_enable(table_wr_enable),
      .i_wr_addr  (table_wr_addr),
      .i_wr_data  (table_wr_data),
      .i_rd_enable(table_rd_enable),
      .i_rd_addr  (table_rd_addr),
      .o_rd_data  (table_rd_data)
  );

  // Roots are written while the beats are scored and read only once they are all in, so each
  // bank needs a single port. Even queue places go to bank 0, odd ones to bank 1.
  for (genvar b = 0; b < int'(QUEUE_BANKS); b++) begin : g_queue
    queue_ram_addr_t queue_addr;

    assign queue_addr = queue_wr_enable[b] ? {region_r, queue_wr_addr[b]} :
        {region_r, queue_rd_addr};

    bth_ram_sp #(
        .DEPTH(QUEUE_RAM_DEPTH),
        .WIDTH($bits(root_t))
    ) u_queue (
        .i_clk   (i_clk),
        .i_enable(queue_wr_enable[b] || queue_rd_enable),
        .i_write (queue_wr_enable[b]),
        .i_addr  (queue_addr),
        .i_wdata (queue_wr_data[b]),
        .o_rdata (queue_rd_data[b])
    );
  end

  // Head part summary of the context. A RESUME loads its old candidates from it, and a pass
  // that holds its context stores them behind the end beat, before its outcome can leave.
  logic store_start;
  logic store_busy;

  assign store_start = (state_r == ST_PASS) && !abort_now && i_end_valid && score_idle &&
      !i_end.aborted && holds;

  bth_sel_summary u_summary (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_take        (take_hdr),
      .i_base_cps    (i_hdr.base_cps),
      .i_ctx         (hdr_r.hdr.ctx),
      .i_store       (store_start),
      .i_abort       (abort_now),
      .i_score       (score),
      .o_load_pending(load_pending),
      .o_load_valid  (load_valid),
      .o_load_cand   (load_cand),
      .o_load_head   (load_head),
      .o_store_busy  (store_busy)
  );

  // Distances and choice of the next candidate
  logic       found;
  cand_idx_t  best;
  gd_t        best_gd;
  logic       pick_fits;
  logic       fix_start;
  logic       fix_done;
  logic       fix_pass;
  logic       fix_idle;
  fix_count_t fix_count;
  fix_list_t  fix_list;

  bth_sel_choose u_choose (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_n      (hdr_r.hdr.profile.n),
      .i_check  (hdr_r.hdr.profile.check),
      .i_accept (hdr_r.hdr.profile.accept),
      .i_rel_sum(hdr_r.rel_sum),
      .i_score  (score),
      .i_fill   (state_r == ST_SCORE),
      .i_rank   (state_r == ST_RANK),
      .i_pick   (state_r == ST_PICK),
      .o_found  (found),
      .o_best   (best),
      .o_best_gd(best_gd),
      .o_fits   (pick_fits)
  );

  assign fix_start = (state_r == ST_PICK) && found && pick_fits && !abort_now;

  // Values and check of the chosen candidate
  bth_sel_fix u_fix (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_start          (fix_start),
      .i_cand           (best),
      .i_changed        (score[best].changed),
      .i_head_roots     (score[best].head_roots),
      .i_check          (hdr_r.hdr.profile.check),
      .i_ext            (hdr_r.hdr.profile.ext),
      .i_cyclic_n       (cyclic_n),
      .i_first_root     (hdr_r.hdr.profile.first_root),
      .i_location_base  (location_base_r),
      .i_synd           (hdr_r.synd),
      .i_tail           (hdr_r.tail),
      .i_start_row      (i_start_row),
      .o_table_rd_enable(table_rd_enable),
      .o_table_rd_addr  (table_rd_addr),
      .i_table_rd_data  (table_rd_data),
      .o_queue_rd_enable(queue_rd_enable),
      .o_queue_rd_addr  (queue_rd_addr),
      .i_queue_rd_data  (queue_rd_data),
      .o_done           (fix_done),
      .o_pass           (fix_pass),
      .o_idle           (fix_idle),
      .o_count          (fix_count),
      .o_list           (fix_list)
  );

  // Release the end beat once the starting row is no longer read
  assign o_end_ready = i_rst_n && (((state_r == ST_RELEASE) && rows_idle && !row_valid) ||
      ((state_r == ST_DRAIN) && !end_taken_r));
  assign take_end = i_end_valid && o_end_ready;

  // Write-out, one word store row a beat with its corrections applied
  ws_row_t                      write_row_r;
  logic                         out_push_ready;
  logic                         data_push;
  logic                         outcome_push;
  logic                         last_data;
  out_count_t                   last_count;
  out_count_t                   data_count;
  logic       [    FIX_MAX-1:0] fix_in_row;
  sym_t       [   OUT_SYMS-1:0] fix_value;
  sym_t       [   OUT_SYMS-1:0] data_syms;
  outcome_t                     outcome;
  out_beat_t                    out_beat;
  logic                         out_pop_valid;
  logic       [OUT_COUNT_W-1:0] out_count;

  // Match the row first, then the symbol within it
  always_comb begin
    for (int f = 0; f < int'(FIX_MAX); f++) begin
      fix_in_row[f] = (fix_count_t'(f) < fix_count) &&
          (fix_list[f].pos[POS_W-1:ROW_SYM_W] == write_row_r);
    end
    for (int i = 0; i < int'(OUT_SYMS); i++) begin
      fix_value[i] = '0;
      for (int f = 0; f < int'(FIX_MAX); f++) begin
        if (fix_in_row[f] && (fix_list[f].pos[ROW_SYM_W-1:0] == ROW_SYM_W'(i))) begin
          fix_value[i] = fix_value[i] | fix_list[f].value;
        end
      end
    end
  end

  // The last data row may hold check symbols too, which are sent as zero and not counted
  assign last_data  = write_row_r == data_last_r;
  assign last_count = out_count_t'(data_n - len_t'({data_last_r, ROW_SYM_W'(0)}));
  assign data_count = last_data ? last_count : out_count_t'(OUT_SYMS);

  always_comb begin
    for (int i = 0; i < int'(OUT_SYMS); i++) begin
      data_syms[i] = (out_count_t'(i) < data_count) ? (row.sym[i] ^ fix_value[i]) : '0;
    end
  end

  assign data_push = (state_r == ST_WRITE) && !abort_now && row_valid && out_push_ready;
  assign write_row_pop = data_push;
  assign outcome_push = (state_r == ST_OUTCOME) && !verdict_wait && out_push_ready && rows_idle &&
      !row_valid;

  // A job that may park parks when no candidate is accepted and a position is still held back
  logic may_park;

  assign may_park = holds && (hdr_r.held != '0);

  always_comb begin
    outcome = outcome_of(RES_ABORTED, '0);
    if (!aborted_r && !abort_now) begin
      outcome.result = result_r;
      outcome.soft_path = 1'b1;
      outcome.parked = result_r == RES_FAILED_PARKED;
      if (result_r == RES_CORRECTED_SOFT) begin
        outcome.errors = 8'(score[best].degree);
        outcome.erasures = 8'(hdr_r.hdr.profile.check) - 8'({best, 1'b0});
        outcome.gd = best_gd;
      end
    end
  end

  assign out_beat = outcome_push ? out_outcome_beat(
      hdr_r.hdr.tag, outcome
  ) : out_data_row(
      hdr_r.hdr.tag, data_syms, data_count
  );

  bth_fifo #(
      .WIDTH($bits(out_beat_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(data_push || outcome_push),
      .o_push_ready(out_push_ready),
      .i_push_data (out_beat),
      .o_pop_valid (out_pop_valid),
      .i_pop_ready (i_out_ready),
      .o_pop_data  (o_out),
      .o_count     (out_count)
  );

  assign o_out_valid = i_rst_n && out_pop_valid;

  always_ff @(posedge i_clk) begin
    if (rows_start) begin
      write_row_r <= '0;
    end else if (data_push) begin
      write_row_r <= write_row_r + ws_row_t'(1);
    end
  end

  // Sequence the pass
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      aborted_r <= 1'b0;
      end_taken_r <= 1'b0;
      result_r <= RES_FAILED;
    end else begin
      unique case (state_r)
        ST_IDLE: begin
          if (take_hdr) begin
            aborted_r <= i_abort_tags[i_hdr.hdr.tag];
            end_taken_r <= 1'b0;
            state_r <= i_abort_tags[i_hdr.hdr.tag] ? ST_DRAIN : ST_PASS;
          end
        end
        ST_PASS: begin
          if (abort_now) begin
            aborted_r <= 1'b1;
            state_r   <= ST_DRAIN;
          end else if (i_end_valid && score_idle) begin
            if (i_end.aborted) begin
              aborted_r <= 1'b1;
              state_r   <= ST_DRAIN;
            end else begin
              state_r <= ST_SCORE;
            end
          end
        end
        ST_SCORE: begin
          if (abort_now) begin
            aborted_r <= 1'b1;
            state_r   <= ST_DRAIN;
          end else begin
            state_r <= ST_CHOOSE;
          end
        end
        ST_CHOOSE: begin
          if (abort_now) begin
            aborted_r <= 1'b1;
            state_r   <= ST_DRAIN;
          end else begin
            state_r <= ST_RANK;
          end
        end
        ST_RANK: begin
          if (abort_now) begin
            aborted_r <= 1'b1;
            state_r   <= ST_DRAIN;
          end else begin
            state_r <= ST_PICK;
          end
        end
        ST_PICK: begin
          if (abort_now) begin
            aborted_r <= 1'b1;
            state_r   <= ST_DRAIN;
          end else if (!found) begin
            result_r <= may_park ? RES_FAILED_PARKED : RES_FAILED;
            state_r  <= ST_RELEASE;
          end else if (pick_fits) begin
            state_r <= ST_FIX;
          end else begin
            state_r <= ST_CHOOSE;
          end
        end
        ST_FIX: begin
          if (abort_now) begin
            aborted_r <= 1'b1;
            state_r   <= ST_DRAIN;
          end else if (fix_done) begin
            if (fix_pass) begin
              result_r <= RES_CORRECTED_SOFT;
              state_r  <= ST_RELEASE;
            end else begin
              state_r <= ST_CHOOSE;
            end
          end
        end
        ST_RELEASE: begin
          if (take_end) begin
            end_taken_r <= 1'b1;
            if (abort_now) begin
              aborted_r <= 1'b1;
              state_r   <= ST_DRAIN;
            end else if (verdict_drop) begin
              state_r <= ST_IDLE;
            end else if (hard_r && !verdict_take) begin
              state_r <= ST_VERDICT;
            end else begin
              state_r <= (result_r == RES_CORRECTED_SOFT) ? ST_WRITE : ST_OUTCOME;
            end
          end else if (abort_now) begin
            aborted_r <= 1'b1;
            state_r   <= ST_DRAIN;
          end
        end
        ST_WRITE: begin
          if (abort_now) begin
            aborted_r <= 1'b1;
            state_r   <= ST_DRAIN;
          end else if (data_push && last_data) begin
            state_r <= ST_OUTCOME;
          end
        end
        ST_VERDICT: begin
          if (abort_now) begin
            aborted_r <= 1'b1;
            state_r   <= ST_DRAIN;
          end else if (verdict_drop) begin
            state_r <= ST_IDLE;
          end else if (verdict_take) begin
            state_r <= (result_r == RES_CORRECTED_SOFT) ? ST_WRITE : ST_OUTCOME;
          end
        end
        ST_OUTCOME: begin
          if (outcome_push || verdict_drop) begin
            state_r <= ST_IDLE;
          end
        end
        ST_DRAIN: begin
          if (take_end) begin
            end_taken_r <= 1'b1;
          end
          if ((end_taken_r || take_end) && score_idle && fix_idle && rows_idle && !row_valid) begin
            state_r <= ST_OUTCOME;
          end
        end
        default: state_r <= ST_IDLE;
      endcase
    end
  end

  // Free the slot once, with the outcome
  logic free_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_valid_r <= 1'b0;
    end else begin
      free_valid_r <= outcome_push;
    end
  end

  always_ff @(posedge i_clk) begin
    if (outcome_push) begin
      o_free_slot <= hdr_r.slot;
    end
  end

  assign o_free_valid = i_rst_n && free_valid_r;
  assign o_busy = (state_r != ST_IDLE) || (out_count != '0) || free_valid_r;

`ifndef SYNTHESIS
  property p_out_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (o_out_valid && !i_out_ready) |=> (o_out_valid && $stable(
        o_out
    ));
  endproperty
  a_out_stable :
  assert property (p_out_stable);

  property p_data_after_check;
    @(posedge i_clk) disable iff (!i_rst_n) data_push |-> (result_r == RES_CORRECTED_SOFT) && !aborted_r;
  endproperty
  a_data_after_check :
  assert property (p_data_after_check);

  property p_rows_start_idle;
    @(posedge i_clk) disable iff (!i_rst_n) rows_start |-> (rows_start_ready && rows_idle);
  endproperty
  a_rows_start_idle :
  assert property (p_rows_start_idle);

  property p_one_pass;
    @(posedge i_clk) disable iff (!i_rst_n) take_hdr |-> (score_idle && fix_idle && rows_idle);
  endproperty
  a_one_pass :
  assert property (p_one_pass);

  property p_end_last;
    @(posedge i_clk) disable iff (!i_rst_n) take_end |-> !i_tail_valid && !i_body_valid;
  endproperty
  a_end_last :
  assert property (p_end_last);

  property p_no_beats_after_end;
    @(posedge i_clk) disable iff (!i_rst_n)
    end_taken_r && (state_r != ST_IDLE) |-> !(i_tail_valid && o_tail_ready) && !(i_body_valid && o_body_ready);
  endproperty
  a_no_beats_after_end :
  assert property (p_no_beats_after_end);

  logic freed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || take_hdr) begin
      freed_r <= 1'b0;
    end else if (free_valid_r) begin
      freed_r <= 1'b1;
    end
  end

  property p_free_once;
    @(posedge i_clk) disable iff (!i_rst_n) free_valid_r |-> !freed_r;
  endproperty
  a_free_once :
  assert property (p_free_once);

  property p_free_after_reads;
    @(posedge i_clk) disable iff (!i_rst_n) outcome_push |-> rows_idle;
  endproperty
  a_free_after_reads :
  assert property (p_free_after_reads);

  property p_outcome_once;
    @(posedge i_clk) disable iff (!i_rst_n) outcome_push |=> (state_r == ST_IDLE);
  endproperty
  a_outcome_once :
  assert property (p_outcome_once);

  property p_start_row_held;
    @(posedge i_clk) disable iff (!i_rst_n)
    (state_r inside {ST_PASS, ST_SCORE, ST_CHOOSE, ST_RANK, ST_PICK, ST_FIX}) |=> $stable(
        i_start_row
    );
  endproperty
  a_start_row_held :
  assert property (p_start_row_held);

  property p_parked_only_if_held;
    @(posedge i_clk) disable iff (!i_rst_n) (outcome_push && outcome.parked) |-> (hdr_r.held != '0);
  endproperty
  a_parked_only_if_held :
  assert property (p_parked_only_if_held);

  property p_queue_one_access;
    @(posedge i_clk) disable iff (!i_rst_n) !((queue_wr_enable != '0) && queue_rd_enable);
  endproperty
  a_queue_one_access :
  assert property (p_queue_one_access);

  property p_store_before_outcome;
    @(posedge i_clk) disable iff (!i_rst_n) store_busy |-> !outcome_push && !take_hdr;
  endproperty
  a_store_before_outcome :
  assert property (p_store_before_outcome);

  property p_old_only_resume;
    @(posedge i_clk) disable iff (!i_rst_n) take_hdr && (i_hdr.base_cps != '0) |-> (i_hdr.hdr.op == OP_RESUME);
  endproperty
  a_old_only_resume :
  assert property (p_old_only_resume);

  property p_write_in_order;
    @(posedge i_clk) disable iff (!i_rst_n) data_push |-> (write_row_r <= data_last_r);
  endproperty
  a_write_in_order :
  assert property (p_write_in_order);

  property p_row_count;
    @(posedge i_clk) disable iff (!i_rst_n)
    data_push |-> (data_count != '0) && (data_count <= out_count_t'(OUT_SYMS));
  endproperty
  a_row_count :
  assert property (p_row_count);

  property p_output_after_verdict;
    @(posedge i_clk) disable iff (!i_rst_n) (data_push || outcome_push) |-> !verdict_wait;
  endproperty
  a_output_after_verdict :
  assert property (p_output_after_verdict);

  property p_verdict_in_order;
    @(posedge i_clk) disable iff (!i_rst_n) verdict_take |-> (i_verdict.tag == hdr_r.hdr.tag);
  endproperty
  a_verdict_in_order :
  assert property (p_verdict_in_order);

  property p_verdict_only_hard;
    @(posedge i_clk) disable iff (!i_rst_n) verdict_take |-> hard_r && rows_idle && !row_valid;
  endproperty
  a_verdict_only_hard :
  assert property (p_verdict_only_hard);

  property p_choose_stages;
    @(posedge i_clk) disable iff (!i_rst_n)
    (state_r == ST_CHOOSE) |=> (state_r inside {ST_RANK, ST_DRAIN});
  endproperty
  a_choose_stages :
  assert property (p_choose_stages);
`endif

endmodule
