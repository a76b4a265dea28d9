// Body rows

module bth_gmd_body
  import bth_pkg::*;
  import bth_gmd_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_begin,
    input  logic                       i_load,
    input  logic                       i_start,
    input  logic                       i_resume,
    input  logic                       i_keep,
    input  ctx_t                       i_ctx,
    input  len_t                       i_n,
    input  logic                       i_ext,
    input  chk_t                       i_check,
    input  pos_t         [CHK_MAX-1:0] i_tail,
    input  step_count_t                i_steps,
    input  cp_count_t                  i_cp_count,
    input  step_count_t                i_first_step,
    input  cp_count_t                  i_first_cp,
    input  logic                       i_stop,
    output step_idx_t                  o_script_index,
    input  step_t        [        1:0] i_script,
    output cp_idx_t                    o_cp_index,
    input  checkpoint_t                i_cp,
    input  step_count_t                i_next_cp_steps,
    output logic                       o_out_valid,
    input  logic                       i_out_ready,
    output gmd_body_cp_t               o_out,
    output logic                       o_busy,
    output logic                       o_bank_busy,
    output logic                       o_done,
    output logic                       o_stopped
);

  localparam int unsigned SETS = 2;
  localparam int unsigned ROW_POS_W = N_W;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_LOAD,
    ST_ROW
  } state_e;

  typedef logic [ROW_POS_W-1:0] row_pos_t;

  state_e state_r;

  // Rows of the word and the location of its first position
  len_t cyclic_n;
  body_row_t last_row;
  sym_t first_location;

  assign cyclic_n = cyclic_len(i_n, i_ext);
  assign last_row = body_row_t'((i_n - len_t'(1)) >> LANE_W);
  assign first_location = bth_gf_pkg::gf_alpha_pow(sym_t'(len_t'(FIELD_ORDER + 1) - cyclic_n));

  // Locations of the next row, prepared while the current row steps
  lane_vec_t shadow_location_r;
  logic [LANES-1:0] shadow_head_r;
  body_row_t shadow_row_r;
  sym_t load_base_r;

  logic load;
  body_row_t load_row;
  sym_t load_base;
  lane_vec_t load_location;
  logic [LANES-1:0] load_head;
  logic [LANES-1:0] load_tail;

  assign load_row  = i_start ? '0 : shadow_row_r + body_row_t'(1);
  assign load_base = i_start ? first_location : load_base_r;

  // Mark the tail positions of the row, one entry at a time
  always_comb begin
    load_tail = '0;
    for (int j = 0; j < int'(CHK_MAX); j++) begin
      if ((chk_t'(j) < i_check) && (i_tail[j][POS_W-1:LANE_W] == load_row)) begin
        load_tail[i_tail[j][LANE_W-1:0]] = 1'b1;
      end
    end
  end

  // Locations of the row, zero for the extension and past the end
  always_comb begin
    for (int i = 0; i < int'(LANES); i++) begin
      row_pos_t position;
      position = row_pos_t'({load_row, LANE_W'(i)});
      load_location[i] = (position < row_pos_t'(cyclic_n)) ? gf_mul_alpha_pow(load_base, i) : '0;
      load_head[i] = (position < row_pos_t'(i_n)) && !load_tail[i];
    end
  end

  // Count the loaded rows
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_row_r <= '0;
    end else if (load) begin
      shadow_row_r <= load_row;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      shadow_location_r <= load_location;
      shadow_head_r <= load_head;
      load_base_r <= gf_mul_alpha_pow(load_base, LANES);
    end
  end

  // Current row
  lane_vec_t [SETS-1:0] lambda_r;
  lane_vec_t [SETS-1:0] dlambda_r;
  lane_vec_t [SETS-1:0] k_r;
  lane_vec_t location_r;
  logic [LANES-1:0] head_r;
  body_row_t row_r;
  step_count_t done_r;
  cp_idx_t cp_r;
  step_t [1:0] words_r;

  // Two step units in cascade
  lane_vec_t [SETS-1:0] lambda_one;
  lane_vec_t [SETS-1:0] dlambda_one;
  lane_vec_t [SETS-1:0] k_one;
  lane_vec_t [SETS-1:0] lambda_two;
  lane_vec_t [SETS-1:0] dlambda_two;
  lane_vec_t [SETS-1:0] k_two;

  bth_gmd_body_step u_step_one (
      .i_step    (words_r[0]),
      .i_location(location_r),
      .i_lambda  (lambda_r),
      .i_dlambda (dlambda_r),
      .i_k       (k_r),
      .o_lambda  (lambda_one),
      .o_dlambda (dlambda_one),
      .o_k       (k_one)
  );

  bth_gmd_body_step u_step_two (
      .i_step    (words_r[1]),
      .i_location(location_r),
      .i_lambda  (lambda_one),
      .i_dlambda (dlambda_one),
      .i_k       (k_one),
      .o_lambda  (lambda_two),
      .o_dlambda (dlambda_two),
      .o_k       (k_two)
  );

  // Steps this cycle, stopping at the next checkpoint not yet sent
  localparam step_count_t TWO = step_count_t'(2);

  checkpoint_t cp_this;
  step_count_t remaining;
  step_count_t offset;
  step_count_t room;
  step_count_t advance;
  logic last_cp;
  logic out_free;
  logic row_ready;
  logic capture_ok;
  logic capture_due;
  logic capture;
  logic row_end;
  logic more_rows;
  logic first_change;
  logic row_change;
  logic finish;
  logic stopped;
  logic bank_full;
  logic bank_free;

  assign cp_this = i_cp;
  assign o_cp_index = cp_r;

  assign remaining = i_steps - done_r;
  assign offset = cp_this.steps - done_r;
  assign last_cp = cp_count_t'(cp_r) == i_cp_count - cp_count_t'(1);
  assign room = last_cp ? remaining : i_next_cp_steps - done_r;
  assign more_rows = row_r != last_row;
  assign out_free = !o_out_valid || i_out_ready;

  // End a row only when the bank can take its values and has the next row ready
  assign row_ready = (i_stop && more_rows) ||
      ((!i_keep || bank_free) && (!i_resume || !more_rows || bank_full));
  assign capture_ok = out_free && (!last_cp || row_ready);
  assign capture_due = (state_r == ST_ROW) && (offset <= TWO);
  assign capture = capture_due && capture_ok;

  always_comb begin
    advance = '0;
    if (state_r == ST_ROW) begin
      if (!capture_due) begin
        advance = (remaining < TWO) ? remaining : TWO;
      end else if (capture_ok) begin
        advance = (room < TWO) ? room : TWO;
      end
    end
  end

  assign row_end = capture && last_cp;
  assign first_change = (state_r == ST_LOAD) && (!i_resume || bank_full);
  assign row_change = first_change || (row_end && more_rows && !i_stop);
  assign finish = row_end && (!more_rows || i_stop);
  assign stopped = finish && more_rows;
  assign load = i_start || (row_change && (shadow_row_r != last_row));

  // Fetch the script words the next cycle applies
  assign o_script_index = row_change ? step_idx_t'(i_first_step) : step_idx_t'(done_r + TWO);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
    end else begin
      unique case (state_r)
        ST_IDLE: begin
          if (i_start) begin
            state_r <= ST_LOAD;
          end
        end
        ST_LOAD: begin
          if (first_change) begin
            state_r <= ST_ROW;
          end
        end
        ST_ROW: begin
          if (finish) begin
            state_r <= ST_IDLE;
          end
        end
        default: state_r <= ST_IDLE;
      endcase
    end
  end

  // Count the row, its steps and its checkpoints
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_r  <= '0;
      done_r <= '0;
      cp_r   <= '0;
    end else if (row_change) begin
      row_r  <= shadow_row_r;
      done_r <= i_first_step;
      cp_r   <= cp_idx_t'(i_first_cp);
    end else begin
      done_r <= done_r + advance;
      if (capture) begin
        cp_r <= cp_r + cp_idx_t'(1);
      end
    end
  end

  // Start a row from the bank or from the first-pass values, Lambda = 1 in set A and K = 1
  // in set B
  body_set_t [SETS-1:0] bank_next;

  always_ff @(posedge i_clk) begin
    if (row_change) begin
      if (i_resume) begin
        for (int s = 0; s < int'(SETS); s++) begin
          lambda_r[s]  <= bank_next[s].lambda;
          dlambda_r[s] <= bank_next[s].dlambda;
          k_r[s]       <= bank_next[s].k;
        end
      end else begin
        lambda_r[SET_A]  <= {LANES{sym_t'(1)}};
        dlambda_r[SET_A] <= '0;
        k_r[SET_A]       <= '0;
        lambda_r[SET_B]  <= '0;
        dlambda_r[SET_B] <= '0;
        k_r[SET_B]       <= {LANES{sym_t'(1)}};
      end
      location_r <= shadow_location_r;
      head_r <= shadow_head_r;
      words_r <= i_script;
    end else if (advance == step_count_t'(1)) begin
      lambda_r <= lambda_one;
      dlambda_r <= dlambda_one;
      k_r <= k_one;
      words_r <= {i_script[0], words_r[1]};
    end else if (advance == TWO) begin
      lambda_r <= lambda_two;
      dlambda_r <= dlambda_two;
      k_r <= k_two;
      words_r <= i_script;
    end
  end

  // Take the checkpoint's values after zero, one or two of this cycle's steps
  lane_vec_t [SETS-1:0] lambda_seen;
  lane_vec_t [SETS-1:0] dlambda_seen;
  lane_vec_t [SETS-1:0] k_seen;
  logic [LANES-1:0] roots;

  always_comb begin
    if (offset == '0) begin
      lambda_seen  = lambda_r;
      dlambda_seen = dlambda_r;
      k_seen       = k_r;
    end else if (offset == step_count_t'(1)) begin
      lambda_seen  = lambda_one;
      dlambda_seen = dlambda_one;
      k_seen       = k_one;
    end else begin
      lambda_seen  = lambda_two;
      dlambda_seen = dlambda_two;
      k_seen       = k_two;
    end
  end

  // Report roots only for an attempt with a locator
  always_comb begin
    for (int i = 0; i < int'(LANES); i++) begin
      roots[i] = head_r[i] && !cp_this.order[0] && (lambda_seen[cp_this.low][i] == '0);
    end
  end

  logic out_valid_r;
  gmd_body_cp_t out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else if (capture) begin
      out_valid_r <= 1'b1;
    end else if (i_out_ready) begin
      out_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (capture) begin
      out_r <= '{
          row: row_r,
          cp: cp_this,
          roots: roots,
          lambda: lambda_seen[cp_this.low],
          dlambda: dlambda_seen[cp_this.low],
          k: k_seen[cp_this.low]
      };
    end
  end

  // Store each row's final values, and load the next row of a resume
  body_set_t [SETS-1:0] row_final;
  logic bank_swap;
  logic bank_store;

  always_comb begin
    for (int s = 0; s < int'(SETS); s++) begin
      row_final[s] = '{k: k_seen[s], dlambda: dlambda_seen[s], lambda: lambda_seen[s]};
    end
  end

  assign bank_store = row_end && i_keep && !stopped;
  assign bank_swap  = (first_change && i_resume) || bank_store;

  bth_gmd_bank u_bank (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_begin    (i_begin),
      .i_load     (i_load),
      .i_ctx      (i_ctx),
      .i_last_row (last_row),
      .i_swap     (bank_swap),
      .i_store    (bank_store),
      .i_store_row(row_r),
      .i_final    (row_final),
      .i_clear    (stopped),
      .o_full     (bank_full),
      .o_free     (bank_free),
      .o_next     (bank_next),
      .o_busy     (o_bank_busy)
  );

  assign o_out_valid = out_valid_r;
  assign o_out = out_r;
  assign o_busy = state_r != ST_IDLE;
  assign o_done = finish;
  assign o_stopped = stopped;

`ifndef SYNTHESIS
  property p_no_checkpoint_passed;
    @(posedge i_clk) disable iff (!i_rst_n) (state_r == ST_ROW) |-> (cp_this.steps >= done_r);
  endproperty
  a_no_checkpoint_passed :
  assert property (p_no_checkpoint_passed);

  property p_capture_computed;
    @(posedge i_clk) disable iff (!i_rst_n) capture |-> (offset <= advance);
  endproperty
  a_capture_computed :
  assert property (p_capture_computed);

  property p_row_ends_at_script_end;
    @(posedge i_clk) disable iff (!i_rst_n) row_end |-> (done_r + advance == i_steps);
  endproperty
  a_row_ends_at_script_end :
  assert property (p_row_ends_at_script_end);

  property p_start_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_start |-> (state_r == ST_IDLE);
  endproperty
  a_start_idle :
  assert property (p_start_idle);

  // A resume starts at a checkpoint it has not yet sent
  property p_first_cp_new;
    @(posedge i_clk) disable iff (!i_rst_n) i_start |-> (i_first_cp < i_cp_count);
  endproperty
  a_first_cp_new :
  assert property (p_first_cp_new);

  property p_out_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
    (out_valid_r && !i_out_ready) |=> (out_valid_r && $stable(
        out_r
    ));
  endproperty
  a_out_stable :
  assert property (p_out_stable);
`endif

endmodule
