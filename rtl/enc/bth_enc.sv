// Systematic Reed-Solomon encoder

module bth_enc
  import bth_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_in_valid,
    output logic                     o_in_ready,
    input  in_beat_t                 i_in,
    output logic                     o_out_valid,
    input  logic                     i_out_ready,
    output out_beat_t                o_out,
    input  logic      [NUM_TAGS-1:0] i_abort_tags,
    output logic                     o_busy
);

  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned OUT_W = $bits(out_beat_t);
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_GEN,
    ST_DATA,
    ST_CHECK,
    ST_OUTCOME
  } state_e;

  state_e state_r;
  state_e state_nxt;

  // Job header fields
  tag_t tag_r;
  logic release_r;
  logic ext_r;
  chk_mask_t emit_r;
  chk_t check_left_r;

  // Generator cache key
  sym_t key_root_r;
  chk_t key_check_r;
  logic key_ext_r;
  logic key_valid_r;
  logic key_valid_nxt;
  logic key_hit;

  // Generator, remainder and extension datapath
  sym_t [LANES-1:0] gen_r;
  sym_t [LANES-1:0] gen_nxt;
  sym_t [LANES-1:0] rem_r;
  sym_t [LANES-1:0] rem_nxt;
  sym_t [LANES-1:0] product;
  sym_t root_r;
  sym_t root_nxt;
  chk_t gen_left_r;
  sym_t acc_r;
  sym_t acc_nxt;
  sym_t acc_product;
  sym_t scalar;
  sym_t feedback;
  logic gen_en;
  logic rem_en;
  logic acc_en;

  // Job flags
  logic err_r;
  logic abort_r;
  logic abort_now;
  logic stop;

  // Queue, park and context fields and reliabilities play no part in encoding
  /* verilator lint_off UNUSEDSIGNAL */
  job_hdr_t hdr;
  in_sym_t data;
  /* verilator lint_on UNUSEDSIGNAL */

  // Input and output handshakes
  logic in_fire;
  logic hdr_fire;
  logic data_fire;
  logic push_valid;
  logic push_ready;
  out_beat_t push_data;
  logic check_step;
  logic ext_step;
  sym_t check_sym;
  logic [OUT_COUNT_W-1:0] out_count;

  assign hdr  = beat_hdr(i_in.payload);
  assign data = beat_sym(i_in.payload);

  // Accept input only out of reset
  always_comb begin
    o_in_ready = 1'b0;
    if (i_rst_n) begin
      case (state_r)
        ST_IDLE: o_in_ready = 1'b1;
        ST_DATA: o_in_ready = release_r || push_ready;
        default: o_in_ready = 1'b0;
      endcase
    end
  end

  assign in_fire = i_in_valid && o_in_ready;
  assign hdr_fire = in_fire && (state_r == ST_IDLE);
  assign data_fire = in_fire && (state_r == ST_DATA);

  // Abort and input error flags
  assign abort_now = abort_r || i_abort_tags[tag_r];
  assign stop = abort_now || err_r || (data_fire && data.err);

  assign key_hit = key_valid_r && (key_root_r == hdr.profile.first_root) &&
      (key_check_r == hdr.profile.check) && (key_ext_r == hdr.profile.ext);

  // Sequence the job
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      ST_IDLE: begin
        if (hdr_fire) begin
          state_nxt = key_hit ? ST_DATA : ST_GEN;
        end
      end
      ST_GEN: begin
        if (gen_left_r == chk_t'(1)) begin
          state_nxt = ST_DATA;
        end
      end
      ST_DATA: begin
        if (data_fire && i_in.last) begin
          state_nxt = stop ? ST_OUTCOME : ST_CHECK;
        end
      end
      ST_CHECK: begin
        if (abort_now) begin
          state_nxt = ST_OUTCOME;
        end else if (push_ready && (check_left_r == chk_t'(1))) begin
          state_nxt = ST_OUTCOME;
        end
      end
      ST_OUTCOME: begin
        if (push_ready) begin
          state_nxt = ST_IDLE;
        end
      end
      default: state_nxt = ST_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      key_valid_r <= 1'b0;
      err_r <= 1'b0;
      abort_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      key_valid_r <= key_valid_nxt;
      if (hdr_fire) begin
        err_r   <= 1'b0;
        abort_r <= i_abort_tags[hdr.tag];
      end else if (state_r != ST_IDLE) begin
        err_r   <= err_r || (data_fire && data.err);
        abort_r <= abort_now;
      end
    end
  end

  // Invalidate the cache while a new generator builds
  always_comb begin
    key_valid_nxt = key_valid_r;
    if (hdr_fire && !key_hit) begin
      key_valid_nxt = 1'b0;
    end else if ((state_r == ST_GEN) && (gen_left_r == chk_t'(1))) begin
      key_valid_nxt = 1'b1;
    end
  end

  // Capture the header
  always_ff @(posedge i_clk) begin
    if (hdr_fire) begin
      tag_r <= hdr.tag;
      release_r <= (hdr.op == OP_RELEASE);
      ext_r <= hdr.profile.ext;
    end
  end

  always_ff @(posedge i_clk) begin
    if (hdr_fire && !key_hit) begin
      key_root_r  <= hdr.profile.first_root;
      key_check_r <= hdr.profile.check;
      key_ext_r   <= hdr.profile.ext;
    end
  end

  // Count check symbols and shift the emit mask
  assign check_step = (state_r == ST_CHECK) && push_ready && !abort_now;
  assign ext_step   = ext_r && (check_left_r == chk_t'(1));

  always_ff @(posedge i_clk) begin
    if (hdr_fire) begin
      check_left_r <= hdr.profile.check;
      emit_r <= (hdr.op == OP_RELEASE) ? hdr.mask : ~hdr.profile.punct;
    end else if (check_step) begin
      check_left_r <= check_left_r - chk_t'(1);
      emit_r <= emit_r >> 1;
    end
  end

  // Share one multiplier array between generator build and LFSR
  assign feedback = data.sym ^ rem_r[LANES-1];

  always_comb begin
    scalar = '0;
    if (state_r == ST_GEN) begin
      scalar = root_r;
    end else if (data_fire && !stop) begin
      scalar = feedback;
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    bth_gf_mul u_mul (
        .i_a      (scalar),
        .i_b      (gen_r[lane]),
        .o_product(product[lane])
    );
  end

  // Multiply the generator by one root factor
  always_comb begin
    for (int lane = 0; lane < LANES - 1; lane++) begin
      gen_nxt[lane] = gen_r[lane] ^ product[lane+1];
    end
    gen_nxt[LANES-1] = gen_r[LANES-1] ^ scalar;
    root_nxt = bth_gf_pkg::gf_mul_alpha(root_r);
  end

  assign gen_en = (state_r == ST_GEN);

  always_ff @(posedge i_clk) begin
    if (hdr_fire && !key_hit) begin
      gen_r  <= '0;
      root_r <= bth_gf_pkg::gf_alpha_pow(hdr.profile.first_root);
    end else if (gen_en) begin
      gen_r  <= gen_nxt;
      root_r <= root_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gen_left_r <= '0;
    end else if (hdr_fire && !key_hit) begin
      gen_left_r <= hdr.profile.check - chk_t'(hdr.profile.ext);
    end else if (gen_en) begin
      gen_left_r <= gen_left_r - chk_t'(1);
    end
  end

  // Divide by the generator, then shift checks out. The generator is kept top-aligned in the
  // lanes (times x^(LANES-m) for m cyclic checks), so feedback and output always use the top lane.
  always_comb begin
    if (state_r == ST_CHECK) begin
      rem_nxt = {rem_r[LANES-2:0], sym_t'(0)};
    end else begin
      rem_nxt[0] = product[0];
      for (int lane = 1; lane < LANES; lane++) begin
        rem_nxt[lane] = rem_r[lane-1] ^ product[lane];
      end
    end
  end

  assign rem_en = hdr_fire || (data_fire && !stop) || (check_step && !ext_step);

  always_ff @(posedge i_clk) begin
    if (hdr_fire) begin
      rem_r <= '0;
    end else if (rem_en) begin
      rem_r <= rem_nxt;
    end
  end

  // Evaluate the cyclic word at the last root for the extension
  assign check_sym = ext_step ? acc_r : rem_r[LANES-1];

  bth_gf_mul u_acc_mul (
      .i_a      (acc_r),
      .i_b      (root_r),
      .o_product(acc_product)
  );

  assign acc_nxt = acc_product ^ ((state_r == ST_CHECK) ? rem_r[LANES-1] : data.sym);
  assign acc_en  = ext_r && ((data_fire && !stop) || (check_step && !ext_step));

  always_ff @(posedge i_clk) begin
    if (hdr_fire) begin
      acc_r <= '0;
    end else if (acc_en) begin
      acc_r <= acc_nxt;
    end
  end

  // Emit data, kept checks and the outcome
  always_comb begin
    push_valid = 1'b0;
    push_data  = out_data_beat(tag_r, data.sym);
    case (state_r)
      ST_DATA: begin
        push_valid = data_fire && !release_r && !stop;
      end
      ST_CHECK: begin
        push_valid = check_step && emit_r[0];
        push_data  = out_data_beat(tag_r, check_sym);
      end
      ST_OUTCOME: begin
        push_valid = 1'b1;
        if (abort_now) begin
          push_data = out_outcome_beat(tag_r, outcome_of(RES_ABORTED, 8'h00));
        end else if (err_r) begin
          push_data = out_outcome_beat(tag_r, outcome_of(RES_DATA_READ_ERR, 8'h00));
        end else begin
          push_data = out_outcome_beat(tag_r, outcome_of(RES_OK, 8'h00));
        end
      end
      default: push_valid = 1'b0;
    endcase
  end

  bth_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(push_valid),
      .o_push_ready(push_ready),
      .i_push_data (push_data),
      .o_pop_valid (o_out_valid),
      .i_pop_ready (i_out_ready),
      .o_pop_data  (o_out),
      .o_count     (out_count)
  );

  assign o_busy = (state_r != ST_IDLE) || (out_count != '0);

`ifndef SYNTHESIS
  logic [N_W-1:0] data_count_r;
  len_t data_len_r;

  always_ff @(posedge i_clk) begin
    if (hdr_fire) begin
      data_count_r <= '0;
      data_len_r   <= data_len(hdr.profile.n, hdr.profile.check);
    end else if (data_fire) begin
      data_count_r <= data_count_r + N_W'(1);
    end
  end

  property p_in_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (i_in_valid && !o_in_ready) |=> (i_in_valid && $stable(
        i_in
    ));
  endproperty
  a_in_stable :
  assert property (p_in_stable);

  property p_out_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
    (o_out_valid && !i_out_ready) |=> (o_out_valid && $stable(
        o_out
    ));
  endproperty
  a_out_stable :
  assert property (p_out_stable);

  property p_hdr_first;
    @(posedge i_clk) disable iff (!i_rst_n) (in_fire && (state_r == ST_IDLE)) |-> i_in.is_hdr;
  endproperty
  a_hdr_first :
  assert property (p_hdr_first);

  property p_hdr_op;
    @(posedge i_clk) disable iff (!i_rst_n)
    hdr_fire |-> ((hdr.op == OP_ENCODE) || (hdr.op == OP_RELEASE));
  endproperty
  a_hdr_op :
  assert property (p_hdr_op);

  property p_data_no_hdr;
    @(posedge i_clk) disable iff (!i_rst_n) data_fire |-> !i_in.is_hdr;
  endproperty
  a_data_no_hdr :
  assert property (p_data_no_hdr);

  property p_data_count;
    @(posedge i_clk) disable iff (!i_rst_n)
    data_fire |-> (i_in.last == ((data_count_r + N_W'(1)) == data_len_r));
  endproperty
  a_data_count :
  assert property (p_data_count);

  property p_symbol_kept;
    @(posedge i_clk) disable iff (!i_rst_n) (push_valid && !push_data.is_outcome) |-> push_ready;
  endproperty
  a_symbol_kept :
  assert property (p_symbol_kept);

  property p_operands_still;
    @(posedge i_clk) disable iff (!i_rst_n) (state_r == ST_IDLE) |-> (scalar == '0);
  endproperty
  a_operands_still :
  assert property (p_operands_still);

  // The generator, root and extension registers feed the multipliers and hold between jobs
  property p_operand_registers_still;
    @(posedge i_clk) disable iff (!i_rst_n) (state_r == ST_IDLE) && !hdr_fire |=> $stable(
        gen_r
    ) && $stable(
        root_r
    ) && $stable(
        acc_r
    );
  endproperty
  a_operand_registers_still :
  assert property (p_operand_registers_still);

  property p_no_ready_in_reset;
    @(posedge i_clk) !i_rst_n |-> !o_in_ready;
  endproperty
  a_no_ready_in_reset :
  assert property (p_no_ready_in_reset);
`endif

endmodule
