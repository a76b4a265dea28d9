// Reliability sort into the Newton order

module bth_sort
  import bth_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_req_valid,
    output logic                       o_req_ready,
    input  soft_req_t                  i_req,
    output logic                       o_rd_valid,
    input  logic                       i_rd_ready,
    output ws_rd_req_t                 o_rd,
    input  logic                       i_rd_rsp_valid,
    input  ws_row_data_t               i_rd_rsp_data,
    output logic                       o_tail_valid,
    input  logic                       i_tail_ready,
    output soft_req_t                  o_tail_req,
    output pos_t         [CHK_MAX-1:0] o_tail,
    output rel_t         [CHK_MAX-1:0] o_tail_rel,
    output chk_t                       o_tail_count,
    output rel_sum_t                   o_rel_sum,
    output logic                       o_busy
);

  localparam int unsigned BINS = REL_MAX + 1;
  localparam int unsigned LANES_W = $clog2(WS_ROW_SYMS);
  localparam int unsigned COUNT_W = LANES_W + 1;
  localparam int unsigned ROWS_W = WS_ROW_W + 1;
  localparam int unsigned PLACE_W = N_W + 1;

  // Places count from the first tail place, so the head is negative
  typedef logic signed [PLACE_W-1:0] place_t;
  typedef logic [COUNT_W-1:0] lane_count_t;
  typedef logic [ROWS_W-1:0] rows_t;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_SETUP,
    ST_RUN,
    ST_DONE
  } state_e;

  state_e state_r;
  state_e state_nxt;
  soft_req_t req_r;
  len_t first_tail;
  len_t first_tail_r;
  rows_t rows_r;

  // Row reads, two passes over the word
  rows_t rd_row_r;
  logic rd_second_r;
  logic rd_done_r;
  logic rd_fire;
  logic rd_last;

  // Row responses in request order
  rows_t rsp_row_r;
  logic rsp_second_r;
  logic rsp_last;

  // Stage 0 row with its lane flags
  logic s0_valid_r;
  logic s0_second_r;
  logic s0_last_r;
  pos_t s0_row_pos_r;
  rel_t [WS_ROW_SYMS-1:0] s0_rel_r;
  logic [WS_ROW_SYMS-1:0] s0_received_r;
  logic [WS_ROW_SYMS-1:0] s0_held_r;

  // Stage 1 lane places
  logic s1_valid_r;
  logic s1_last_r;
  logic [WS_ROW_SYMS-1:0] s1_tail_r;
  logic [WS_ROW_SYMS-1:0][CHK_IDX_W-1:0] s1_index_r;
  pos_t [WS_ROW_SYMS-1:0] s1_pos_r;
  rel_t [WS_ROW_SYMS-1:0] s1_rel_r;

  // Next free place of every reliability and of the held-back positions
  place_t [BINS-1:0] bin_place_r;
  place_t [BINS-1:0] bin_place_nxt;
  place_t held_place_r;
  place_t held_place_nxt;

  pos_t [CHK_MAX-1:0] tail_r;
  rel_t [CHK_MAX-1:0] tail_rel_r;
  rel_sum_t rel_sum_r;
  rel_sum_t row_rel_sum;

  // Lane flags of the arriving row
  logic [WS_ROW_SYMS-1:0] rsp_received;
  logic [WS_ROW_SYMS-1:0] rsp_held;

  // Lane places of the stage 0 row
  lane_count_t [BINS-1:0] bin_add;
  lane_count_t held_add;
  place_t [WS_ROW_SYMS-1:0] lane_place;
  logic [WS_ROW_SYMS-1:0] lane_tail;

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the reliabilities are sorted, the symbols of a row are read again by later stages
  sym_t [WS_ROW_SYMS-1:0] rsp_symbols;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rsp_symbols = i_rd_rsp_data.sym;

  // Hold every handshake off while reset is asserted
  assign o_req_ready = i_rst_n && (state_r == ST_IDLE);
  assign o_busy = i_rst_n && (state_r != ST_IDLE);
  assign o_tail_valid = i_rst_n && (state_r == ST_DONE);
  assign o_tail_req = req_r;
  assign o_tail = tail_r;
  assign o_tail_rel = tail_rel_r;
  assign o_tail_count = req_r.hdr.profile.check;
  assign o_rel_sum = rel_sum_r;

  assign o_rd_valid = i_rst_n && (state_r == ST_RUN) && !rd_done_r;
  assign o_rd.slot = req_r.slot;
  assign o_rd.row = ws_row_t'(rd_row_r);
  assign rd_fire = o_rd_valid && i_rd_ready;
  assign rd_last = (rd_row_r == rows_r - rows_t'(1));
  assign rsp_last = rsp_second_r && (rsp_row_r == rows_r - rows_t'(1));
  assign first_tail = data_len(req_r.hdr.profile.n, req_r.hdr.profile.check);

  // Flag received and held-back lanes from the row number
  always_comb begin
    len_t position;
    logic [CHK_IDX_W-1:0] check_index;
    for (int lane = 0; lane < WS_ROW_SYMS; lane++) begin
      position = len_t'({rsp_row_r, LANES_W'(lane)});
      check_index = CHK_IDX_W'(position - first_tail_r);
      rsp_held[lane] = (position < req_r.hdr.profile.n) && (position >= first_tail_r) &&
          req_r.hdr.profile.punct[check_index];
      rsp_received[lane] = (position < req_r.hdr.profile.n) && !rsp_held[lane];
    end
  end

  // Count the lanes each bin takes, by greater reliability in pass 1 and equal in pass 2
  always_comb begin
    for (int bin = 0; bin < BINS; bin++) begin
      bin_add[bin] = '0;
      for (int lane = 0; lane < WS_ROW_SYMS; lane++) begin
        if (s0_received_r[lane] &&
            (s0_second_r ? (s0_rel_r[lane] == rel_t'(bin)) : (s0_rel_r[lane] > rel_t'(bin)))) begin
          bin_add[bin] = bin_add[bin] + lane_count_t'(1);
        end
      end
    end
    held_add = '0;
    row_rel_sum = '0;
    for (int lane = 0; lane < WS_ROW_SYMS; lane++) begin
      held_add = held_add + lane_count_t'(s0_held_r[lane]);
      if (s0_received_r[lane]) begin
        row_rel_sum = row_rel_sum + rel_sum_t'(s0_rel_r[lane]);
      end
    end
  end

  // Place each lane after the earlier lanes of its own bin
  always_comb begin
    lane_count_t ahead;
    for (int lane = 0; lane < WS_ROW_SYMS; lane++) begin
      ahead = '0;
      for (int earlier = 0; earlier < lane; earlier++) begin
        if (s0_held_r[lane] ? s0_held_r[earlier] :
            (s0_received_r[earlier] && (s0_rel_r[earlier] == s0_rel_r[lane]))) begin
          ahead = ahead + lane_count_t'(1);
        end
      end
      lane_place[lane] = (s0_held_r[lane] ? held_place_r : bin_place_r[s0_rel_r[lane]]) +
          place_t'(ahead);
      lane_tail[lane] = (s0_received_r[lane] || s0_held_r[lane]) && !lane_place[lane][PLACE_W-1];
    end
  end

  // Start every bin at minus the head length, and the held-back positions after the received ones
  always_comb begin
    bin_place_nxt  = bin_place_r;
    held_place_nxt = held_place_r;
    if (state_r == ST_SETUP) begin
      for (int bin = 0; bin < BINS; bin++) begin
        bin_place_nxt[bin] = -place_t'(first_tail);
      end
      held_place_nxt = place_t'(req_r.hdr.profile.check) -
          place_t'(mask_count(req_r.hdr.profile.punct));
    end else if (s0_valid_r) begin
      for (int bin = 0; bin < BINS; bin++) begin
        bin_place_nxt[bin] = bin_place_r[bin] + place_t'(bin_add[bin]);
      end
      if (s0_second_r) begin
        held_place_nxt = held_place_r + place_t'(held_add);
      end
    end
  end

  // Control
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      ST_IDLE: begin
        if (o_req_ready && i_req_valid) begin
          state_nxt = ST_SETUP;
        end
      end
      ST_SETUP: state_nxt = ST_RUN;
      ST_RUN: begin
        if (s1_valid_r && s1_last_r) begin
          state_nxt = ST_DONE;
        end
      end
      ST_DONE: begin
        if (i_tail_ready) begin
          state_nxt = ST_IDLE;
        end
      end
      default:  state_nxt = ST_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      rd_row_r <= '0;
      rd_second_r <= 1'b0;
      rd_done_r <= 1'b0;
      rsp_row_r <= '0;
      rsp_second_r <= 1'b0;
      s0_valid_r <= 1'b0;
      s1_valid_r <= 1'b0;
    end else begin
      state_r <= state_nxt;

      // Step the read row, pass 2 straight after pass 1
      if (state_r == ST_SETUP) begin
        rd_row_r <= '0;
        rd_second_r <= 1'b0;
        rd_done_r <= 1'b0;
      end else if (rd_fire) begin
        rd_row_r <= rd_last ? '0 : rd_row_r + rows_t'(1);
        rd_second_r <= rd_second_r || rd_last;
        rd_done_r <= rd_second_r && rd_last;
      end

      // Step the response row the same way
      if (state_r == ST_SETUP) begin
        rsp_row_r <= '0;
        rsp_second_r <= 1'b0;
      end else if (i_rd_rsp_valid) begin
        rsp_row_r <= (rsp_row_r == rows_r - rows_t'(1)) ? '0 : rsp_row_r + rows_t'(1);
        rsp_second_r <= rsp_second_r || (rsp_row_r == rows_r - rows_t'(1));
      end

      s0_valid_r <= i_rd_rsp_valid;
      s1_valid_r <= s0_valid_r && s0_second_r;
    end
  end

  // Job fields, loaded at acceptance and setup
  always_ff @(posedge i_clk) begin
    if (o_req_ready && i_req_valid) begin
      req_r <= i_req;
    end
    if (state_r == ST_SETUP) begin
      first_tail_r <= first_tail;
      rows_r <= rows_t'((req_r.hdr.profile.n + len_t'(WS_ROW_SYMS - 1)) >> LANES_W);
    end
  end

  // Row data and places need no reset, every use is qualified by a valid bit
  always_ff @(posedge i_clk) begin
    bin_place_r  <= bin_place_nxt;
    held_place_r <= held_place_nxt;

    if (i_rd_rsp_valid) begin
      s0_second_r <= rsp_second_r;
      s0_last_r <= rsp_last;
      s0_row_pos_r <= pos_t'({rsp_row_r, LANES_W'(0)});
      s0_rel_r <= i_rd_rsp_data.rel;
      s0_received_r <= rsp_received;
      s0_held_r <= rsp_held;
    end

    if (s0_valid_r) begin
      s1_last_r <= s0_last_r;
      for (int lane = 0; lane < WS_ROW_SYMS; lane++) begin
        s1_tail_r[lane]  <= lane_tail[lane];
        s1_index_r[lane] <= lane_place[lane][CHK_IDX_W-1:0];
        s1_pos_r[lane]   <= s0_row_pos_r + pos_t'(lane);
        s1_rel_r[lane]   <= s0_received_r[lane] ? s0_rel_r[lane] : '0;
      end
    end

    // Write the tail places of the row with their reliabilities, zero for held-back positions
    if (state_r == ST_SETUP) begin
      tail_r <= '0;
      tail_rel_r <= '0;
    end else if (s1_valid_r) begin
      for (int lane = 0; lane < WS_ROW_SYMS; lane++) begin
        if (s1_tail_r[lane]) begin
          tail_r[s1_index_r[lane]] <= s1_pos_r[lane];
          tail_rel_r[s1_index_r[lane]] <= s1_rel_r[lane];
        end
      end
    end

    // Add up the received reliabilities in the first pass
    if (state_r == ST_SETUP) begin
      rel_sum_r <= '0;
    end else if (s0_valid_r && !s0_second_r) begin
      rel_sum_r <= rel_sum_r + row_rel_sum;
    end
  end

