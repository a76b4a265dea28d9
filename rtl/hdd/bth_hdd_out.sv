// Hard-path correction and output stage

module bth_hdd_out
  import bth_pkg::*;
  import bth_hdd_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_read_valid,
    output logic                         o_read_ready,
    input  read_job_t                    i_read,
    input  logic                         i_fix_valid,
    output logic                         o_fix_ready,
    input  fix_job_t                     i_fix,
    output logic                         o_rd_valid,
    input  logic                         i_rd_ready,
    output ws_rd_req_t                   o_rd,
    input  logic                         i_rd_rsp_valid,
    input  ws_row_data_t                 i_rd_rsp_data,
    output logic                         o_free_valid,
    output ws_slot_t                     o_free_slot,
    output logic                         o_soft_valid,
    input  logic                         i_soft_ready,
    output ws_slot_t                     o_soft_slot,
    output logic                         o_out_valid,
    input  logic                         i_out_ready,
    output out_beat_t                    o_out,
    output logic                         o_verdict_valid,
    input  logic                         i_verdict_ready,
    output hard_verdict_t                o_verdict,
    output ws_slot_t                     o_verdict_slot,
    input  logic          [NUM_TAGS-1:0] i_abort_tags,
    output logic                         o_busy
);

  typedef enum logic [2:0] {
    WR_IDLE,
    WR_DATA,
    WR_DRAIN,
    WR_OUTCOME,
    WR_SOFT
  } write_state_e;

  localparam int unsigned ROW_COUNT_W = WS_ROW_W + 1;
  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned JOB_DEPTH = 2;
  localparam int unsigned JOB_COUNT_W = $clog2(JOB_DEPTH + 1);
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  typedef sym_t [WS_ROW_SYMS-1:0] row_syms_t;
  typedef logic [ROW_COUNT_W-1:0] row_count_t;

  // Last row index of a word with k data symbols
  function automatic ws_row_t last_row(len_t k);
    return ws_row_t'((k - len_t'(1)) >> ROW_SYM_W);
  endfunction

  // Row reader
  logic                           reader_ready;
  logic                           job_valid;
  read_job_t                      job;
  logic         [JOB_COUNT_W-1:0] job_count;
  logic                           reader_idle;
  logic                           row_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // Reliabilities are not needed to correct the word
  ws_row_data_t                   row;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           row_pop;

  // Writer
  write_state_e                   state_r;
  fix_job_t                       cur_r;
  ws_row_t                        write_row_r;
  row_count_t                     rows_left_r;
  logic                           aborted_r;
  logic                           accept;
  logic                           abort_now;
  logic                           out_push_ready;
  logic                           data_push;
  logic                           outcome_push;
  logic                           soft_push;
  logic                           accept_abort;
  logic                           drained;
  logic                           last_data;
  out_count_t                     data_count;
  logic         [    FIX_MAX-1:0] fix_in_row;
  row_syms_t                      fix_value;
  row_syms_t                      data_syms;
  out_beat_t                      out_beat;
  outcome_t                       outcome;
  logic                           free_valid_r;
  ws_slot_t                       free_slot_r;
  logic         [OUT_COUNT_W-1:0] out_count;
  logic                           out_pop_valid;
  logic                           verdict_accept;
  logic                           resume_drained;

  // Queue the read jobs, which arrive as stage 2 starts each word
  bth_fifo #(
      .WIDTH($bits(read_job_t)),
      .DEPTH(JOB_DEPTH)
  ) u_job_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_read_valid),
      .o_push_ready(o_read_ready),
      .i_push_data (i_read),
      .o_pop_valid (job_valid),
      .i_pop_ready (reader_ready),
      .o_pop_data  (job),
      .o_count     (job_count)
  );

  bth_ws_reader #(
      .KEEP_REL(1'b0)
  ) u_reader (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start_valid (job_valid),
      .o_start_ready (reader_ready),
      .i_slot        (job.slot),
      .i_last        (last_row(job.k)),
      .i_stop        (1'b0),
      .o_rd_valid    (o_rd_valid),
      .i_rd_ready    (i_rd_ready),
      .o_rd          (o_rd),
      .i_rd_rsp_valid(i_rd_rsp_valid),
      .i_rd_rsp_data (i_rd_rsp_data),
      .o_row_valid   (row_valid),
      .i_row_pop     (row_pop),
      .o_row         (row),
      .o_idle        (reader_idle)
  );

  // Accept the next word as the previous outcome or soft request leaves
  assign o_fix_ready = i_rst_n && ((state_r == WR_IDLE) || outcome_push || soft_push) &&
      (!i_fix.resume || i_verdict_ready);
  assign accept = i_fix_valid && o_fix_ready;
  assign abort_now = i_abort_tags[cur_r.tag];
  assign accept_abort = i_abort_tags[i_fix.tag];
  assign drained = (rows_left_r == '0) || (row_pop && rows_left_r == row_count_t'(1));

  // Correct a whole row a beat: match the row first, then the symbol within it
  always_comb begin
    for (int f = 0; f < int'(FIX_MAX); f++) begin
      fix_in_row[f] = (fix_cnt_t'(f) < cur_r.fix_count) &&
          (cur_r.fix_pos[f][POS_W-1:ROW_SYM_W] == write_row_r);
    end
    for (int i = 0; i < int'(WS_ROW_SYMS); i++) begin
      fix_value[i] = '0;
      for (int f = 0; f < int'(FIX_MAX); f++) begin
        if (fix_in_row[f] && (cur_r.fix_pos[f][ROW_SYM_W-1:0] == ROW_SYM_W'(i))) begin
          fix_value[i] = fix_value[i] | cur_r.fix_val[f];
        end
      end
    end
  end

  // The last data row may hold check symbols too, which are sent as zero and not counted
  assign last_data = write_row_r == last_row(cur_r.k);
  assign data_count = last_data ? out_count_t'(cur_r.k - len_t'({last_row(
      cur_r.k
  ), ROW_SYM_W'(0)})) : out_count_t'(OUT_SYMS);

  always_comb begin
    for (int i = 0; i < int'(WS_ROW_SYMS); i++) begin
      data_syms[i] = (out_count_t'(i) < data_count) ? (row.sym[i] ^ fix_value[i]) : '0;
    end
  end

  // Emit data and outcome beats
  assign data_push = (state_r == WR_DATA) && !abort_now && row_valid && out_push_ready;
  assign outcome_push = (state_r == WR_OUTCOME) && out_push_ready;

  // Offer a soft word only after its rows have drained, so that no read of its slot is left
  // when the soft path frees it
  assign soft_push = (state_r == WR_SOFT) && i_soft_ready;
  assign o_soft_valid = i_rst_n && (state_r == WR_SOFT);
  assign o_soft_slot = cur_r.slot;

  // Pop each row as its last symbol leaves, and drop the rows of a failed or aborted word
  assign row_pop = data_push || ((state_r == WR_DRAIN) && row_valid);

  always_comb begin
    outcome = outcome_of(RES_ABORTED, '0);
    if (!aborted_r && !abort_now) begin
      outcome.result   = cur_r.result;
      outcome.errors   = cur_r.errors;
      outcome.erasures = cur_r.erasures;
    end
  end

  assign out_beat = outcome_push ? out_outcome_beat(
      cur_r.tag, outcome
  ) : out_data_row(
      cur_r.tag, data_syms, data_count
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r   <= WR_IDLE;
      aborted_r <= 1'b0;
    end else begin
      unique case (state_r)
        WR_IDLE: ;
        WR_DATA: begin
          if (abort_now) begin
            state_r   <= WR_DRAIN;
            aborted_r <= 1'b1;
          end else if (data_push && last_data) begin
            state_r <= WR_OUTCOME;
          end
        end
        WR_DRAIN: begin
          // An aborted soft word completes here instead
          if (resume_drained) begin
            state_r <= WR_IDLE;
          end else if (drained && cur_r.to_soft && !abort_now) begin
            state_r <= WR_SOFT;
          end else if (drained) begin
            state_r   <= WR_OUTCOME;
            aborted_r <= cur_r.to_soft;
          end
        end
        WR_OUTCOME: begin
          if (outcome_push) begin
            state_r   <= WR_IDLE;
            aborted_r <= 1'b0;
          end
        end
        WR_SOFT: begin
          if (soft_push) begin
            state_r <= WR_IDLE;
          end
        end
        default: state_r <= WR_IDLE;
      endcase
      if (accept) begin
        aborted_r <= 1'b0;
        if (i_fix.has_data) begin
          state_r <= WR_DATA;
        end else if (i_fix.fetched) begin
          state_r <= WR_DRAIN;
        end else if (i_fix.to_soft && !accept_abort) begin
          state_r <= WR_SOFT;
        end else if (i_fix.resume) begin
          state_r <= WR_IDLE;
        end else begin
          state_r   <= WR_OUTCOME;
          aborted_r <= i_fix.to_soft;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      cur_r <= i_fix;
      write_row_r <= '0;
      rows_left_r <= i_fix.fetched ? row_count_t'(last_row(i_fix.k)) + row_count_t'(1) : '0;
    end else begin
      if (data_push) begin
        write_row_r <= write_row_r + ws_row_t'(1);
      end
      if (row_pop) begin
        rows_left_r <= rows_left_r - row_count_t'(1);
      end
    end
  end

  // Tell the soft side at once whether the hard path completes a RESUME. A failed one writes
  // nothing, and its rows drain behind the verdict, which does no harm because the soft pass only
  // reads the same slot.
  assign verdict_accept = accept && i_fix.resume;
  assign resume_drained = (state_r == WR_DRAIN) && drained && cur_r.resume && !cur_r.has_data;

  assign o_verdict_valid = verdict_accept;
  assign o_verdict = '{tag: i_fix.tag, ok: i_fix.has_data};
  assign o_verdict_slot = i_fix.slot;

  // Output beats through a two-entry buffer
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

  // Free the slot with the outcome, after every row of the word has come back. A word handed
  // to the soft path keeps its slot.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_valid_r <= 1'b0;
    end else begin
      free_valid_r <= outcome_push;
    end
  end

  always_ff @(posedge i_clk) begin
    if (outcome_push) begin
      free_slot_r <= cur_r.slot;
    end
  end

  assign o_free_valid = i_rst_n && free_valid_r;
  assign o_free_slot = free_slot_r;

  assign o_busy = (state_r != WR_IDLE) || !reader_idle || (job_count != '0) || (out_count != '0) ||
      free_valid_r;

`ifndef SYNTHESIS
  property p_out_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (o_out_valid && !i_out_ready) |=> (o_out_valid && $stable(
        o_out
    ));
  endproperty
  a_out_stable :
  assert property (p_out_stable);

  property p_write_in_order;
    @(posedge i_clk) disable iff (!i_rst_n) data_push |-> (write_row_r <= last_row(
        cur_r.k
    ));
  endproperty
  a_write_in_order :
  assert property (p_write_in_order);

  property p_no_data_after_failure;
    @(posedge i_clk) disable iff (!i_rst_n) data_push |-> (cur_r.has_data && !aborted_r);
  endproperty
  a_no_data_after_failure :
  assert property (p_no_data_after_failure);

  property p_rows_match_word;
    @(posedge i_clk) disable iff (!i_rst_n) data_push |-> (rows_left_r != '0);
  endproperty
  a_rows_match_word :
  assert property (p_rows_match_word);

  property p_idle_not_aborted;
    @(posedge i_clk) disable iff (!i_rst_n) (state_r == WR_IDLE) |-> !aborted_r;
  endproperty
  a_idle_not_aborted :
  assert property (p_idle_not_aborted);

  property p_soft_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (o_soft_valid && !i_soft_ready) |=> (o_soft_valid && $stable(
        o_soft_slot
    ));
  endproperty
  a_soft_stable :
  assert property (p_soft_stable);

  property p_drain_fetched;
    @(posedge i_clk) disable iff (!i_rst_n) (state_r == WR_DRAIN) |-> cur_r.fetched;
  endproperty
  a_drain_fetched :
  assert property (p_drain_fetched);

  property p_soft_after_rows;
    @(posedge i_clk) disable iff (!i_rst_n) o_soft_valid |-> (rows_left_r == '0 && cur_r.to_soft);
  endproperty
  a_soft_after_rows :
  assert property (p_soft_after_rows);

  property p_resume_not_soft;
    @(posedge i_clk) disable iff (!i_rst_n) (i_fix_valid && i_fix.resume) |-> !i_fix.to_soft;
  endproperty
  a_resume_not_soft :
  assert property (p_resume_not_soft);

  property p_failed_resume_silent;
    @(posedge i_clk) disable iff (!i_rst_n) outcome_push |-> !(cur_r.resume && !cur_r.has_data);
  endproperty
  a_failed_resume_silent :
  assert property (p_failed_resume_silent);

  property p_outcome_after_rows;
    @(posedge i_clk) disable iff (!i_rst_n) outcome_push |-> (rows_left_r == '0);
  endproperty
  a_outcome_after_rows :
  assert property (p_outcome_after_rows);
`endif

endmodule
