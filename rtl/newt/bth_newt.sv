// Starting values of the soft pass

module bth_newt
  import bth_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_req_valid,
    output logic                        o_req_ready,
    input  soft_req_t                   i_req,
    input  pos_t          [CHK_MAX-1:0] i_tail,
    input  rel_t          [CHK_MAX-1:0] i_tail_rel,
    input  chk_t                        i_tail_count,
    input  rel_sum_t                    i_rel_sum,
    input  resume_lanes_t               i_resume,
    output logic                        o_rec_valid,
    input  logic                        i_rec_ready,
    output tail_rec_t                   o_rec,
    output logic                        o_busy
);

  import bth_gf_pkg::gf_mul;
  import bth_gf_pkg::gf_alpha_pow;

  localparam int unsigned COEFS = CHK_MAX + 1;
  localparam pos_t EXT_POSITION = pos_t'(N_MAX - 1);

  // Four bank rows a context, each a vector of one value per lane
  localparam int unsigned BANK_ROWS = 4;
  localparam int unsigned BANK_ROW_W = $clog2(BANK_ROWS);
  localparam int unsigned BANK_DEPTH = NUM_CTX * BANK_ROWS;
  localparam int unsigned BANK_WIDTH = LANES * SYM_W;
  localparam int unsigned DISTANCE_W = CHK_IDX_W;
  localparam int unsigned DISTANCE_BIT_W = $clog2(DISTANCE_W);

  typedef logic [CHK_IDX_W-1:0] lane_t;
  typedef logic [CHK_MAX-1:0] lane_mask_t;
  typedef logic [BANK_ROW_W-1:0] bank_row_t;
  typedef logic [BANK_ROWS-1:0] bank_rows_t;
  typedef sym_t [LANES-1:0] bank_data_t;

  // Rows in the order a RESUME reads them
  localparam bank_row_t ROW_DERIV = bank_row_t'(0);
  localparam bank_row_t ROW_TAU = bank_row_t'(1);
  localparam bank_row_t ROW_POLY = bank_row_t'(2);
  localparam bank_row_t ROW_SIGMA = bank_row_t'(3);
  localparam bank_rows_t EARLY_ROWS = bank_rows_t'((1 << ROW_TAU) | (1 << ROW_POLY));
  localparam bank_rows_t LATE_ROWS = bank_rows_t'((1 << ROW_DERIV) | (1 << ROW_SIGMA));

  // Load steps of a RESUME
  // Steps 0 to 4 raise beta = alpha^(b+d-2) to each lane's distance n'-1-t, one bit a step from
  // the top. The rows are read in row order and arrive a step later, timed so that sigma
  // arrives right after the new symbols have been scaled by w and by the permuted T'.
  localparam chk_t STEP_POWER_LAST = chk_t'(DISTANCE_W - 1);
  localparam chk_t STEP_SCALE = chk_t'(DISTANCE_W);
  localparam chk_t STEP_DERIV = chk_t'(DISTANCE_W + 1);
  localparam chk_t STEP_READ = STEP_DERIV - chk_t'(ROW_SIGMA);
  localparam chk_t ARRIVE_DERIV = STEP_READ + chk_t'(ROW_DERIV) + chk_t'(1);
  localparam chk_t ARRIVE_TAU = STEP_READ + chk_t'(ROW_TAU) + chk_t'(1);
  localparam chk_t ARRIVE_POLY = STEP_READ + chk_t'(ROW_POLY) + chk_t'(1);
  localparam chk_t ARRIVE_SIGMA = STEP_READ + chk_t'(ROW_SIGMA) + chk_t'(1);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_BUILD,
    ST_DIVIDE,
    ST_LOAD,
    ST_DONE
  } state_e;

  // Square in GF(2^8), a linear map
  function automatic sym_t gf_square(sym_t value);
    logic [2*SYM_W-2:0] spread;
    spread = '0;
    for (int i = 0; i < SYM_W; i++) begin
      spread[2*i] = value[i];
    end
    for (int i = 2 * SYM_W - 2; i >= SYM_W; i--) begin
      if (spread[i]) begin
        spread = spread ^ ((2 * SYM_W - 1)'(FIELD_POLY) << (i - SYM_W));
      end
    end
    return spread[SYM_W-1:0];
  endfunction

  // Exponent b+d-2 mod 255 of the dual multipliers
  function automatic sym_t scale_base(sym_t first_root, chk_t check);
    logic [SYM_W:0] sum;
    sum = (SYM_W + 1)'(first_root) + (SYM_W + 1)'(check) - (SYM_W + 1)'(1);
    return (sum >= (SYM_W + 1)'(FIELD_ORDER)) ? sym_t'(sum - (SYM_W + 1)'(FIELD_ORDER)) :
        sym_t'(sum);
  endfunction

  state_e state_r;
  state_e state_nxt;
  logic accept;
  logic building;
  logic build_last;
  logic dividing;
  logic divide_last;
  logic resume_req;
  logic loading;
  logic load_run;
  logic load_last;

  // Job fields
  job_hdr_t hdr_r;
  ws_slot_t slot_r;
  chk_t held_r;
  chk_t count_r;
  lane_mask_t active;
  lane_mask_t active_r;
  pos_t [CHK_MAX-1:0] tail_r;
  rel_t [CHK_MAX-1:0] tail_rel_r;
  rel_sum_t rel_sum_r;
  sym_t [CHK_MAX-1:0] synd_r;
  sym_t offset_r;

  // Step counter and the coefficient read by the division
  chk_t step_r;
  lane_t coef_r;

  // Operand shared by every lane, a location while T is built and a syndrome while dividing
  sym_t shared_r;
  sym_t shared_nxt;
  logic shared_load;
  pos_t position_r;
  sym_t tau_new;

  // Tail polynomial, coefficient i of T in entry i
  sym_t [COEFS-1:0] poly_r;
  sym_t coef_value;
  logic absorb;

  // Lanes
  sym_t [CHK_MAX-1:0] tau_r;
  sym_t [CHK_MAX-1:0] quot_r;
  sym_t [CHK_MAX-1:0] sigma_r;
  sym_t [CHK_MAX-1:0] deriv_r;
  sym_t [CHK_MAX-1:0] shared_operand;
  sym_t [CHK_MAX-1:0] shared_product;
  sym_t [CHK_MAX-1:0] quot_product;
  sym_t [CHK_MAX-1:0] deriv_product;

  // Lanes of a RESUME
  lane_t [CHK_MAX-1:0] source_r;
  sym_t [CHK_MAX-1:0] value_r;
  sym_t [CHK_MAX-1:0] value_factor;
  sym_t [CHK_MAX-1:0] value_product;
  sym_t [CHK_MAX-1:0] power_square;
  logic [CHK_MAX-1:0][DISTANCE_W-1:0] distance;
  logic [CHK_MAX-1:0] distance_bit;
  logic [DISTANCE_BIT_W-1:0] power_bit;
  logic powering;

  // Start bank
  bank_rows_t pending_r;
  bank_rows_t pending_nxt;
  bank_rows_t store_rows;
  bank_row_t store_row;
  bank_row_t load_row;
  ctx_t late_ctx_r;
  ctx_t store_ctx;
  logic storing;
  logic early_stored;
  logic early_final;
  logic late_final;
  logic load_read;
  logic bank_enable;
  logic [$clog2(BANK_DEPTH)-1:0] bank_addr;
  bank_data_t bank_wdata;
  bank_data_t bank_rdata;
  bank_data_t bank_lane;

  // Handshakes, held off while reset is asserted
  // A new job also waits for T and the locations of a job that holds a context to be stored,
  // because it clears them at acceptance.
  assign accept = o_req_ready && i_req_valid;
  assign o_req_ready = i_rst_n && early_stored &&
      ((state_r == ST_IDLE) || (state_r == ST_DONE && i_rec_ready));
  assign o_rec_valid = i_rst_n && (state_r == ST_DONE);
  assign o_busy = i_rst_n && ((state_r != ST_IDLE) || (pending_r != '0));
  assign resume_req = (i_req.hdr.op == OP_RESUME);

  assign building = (state_r == ST_BUILD);
  assign build_last = building && (step_r == count_r);
  assign dividing = (state_r == ST_DIVIDE);
  assign divide_last = dividing && (step_r == count_r);

  // Load a RESUME's rows once the last job's rows are stored
  assign loading = (state_r == ST_LOAD);
  assign load_run = loading && ((pending_r == '0) || (step_r != STEP_READ));
  assign load_read = load_run && (step_r >= STEP_READ) && (step_r < STEP_READ + chk_t'(BANK_ROWS));
  assign powering = load_run && (step_r <= STEP_POWER_LAST);
  assign power_bit = DISTANCE_BIT_W'(STEP_POWER_LAST - step_r);
  assign load_last = load_run && (step_r == ARRIVE_SIGMA);

  // Mark the lanes of the tail
  always_comb begin
    for (int lane = 0; lane < CHK_MAX; lane++) begin
      active[lane] = (chk_t'(lane) < i_tail_count);
    end
  end

  // Control
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      ST_IDLE: begin
        if (accept) begin
          state_nxt = resume_req ? ST_LOAD : ST_BUILD;
        end
      end
      ST_BUILD: begin
        if (build_last) begin
          state_nxt = ST_DIVIDE;
        end
      end
      ST_DIVIDE: begin
        if (divide_last) begin
          state_nxt = ST_DONE;
        end
      end
      ST_LOAD: begin
        if (load_last) begin
          state_nxt = ST_DONE;
        end
      end
      ST_DONE: begin
        if (accept) begin
          state_nxt = resume_req ? ST_LOAD : ST_BUILD;
        end else if (i_rec_ready) begin
          state_nxt = ST_IDLE;
        end
      end
      default: state_nxt = ST_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
    end else begin
      state_r <= state_nxt;
    end
  end

  // Job fields, loaded at acceptance
  always_ff @(posedge i_clk) begin
    if (accept) begin
      hdr_r <= i_req.hdr;
      slot_r <= i_req.slot;
      synd_r <= i_req.synd;
      rel_sum_r <= i_rel_sum;
      held_r <= mask_count(i_req.hdr.profile.punct);
      count_r <= i_tail_count;
      active_r <= active;
      offset_r <= sym_t'(len_t'(N_MAX) - cyclic_len(i_req.hdr.profile.n, i_req.hdr.profile.ext));
      for (int lane = 0; lane < CHK_MAX; lane++) begin
        tail_r[lane] <= active[lane] ? i_tail[lane] : '0;
        tail_rel_r[lane] <= active[lane] ? i_tail_rel[lane] : '0;
        source_r[lane] <= i_resume.source[lane];
      end
    end
  end

  // Count the build steps 0..d-1, then the division steps 1..d-1, or the load steps
  always_ff @(posedge i_clk) begin
    if (accept) begin
      step_r <= '0;
    end else if (build_last) begin
      step_r <= chk_t'(1);
    end else if (building || dividing || load_run) begin
      step_r <= step_r + chk_t'(1);
    end
  end

  // Read T from the top coefficient down while dividing
  always_ff @(posedge i_clk) begin
    if (build_last) begin
      coef_r <= lane_t'(count_r - chk_t'(1));
    end else if (dividing) begin
      coef_r <= coef_r - lane_t'(1);
    end
  end

  assign coef_value = poly_r[coef_r];

  // Fetch the position of the next build step a cycle ahead
  always_ff @(posedge i_clk) begin
    if (accept) begin
      position_r <= i_tail[0];
    end else if (building && !build_last) begin
      position_r <= tail_r[lane_t'(step_r)+lane_t'(1)];
    end
  end

  // Locate the tail lane of this build step, the extension symbol at 0
  // The exponent t + 256 - n' of alpha^-(n'-1-t) lies in 1..255, so it needs no reduction.
  always_comb begin
    if (hdr_r.profile.ext && position_r == EXT_POSITION) begin
      tau_new = '0;
    end else begin
      tau_new = gf_alpha_pow(position_r + offset_r);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < CHK_MAX; lane++) begin
      if (accept) begin
        tau_r[lane] <= '0;
      end else if (building && !build_last && lane_t'(step_r) == lane_t'(lane)) begin
        tau_r[lane] <= tau_new;
      end else if (load_run && step_r == ARRIVE_TAU) begin
        tau_r[lane] <= bank_lane[lane];
      end
    end
  end

  // Pass each location to the build, then the syndromes S_0 up to the division
  assign shared_load = building || (dividing && !divide_last) || (accept && resume_req);

  always_comb begin
    if (!building && !dividing) begin
      shared_nxt = gf_alpha_pow(scale_base(i_req.hdr.profile.first_root, i_req.hdr.profile.check));
    end else if (building && !build_last) begin
      shared_nxt = tau_new;
    end else if (building) begin
      shared_nxt = synd_r[0];
    end else begin
      shared_nxt = synd_r[lane_t'(step_r)];
    end
  end

  always_ff @(posedge i_clk) begin
    if (shared_load) begin
      shared_r <= shared_nxt;
    end
  end

  // Multiply every lane by the shared operand, T's coefficients while building
  always_comb begin
    for (int lane = 0; lane < CHK_MAX; lane++) begin
      power_square[lane] = gf_square(quot_r[lane]);
      if (building) begin
        shared_operand[lane] = poly_r[lane];
      end else if (loading) begin
        shared_operand[lane] = power_square[lane];
      end else begin
        shared_operand[lane] = quot_r[lane];
      end
      shared_product[lane] = gf_mul(shared_operand[lane], shared_r);
      quot_product[lane]   = gf_mul(quot_r[lane], tau_r[lane]);
      deriv_product[lane]  = gf_mul(deriv_r[lane], tau_r[lane]);
    end
  end

  // Multiply T by (x - tau) for the location of the previous step
  // The top entry takes the shift only, because T reaches degree 32 with its last factor.
  assign absorb = building && (step_r != '0);

  always_ff @(posedge i_clk) begin
    for (int coef = 0; coef < COEFS; coef++) begin
      if (accept) begin
        poly_r[coef] <= (coef == 0) ? sym_t'(1) : '0;
      end else if (absorb && chk_t'(coef) <= step_r) begin
        if (coef == 0) begin
          poly_r[coef] <= shared_product[coef];
        end else if (coef == COEFS - 1) begin
          poly_r[coef] <= poly_r[coef-1];
        end else begin
          poly_r[coef] <= poly_r[coef-1] ^ shared_product[coef];
        end
      end else if (load_run && step_r == ARRIVE_POLY) begin
        poly_r[coef] <= (coef < LANES) ? bank_rdata[coef] : sym_t'(count_r == chk_t'(CHK_MAX));
      end
    end
  end

  // Divide T by (x - tau_j) on every tail lane
  // The quotient starts at T_(d-1) = 1, and sigma and T' trail it by one coefficient to keep one
  // multiply per path. Lanes past the tail start at 0, so their multipliers stay still. Sigma
  // and T' are cleared only when the division starts, because the bank may still be storing the
  // last job's values while T is built.
  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < CHK_MAX; lane++) begin
      if (accept) begin
        quot_r[lane] <= sym_t'(active[lane]);
      end else if (dividing && active_r[lane]) begin
        quot_r[lane] <= quot_product[lane] ^ coef_value;
      end else if (powering) begin
        quot_r[lane] <= distance_bit[lane] ? shared_product[lane] : power_square[lane];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < CHK_MAX; lane++) begin
      if (build_last) begin
        sigma_r[lane] <= '0;
        deriv_r[lane] <= '0;
      end else if (dividing && active_r[lane]) begin
        sigma_r[lane] <= sigma_r[lane] ^ shared_product[lane];
        deriv_r[lane] <= deriv_product[lane] ^ quot_r[lane];
      end else if (load_run && step_r == ARRIVE_DERIV) begin
        deriv_r[lane] <= bank_lane[lane];
      end else if (load_run && step_r == ARRIVE_SIGMA) begin
        sigma_r[lane] <= bank_lane[lane] ^ value_r[lane];
      end
    end
  end

  // Start a RESUME's lanes from the bank
  // Lane i reads the lane of the last pass that held its position, and every arrived lane adds
  // u = y T'(tau) w to sigma. The quotient lanes build w meanwhile, from 1 at acceptance. Only
  // check positions arrive, so n'-1-t fits five bits, and the extension symbol takes w = 1.
  always_comb begin
    for (int lane = 0; lane < CHK_MAX; lane++) begin
      distance[lane] = DISTANCE_W'(~(offset_r + tail_r[lane]));
      if (hdr_r.profile.ext && tail_r[lane] == EXT_POSITION) begin
        distance[lane] = '0;
      end
      distance_bit[lane] = distance[lane][power_bit];
      bank_lane[lane] = bank_rdata[source_r[lane]];
      value_factor[lane] = (step_r == STEP_SCALE) ? quot_r[lane] : deriv_r[lane];
      value_product[lane] = gf_mul(value_r[lane], value_factor[lane]);
    end
  end

  // Scale each new symbol by w, then by T' once the permuted T' is in
  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < CHK_MAX; lane++) begin
      if (accept) begin
        value_r[lane] <= i_resume.arrived[lane] ? i_resume.value[lane] : '0;
      end else if (load_run && (step_r == STEP_SCALE || step_r == STEP_DERIV)) begin
        value_r[lane] <= value_product[lane];
      end
    end
  end

  // Mark the bank rows to store once their values are final
  // T and the locations are final after the build and must be stored before the next job is
  // accepted. Sigma and T' can wait until the next job's build ends.
  assign early_final = (build_last && holds_context(hdr_r)) || load_last;
  assign late_final  = (divide_last && holds_context(hdr_r)) || load_last;

  // Store T and the locations first
  always_comb begin
    store_row = ROW_SIGMA;
    if (pending_r[ROW_TAU]) begin
      store_row = ROW_TAU;
    end else if (pending_r[ROW_POLY]) begin
      store_row = ROW_POLY;
    end else if (pending_r[ROW_DERIV]) begin
      store_row = ROW_DERIV;
    end
  end

  assign storing = (pending_r != '0);
  assign store_rows = storing ? bank_rows_t'(1 << store_row) : '0;
  assign early_stored = ((pending_r & ~store_rows & EARLY_ROWS) == '0);
  assign store_ctx = EARLY_ROWS[store_row] ? hdr_r.ctx : late_ctx_r;

  always_comb begin
    pending_nxt = pending_r & ~store_rows;
    if (early_final) begin
      pending_nxt = pending_nxt | EARLY_ROWS;
    end
    if (late_final) begin
      pending_nxt = pending_nxt | LATE_ROWS;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
    end else begin
      pending_r <= pending_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (late_final) begin
      late_ctx_r <= hdr_r.ctx;
    end
  end

  always_comb begin
    case (store_row)
      ROW_TAU:   bank_wdata = tau_r;
      ROW_POLY:  bank_wdata = poly_r[LANES-1:0];
      ROW_DERIV: bank_wdata = deriv_r;
      default:   bank_wdata = sigma_r;
    endcase
  end

  // Read the rows of a RESUME in row order, never while a store is pending
  assign bank_enable = storing || load_read;
  assign load_row    = bank_row_t'(step_r - STEP_READ);
  assign bank_addr   = storing ? {store_ctx, store_row} : {hdr_r.ctx, load_row};

  bth_ram_sp #(
      .DEPTH(BANK_DEPTH),
      .WIDTH(BANK_WIDTH)
  ) u_bank (
      .i_clk   (i_clk),
      .i_enable(bank_enable),
      .i_write (storing),
      .i_addr  (bank_addr),
      .i_wdata (bank_wdata),
      .o_rdata (bank_rdata)
  );

  // Record
  assign o_rec.hdr = hdr_r;
  assign o_rec.slot = slot_r;
  assign o_rec.held = held_r;
  assign o_rec.synd = synd_r;
  assign o_rec.rel_sum = rel_sum_r;
  assign o_rec.tail_rel = tail_rel_r;
  assign o_rec.tail = tail_r;
  assign o_rec.tau = tau_r;
  assign o_rec.sigma = sigma_r;
  assign o_rec.tail_deriv = deriv_r;
  assign o_rec.tail_poly = poly_r;

`ifndef SYNTHESIS
  logic rec_held;
  logic req_held;
  logic roots_found;
  logic deriv_nonzero;
  logic tail_in_code;
  logic taus_match;
  logic sources_in_tail;
  sym_t [CHK_MAX-1:0] tau_expected;
  localparam int unsigned PAYLOAD_W = $bits(
      soft_req_t
  ) + CHK_MAX * (POS_W + REL_W) + CHK_W + REL_SUM_W + $bits(
      resume_lanes_t
  );

  logic [PAYLOAD_W-1:0] req_payload;

  // Check every lane of the finished record and of the request
  always_comb begin
    roots_found = 1'b1;
    deriv_nonzero = 1'b1;
    tail_in_code = 1'b1;
    taus_match = 1'b1;
    sources_in_tail = 1'b1;
    for (int lane = 0; lane < CHK_MAX; lane++) begin
      if (hdr_r.op != OP_RESUME && active_r[lane] && quot_r[lane] != '0) begin
        roots_found = 1'b0;
      end
      tau_expected[lane] = gf_alpha_pow(tail_r[lane] + offset_r);
      if (hdr_r.profile.ext && tail_r[lane] == EXT_POSITION) begin
        tau_expected[lane] = '0;
      end
      if (active_r[lane] && tau_r[lane] != tau_expected[lane]) begin
        taus_match = 1'b0;
      end
      if (active[lane] ? (chk_t'(i_resume.source[lane]) >= i_tail_count) :
          (i_resume.arrived[lane] || i_resume.source[lane] != lane_t'(lane))) begin
        sources_in_tail = 1'b0;
      end
      if (active_r[lane] && deriv_r[lane] == '0) begin
        deriv_nonzero = 1'b0;
      end
      if (active[lane] && len_t'(i_tail[lane]) >= i_req.hdr.profile.n) begin
        tail_in_code = 1'b0;
      end
    end
  end

  // Scale the new symbols by T' only once the permuted T' is in, and before sigma arrives
  initial begin
    assert (ARRIVE_DERIV <= STEP_DERIV && STEP_DERIV < ARRIVE_SIGMA && STEP_SCALE < STEP_DERIV)
    else $fatal(1, "bth_newt: load steps out of order");
  end

  assign rec_held = o_rec_valid && !i_rec_ready;
  assign req_held = i_req_valid && !o_req_ready;
  assign req_payload = {i_req, i_tail, i_tail_rel, i_tail_count, i_rel_sum, i_resume};

  property p_rec_stable;
    @(posedge i_clk) disable iff (!i_rst_n) rec_held |=> o_rec_valid && $stable(
        o_rec
    );
  endproperty
  a_rec_stable :
  assert property (p_rec_stable);

  property p_req_stable;
    @(posedge i_clk) disable iff (!i_rst_n) req_held |=> i_req_valid && $stable(
        req_payload
    );
  endproperty
  a_req_stable :
  assert property (p_req_stable);

  property p_count_in_range;
    @(posedge i_clk) disable iff (!i_rst_n)
    accept |-> (i_tail_count >= chk_t'(CHK_MIN) && i_tail_count <= chk_t'(CHK_MAX) &&
                i_tail_count == i_req.hdr.profile.check);
  endproperty
  a_count_in_range :
  assert property (p_count_in_range);

  property p_tail_in_code;
    @(posedge i_clk) disable iff (!i_rst_n)
    accept |-> tail_in_code && (i_req.hdr.profile.punct >> i_tail_count) == '0;
  endproperty
  a_tail_in_code :
  assert property (p_tail_in_code);

  property p_steps_in_range;
    @(posedge i_clk) disable iff (!i_rst_n)
    (building || dividing) |-> step_r <= count_r && count_r <= chk_t'(CHK_MAX);
  endproperty
  a_steps_in_range :
  assert property (p_steps_in_range);

  // Every location is a root of T, and distinct positions give a nonzero T'
  property p_record_sound;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_rec_valid |-> roots_found && deriv_nonzero && taus_match && poly_r[count_r] == sym_t'(1);
  endproperty
  a_record_sound :
  assert property (p_record_sound);

  // A RESUME takes its lanes from inside the tail, and any other job takes none
  property p_resume_lanes;
    @(posedge i_clk) disable iff (!i_rst_n)
    accept |-> sources_in_tail && (resume_req || (i_resume.arrived == '0));
  endproperty
  a_resume_lanes :
  assert property (p_resume_lanes);

  // Sigma and T' are cleared for a build only after the bank has stored them
  property p_late_rows_stored;
    @(posedge i_clk) disable iff (!i_rst_n)
    build_last |-> (pending_r & ~store_rows & LATE_ROWS) == '0;
  endproperty
  a_late_rows_stored :
  assert property (p_late_rows_stored);

  // A RESUME reads the bank only after every store before it
  property p_load_alone;
    @(posedge i_clk) disable iff (!i_rst_n) (loading && step_r > STEP_READ) |-> !storing;
  endproperty
  a_load_alone :
  assert property (p_load_alone);
`endif

endmodule