`ifndef SYNTHESIS
  logic [CHK_MAX-1:0] written_r;
  logic [ROWS_W:0] outstanding_r;
  logic [CHK_MAX-1:0] row_writes;
  logic rd_held;
  logic tail_held;
  localparam int unsigned PAYLOAD_W = $bits(
      soft_req_t
  ) + CHK_MAX * (POS_W + REL_W) + CHK_W + REL_SUM_W;

  logic [PAYLOAD_W-1:0] tail_payload;

  // Mark the tail places of a row
  always_comb begin
    row_writes = '0;
    for (int lane = 0; lane < WS_ROW_SYMS; lane++) begin
      if (s1_tail_r[lane]) begin
        row_writes[s1_index_r[lane]] = 1'b1;
      end
    end
  end

  // Track tail writes and reads in flight
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || state_r == ST_SETUP) begin
      written_r <= '0;
      outstanding_r <= '0;
    end else begin
      if (s1_valid_r) begin
        written_r <= written_r | row_writes;
      end
      outstanding_r <= outstanding_r + (ROWS_W + 1)'(rd_fire) - (ROWS_W + 1)'(i_rd_rsp_valid);
    end
  end

  assign rd_held = o_rd_valid && !i_rd_ready;
  assign tail_held = o_tail_valid && !i_tail_ready;
  assign tail_payload = {o_tail_req, o_tail, o_tail_rel, o_tail_count, o_rel_sum};

  property p_req_profile;
    @(posedge i_clk) disable iff (!i_rst_n)
    (i_req_valid && o_req_ready) |->
      (i_req.hdr.profile.check >= chk_t'(CHK_MIN) && i_req.hdr.profile.check <= chk_t'(CHK_MAX) &&
       i_req.hdr.profile.n > len_t'(i_req.hdr.profile.check) && i_req.hdr.profile.n <= len_t'(N_MAX));
  endproperty
  a_req_profile :
  assert property (p_req_profile);

  property p_rd_stable;
    @(posedge i_clk) disable iff (!i_rst_n) rd_held |=> o_rd_valid && $stable(
        o_rd
    );
  endproperty
  a_rd_stable :
  assert property (p_rd_stable);

  property p_rsp_expected;
    @(posedge i_clk) disable iff (!i_rst_n) i_rd_rsp_valid |-> (state_r == ST_RUN && outstanding_r != '0);
  endproperty
  a_rsp_expected :
  assert property (p_rsp_expected);

  property p_tail_stable;
    @(posedge i_clk) disable iff (!i_rst_n) tail_held |=> o_tail_valid && $stable(
        tail_payload
    );
  endproperty
  a_tail_stable :
  assert property (p_tail_stable);

  // Every tail place is written exactly once per word
  property p_tail_written_once;
    @(posedge i_clk) disable iff (!i_rst_n) s1_valid_r |-> (written_r & row_writes) == '0;
  endproperty
  a_tail_written_once :
  assert property (p_tail_written_once);

  property p_tail_complete;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_tail_valid |-> (written_r == CHK_MAX'((64'(1) << o_tail_count) - 64'(1)) && outstanding_r == '0);
  endproperty
  a_tail_complete :
  assert property (p_tail_complete);
`endif

endmodule
