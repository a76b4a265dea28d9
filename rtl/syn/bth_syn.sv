// Syndrome and erasure unit

module bth_syn
  import bth_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_in_valid,
    output logic                     o_in_ready,
    input  in_beat_t                 i_in,
    output logic                     o_alloc_valid,
    input  logic                     i_alloc_ready,
    input  ws_slot_t                 i_alloc_slot,
    output logic                     o_wr_valid,
    input  logic                     i_wr_ready,
    output ws_wr_t                   o_wr,
    output logic                     o_rec_valid,
    input  logic                     i_rec_ready,
    output synd_rec_t                o_rec,
    /* verilator lint_off UNUSEDSIGNAL */
    // Aborts are resolved by bth_hdd when the word is output
    input  logic      [NUM_TAGS-1:0] i_abort_tags,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                     o_busy
);

  import bth_gf_pkg::gf_mul;
  import bth_gf_pkg::gf_alpha_pow;
  import bth_gf_pkg::gf_exp_add;

  localparam int unsigned LOC_TERMS = CHK_MAX + 1;
  localparam int unsigned WR_DEPTH = 2;
  localparam int unsigned WR_COUNT_W = $clog2(WR_DEPTH + 1);
  localparam int unsigned PROD_W = 2 * SYM_W;

  // Sum modulo 255 kept as two terms, adding b rotated by each set bit of m and an extra term.
  // A carry out of bit 7 weighs 256, which is 1 modulo 255, so carries rotate instead of shifting.
  function automatic logic [PROD_W-1:0] exp_product(sym_t b, sym_t m, sym_t extra);
    sym_t sum;
    sym_t carry;
    sym_t term;
    sym_t majority;
    sum   = extra;
    carry = '0;
    for (int i = 0; i < int'(SYM_W); i++) begin
      term = m[i] ? ((b << i) | (b >> (int'(SYM_W) - i))) : '0;
      majority = (sum & carry) | (sum & term) | (carry & term);
      sum = sum ^ carry ^ term;
      carry = {majority[SYM_W-2:0], majority[SYM_W-1]};
    end
    return {carry, sum};
  endfunction

  // Add the two terms modulo 255 with an end-around carry
  function automatic sym_t exp_resolve(logic [PROD_W-1:0] terms);
    logic [SYM_W:0] sum;
    sum = {1'b0, terms[PROD_W-1:SYM_W]} + {1'b0, terms[SYM_W-1:0]};
    sum = {1'b0, sum[SYM_W-1:0]} + (SYM_W + 1)'(sum[SYM_W]);
    return (sum[SYM_W-1:0] == sym_t'(FIELD_ORDER)) ? '0 : sum[SYM_W-1:0];
  endfunction

  // Job and walk state
  logic                       walking_r;
  logic                       start_r;
  job_hdr_t                   hdr_r;
  ws_slot_t                   slot_r;
  pos_t                       pos_r;
  logic      [    PROD_W-1:0] prod_r;
  sym_t                       exp_r;
  sym_t                       exp_step_r;

  // Position taken last cycle, applied to the accumulators now
  logic                       upd_valid_r;
  logic                       upd_first_r;
  logic                       upd_last_r;
  logic                       upd_cyclic_r;
  logic                       upd_erased_r;
  logic                       upd_err_r;
  sym_t                       upd_sym_r;

  // Syndromes, erasure locator and flags of the word being walked
  sym_t                       scaled;
  sym_t      [ LOC_TERMS-1:1] loc_r;
  len_t                       count_r;
  logic                       ext_erased_r;
  logic                       in_err_r;
  sym_t      [   CHK_MAX-1:0] synd_nxt;
  sym_t      [ LOC_TERMS-1:0] loc_nxt;
  len_t                       count_nxt;
  logic                       ext_erased_nxt;
  logic                       in_err_nxt;
  logic                       loc_update;

  // Record register
  logic                       rec_full_r;
  synd_rec_t                  rec_r;
  logic      [           1:0] last_pending_r;

  // Write FIFO
  logic                       wr_push_ready;
  logic                       wr_pop_valid;
  ws_wr_t                     wr_push_data;
  logic      [WR_COUNT_W-1:0] wr_count;

  // Current position
  job_hdr_t                   in_hdr;
  in_sym_t                    in_data;
  len_t                       code_len;
  len_t                       data_count;
  logic      [ CHK_IDX_W-1:0] check_offset;
  logic                       held;
  logic                       cyclic;
  logic                       last_pos;
  logic                       step_ok;
  logic                       fire;
  logic                       hdr_fire;
  sym_t                       sym;
  rel_t                       rel;
  logic                       erased;
  logic                       park_hdr;
  logic                       wr_last_push;
  logic                       wr_last_pop;

  assign in_hdr = beat_hdr(i_in.payload);
  assign in_data = beat_sym(i_in.payload);

  // Classify the current position
  assign code_len = hdr_r.profile.n;
  assign data_count = data_len(hdr_r.profile.n, hdr_r.profile.check);
  assign check_offset = CHK_IDX_W'(len_t'(pos_r) - data_count);
  assign held = (len_t'(pos_r) >= data_count) && hdr_r.profile.punct[check_offset];
  assign cyclic = !(hdr_r.profile.ext && (pos_r == pos_t'(FIELD_ORDER)));
  assign last_pos = len_t'(pos_r) == code_len - len_t'(1);

  // Accept the header together with its slot. A DECODE with PARK writes its context's slot from
  // the start and takes no stream slot.
  assign park_hdr = (in_hdr.op == OP_DECODE) && in_hdr.park;
  assign o_alloc_valid = i_rst_n && !walking_r && i_in_valid && i_in.is_hdr && !park_hdr;
  assign hdr_fire = i_rst_n && !walking_r && i_in_valid && i_in.is_hdr && (park_hdr || i_alloc_ready);

  // Take one position per cycle, held-back positions without a beat
  assign step_ok = walking_r && wr_push_ready && (!last_pos || !rec_full_r);
  assign fire = step_ok && (held || i_in_valid);
  assign o_in_ready = i_rst_n && (walking_r ? (step_ok && !held) : (i_alloc_ready || park_hdr));

  assign sym = held ? '0 : in_data.sym;
  assign rel = held ? '0 : in_data.rel;
  assign erased = held || (rel < hdr_r.profile.erase_thresh);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walking_r <= 1'b0;
      start_r <= 1'b0;
      upd_valid_r <= 1'b0;
    end else begin
      start_r <= hdr_fire;
      upd_valid_r <= fire;
      if (hdr_fire) begin
        walking_r <= 1'b1;
      end else if (fire && last_pos) begin
        walking_r <= 1'b0;
      end
    end
  end

  // Latch the header and start the exponent b(n'-1) = b n' + ~b modulo 255
  always_ff @(posedge i_clk) begin
    if (hdr_fire) begin
      hdr_r <= in_hdr;
      slot_r <= park_hdr ? ws_slot_t'(STREAM_SLOTS) + ws_slot_t'(in_hdr.ctx) : i_alloc_slot;
      prod_r <= exp_product(
          in_hdr.profile.first_root,
          in_hdr.profile.ext ? sym_t'(FIELD_ORDER) : in_hdr.profile.n[SYM_W-1:0],
          ~in_hdr.profile.first_root
      );
      exp_step_r <= (in_hdr.profile.first_root == '0 || in_hdr.profile.first_root == '1) ?
          '0 : sym_t'(FIELD_ORDER) - in_hdr.profile.first_root;
    end
  end

  always_ff @(posedge i_clk) begin
    if (hdr_fire) begin
      pos_r <= '0;
    end else if (fire) begin
      pos_r <= pos_r + pos_t'(1);
    end
  end

  // Hand the position to the update stage, which keeps the input path short
  always_ff @(posedge i_clk) begin
    if (fire) begin
      upd_first_r <= pos_r == '0;
      upd_last_r <= last_pos;
      upd_cyclic_r <= cyclic;
      upd_erased_r <= erased;
      upd_err_r <= !held && in_data.err;
      upd_sym_r <= sym;
    end
  end

  // Scale the symbol by alpha^(b(n'-1-t)) so each syndrome lane multiplies by a constant alpha^j
  assign scaled = gf_mul(upd_sym_r, gf_alpha_pow(exp_r));

  always_ff @(posedge i_clk) begin
    if (start_r) begin
      exp_r <= exp_resolve(prod_r);
    end else if (upd_valid_r && upd_cyclic_r) begin
      exp_r <= gf_exp_add(exp_r, exp_step_r);
    end
  end

  // Run the syndrome lanes, starting from zero at the first position
  /* verilator lint_off UNUSEDSIGNAL */
  // The record and the zero flag take the next value, so the registered lanes go unread here
  sym_t [CHK_MAX-1:0] synd_lanes;
  /* verilator lint_on UNUSEDSIGNAL */

  bth_synd_lanes u_synd_lanes (
      .i_clk     (i_clk),
      .i_clear   (upd_valid_r && upd_first_r),
      .i_update  (upd_valid_r),
      .i_cyclic  (upd_cyclic_r),
      .i_scaled  (scaled),
      .i_symbol  (upd_sym_r),
      .i_check   (hdr_r.profile.check),
      .o_synd    (synd_lanes),
      .o_synd_nxt(synd_nxt)
  );

  // Erasure locator kept as Gamma(x / X_t), so each new factor is (1 + x)
  logic grow;
  len_t count_base;

  assign count_base = upd_first_r ? '0 : count_r;
  assign grow = upd_erased_r && upd_cyclic_r && (count_base < len_t'(hdr_r.profile.check));
  assign loc_update = upd_valid_r && upd_cyclic_r && (upd_first_r || count_base != '0 || upd_erased_r) &&
      (count_base <= len_t'(hdr_r.profile.check));
  assign loc_nxt[0] = sym_t'(1);

  for (genvar i = 1; i < LOC_TERMS; i++) begin : g_loc
    localparam sym_t ALPHA_I = gf_alpha_pow(SYM_W'(i));
    localparam sym_t ALPHA_PREV = gf_alpha_pow(SYM_W'(i - 1));
    sym_t term;
    sym_t prev;

    if (i == 1) begin : g_first
      assign prev = ALPHA_PREV;
    end else begin : g_rest
      assign prev = upd_first_r ? '0 : gf_mul(loc_r[i-1], ALPHA_PREV);
    end
    assign term = upd_first_r ? '0 : gf_mul(loc_r[i], ALPHA_I);
    assign loc_nxt[i] = !loc_update ? loc_r[i] : (grow ? (term ^ prev) : term);

    always_ff @(posedge i_clk) begin
      if (loc_update) begin
        loc_r[i] <= loc_nxt[i];
      end
    end
  end

  // Count erasures and collect flags
  assign count_nxt = count_base + len_t'(upd_erased_r);
  assign ext_erased_nxt = upd_cyclic_r ? (ext_erased_r && !upd_first_r) : upd_erased_r;
  assign in_err_nxt = (in_err_r && !upd_first_r) || upd_err_r;

  always_ff @(posedge i_clk) begin
    if (upd_valid_r) begin
      count_r <= count_nxt;
      ext_erased_r <= ext_erased_nxt;
      in_err_r <= in_err_nxt;
    end
  end

  // Write every position to the word store
  assign wr_push_data = '{slot: slot_r, pos: pos_r, last: last_pos, rel: rel, sym: sym};

  bth_fifo #(
      .WIDTH($bits(ws_wr_t)),
      .DEPTH(WR_DEPTH)
  ) u_wr_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(fire),
      .o_push_ready(wr_push_ready),
      .i_push_data (wr_push_data),
      .o_pop_valid (wr_pop_valid),
      .i_pop_ready (i_wr_ready),
      .o_pop_data  (o_wr),
      .o_count     (wr_count)
  );

  assign o_wr_valid   = i_rst_n && wr_pop_valid;

  // Track last writes still queued so the record waits for them
  assign wr_last_push = fire && last_pos;
  assign wr_last_pop  = o_wr_valid && i_wr_ready && o_wr.last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_pending_r <= '0;
    end else if (wr_last_push && !wr_last_pop) begin
      last_pending_r <= last_pending_r + 2'd1;
    end else if (wr_last_pop && !wr_last_push) begin
      last_pending_r <= last_pending_r - 2'd1;
    end
  end

  // Load the record with the last update, while the header is still this word's
  logic rec_load;

  assign rec_load = upd_valid_r && upd_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_full_r <= 1'b0;
    end else if (rec_load) begin
      rec_full_r <= 1'b1;
    end else if (o_rec_valid && i_rec_ready) begin
      rec_full_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rec_load) begin
      rec_r.hdr <= hdr_r;
      rec_r.slot <= slot_r;
      rec_r.in_err <= in_err_nxt;
      rec_r.zero <= synd_nxt == '0;
      rec_r.too_many <= count_nxt > len_t'(hdr_r.profile.check);
      rec_r.erasures <= count_nxt;
      rec_r.synd <= synd_nxt;
      rec_r.eras_loc <= loc_nxt;
      rec_r.ext_erased <= ext_erased_nxt;
    end
  end

  assign o_rec_valid = i_rst_n && rec_full_r && (last_pending_r == '0);
  assign o_rec = rec_r;

  assign o_busy = walking_r || start_r || upd_valid_r || rec_full_r || (wr_count != '0);

`ifndef SYNTHESIS
  // Position of the last received symbol, for the stream check
  function automatic logic last_received(len_t n, chk_t check, chk_mask_t punct, pos_t pos);
    logic result;
    len_t k;
    k = data_len(n, check);
    result = 1'b1;
    for (int t = 0; t < int'(N_MAX); t++) begin
      if (t > int'(pos) && t < int'(n)) begin
        if (!(len_t'(t) >= k && punct[CHK_IDX_W'(len_t'(t)-k)])) begin
          result = 1'b0;
        end
      end
    end
    return result;
  endfunction

  property p_rec_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (o_rec_valid && !i_rec_ready) |=> (o_rec_valid && $stable(
        o_rec
    ));
  endproperty
  a_rec_stable :
  assert property (p_rec_stable);

  property p_wr_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (o_wr_valid && !i_wr_ready) |=> (o_wr_valid && $stable(
        o_wr
    ));
  endproperty
  a_wr_stable :
  assert property (p_wr_stable);

  property p_alloc_held;
    @(posedge i_clk) disable iff (!i_rst_n) (o_alloc_valid && !i_alloc_ready) |=> o_alloc_valid;
  endproperty
  a_alloc_held :
  assert property (p_alloc_held);

  property p_park_slot;
    @(posedge i_clk) disable iff (!i_rst_n)
    hdr_fire |=> (slot_r >= ws_slot_t'(STREAM_SLOTS)) == (hdr_r.op == OP_DECODE && hdr_r.park);
  endproperty
  a_park_slot :
  assert property (p_park_slot);

  property p_header_first;
    @(posedge i_clk) disable iff (!i_rst_n) (!walking_r && i_in_valid) |-> i_in.is_hdr;
  endproperty
  a_header_first :
  assert property (p_header_first);

  property p_no_header_in_word;
    @(posedge i_clk) disable iff (!i_rst_n) (walking_r && i_in_valid && o_in_ready) |-> !i_in.is_hdr;
  endproperty
  a_no_header_in_word :
  assert property (p_no_header_in_word);

  property p_last_beat;
    @(posedge i_clk) disable iff (!i_rst_n) (fire && !held) |-> (i_in.last == last_received(
        hdr_r.profile.n, hdr_r.profile.check, hdr_r.profile.punct, pos_r
    ));
  endproperty
  a_last_beat :
  assert property (p_last_beat);

  property p_exponent_free_at_start;
    @(posedge i_clk) disable iff (!i_rst_n) start_r |-> !upd_valid_r;
  endproperty
  a_exponent_free_at_start :
  assert property (p_exponent_free_at_start);

  property p_last_pending_bounded;
    @(posedge i_clk) disable iff (!i_rst_n) last_pending_r <= 2'd1;
  endproperty
  a_last_pending_bounded :
  assert property (p_last_pending_bounded);
`endif

endmodule
