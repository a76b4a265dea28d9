// Descriptor fetch and prefetch buffers

module bth_cmdq_fetch
  import bth_pkg::*;
  import bth_cmdq_pkg::*;
#(
    parameter int unsigned QUEUE_COUNT  = NUM_QUEUES,
    parameter int unsigned RING_INDEX_W = RING_IDX_W
) (
    input  logic                                             i_clk,
    input  logic                                             i_rst_n,
    input  logic         [QUEUE_COUNT-1:0]                   i_fetch_enable,
    input  ring_idx_t    [QUEUE_COUNT-1:0]                   i_prod,
    input  logic         [QUEUE_COUNT-1:0][             3:0] i_size_log2,
    input  addr_t        [QUEUE_COUNT-1:0]                   i_desc_base,
    input  logic         [QUEUE_COUNT-1:0]                   i_start,
    input  logic         [QUEUE_COUNT-1:0][RING_INDEX_W-1:0] i_start_index,
    output logic                                             o_desc_rd_valid,
    input  logic                                             i_desc_rd_ready,
    output desc_rd_req_t                                     o_desc_rd,
    input  logic                                             i_desc_rsp_valid,
    output logic                                             o_desc_rsp_ready,
    input  desc_rd_rsp_t                                     i_desc_rsp,
    output logic         [QUEUE_COUNT-1:0]                   o_head_valid,
    output pf_desc_t     [QUEUE_COUNT-1:0]                   o_head,
    input  logic         [QUEUE_COUNT-1:0]                   i_pop,
    output logic         [QUEUE_COUNT-1:0]                   o_pending
);

  localparam int unsigned SLOTS = PREFETCH_PER_QUEUE;
  localparam int unsigned SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam int unsigned SLOT_COUNT_W = $clog2(SLOTS + 1);
  localparam int unsigned BEAT_W = $clog2(DESC_BEATS);
  localparam int unsigned ADDR_HALF_W = AXI_ADDR_W;

  logic [QUEUE_COUNT-1:0] want;
  logic [QUEUE_COUNT-1:0] grant;
  queue_t grant_queue;
  queue_t last_grant_r;
  logic load;
  logic req_valid_r;
  desc_rd_req_t req_r;
  logic [QUEUE_COUNT-1:0][RING_INDEX_W-1:0] fetch_index;

  // Pick the next queue to fetch, round robin
  always_comb begin
    grant = '0;
    grant_queue = '0;
    for (int step = 1; step <= QUEUE_COUNT; step++) begin
      int unsigned candidate;
      candidate = int'(last_grant_r) + step;
      if (candidate >= QUEUE_COUNT) begin
        candidate = candidate - QUEUE_COUNT;
      end
      if (want[candidate] && (grant == '0)) begin
        grant[candidate] = 1'b1;
        grant_queue = queue_t'(candidate);
      end
    end
  end

  assign load = (want != '0) && (!req_valid_r || i_desc_rd_ready);

  // Hold the read request until accepted
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
      req_r <= '0;
      last_grant_r <= '0;
    end else if (load) begin
      req_valid_r <= 1'b1;
      req_r.queue_id <= grant_queue;
      req_r.addr <= i_desc_base[grant_queue] + (addr_t'(fetch_index[grant_queue]) << DESC_SHIFT);
      last_grant_r <= grant_queue;
    end else if (i_desc_rd_ready) begin
      req_valid_r <= 1'b0;
    end
  end

  assign o_desc_rd_valid = req_valid_r;
  assign o_desc_rd = req_r;

  // Every read has its slot reserved before it is requested
  assign o_desc_rsp_ready = 1'b1;

  for (genvar q = 0; q < QUEUE_COUNT; q++) begin : g_queue
    logic [RING_INDEX_W-1:0] fetch_index_r;
    logic [RING_INDEX_W-1:0] index_mask;
    logic [SLOT_COUNT_W-1:0] count_r;
    logic [SLOT_W-1:0] fill_slot_r;
    logic [SLOT_W-1:0] head_slot_r;
    logic [BEAT_W-1:0] beat_r;
    logic [SLOTS-1:0] ready_r;
    pf_desc_t slot_r[SLOTS];
    logic reserve;
    logic beat_valid;
    logic [SLOT_W-1:0] fill_slot_next;
    logic [SLOT_W-1:0] head_slot_next;

    assign index_mask = RING_INDEX_W'(ring_mask(i_size_log2[q]));
    assign fetch_index[q] = fetch_index_r;
    assign want[q] = i_fetch_enable[q]
        && ((RING_INDEX_W'(i_prod[q]) & index_mask) != fetch_index_r)
        && (count_r < SLOT_COUNT_W'(SLOTS));
    assign reserve = load && grant[q];
    assign beat_valid = i_desc_rsp_valid && (i_desc_rsp.queue_id == queue_t'(q));
    assign fill_slot_next = (32'(fill_slot_r) == SLOTS - 1) ? '0 : fill_slot_r + 1'b1;
    assign head_slot_next = (32'(head_slot_r) == SLOTS - 1) ? '0 : head_slot_r + 1'b1;

    // Advance the fetch index and the slot count
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        fetch_index_r <= '0;
        count_r <= '0;
      end else begin
        if (i_start[q]) begin
          fetch_index_r <= i_start_index[q];
        end else if (reserve) begin
          fetch_index_r <= (fetch_index_r + 1'b1) & index_mask;
        end
        if (reserve && !i_pop[q]) begin
          count_r <= count_r + 1'b1;
        end else if (i_pop[q] && !reserve) begin
          count_r <= count_r - 1'b1;
        end
      end
    end

    // Track beats, filled slots and the head slot
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        fill_slot_r <= '0;
        head_slot_r <= '0;
        beat_r <= '0;
        ready_r <= '0;
      end else begin
        if (beat_valid) begin
          beat_r <= beat_r + 1'b1;
          if (i_desc_rsp.last) begin
            beat_r <= '0;
            fill_slot_r <= fill_slot_next;
            ready_r[fill_slot_r] <= 1'b1;
          end
        end
        if (i_pop[q]) begin
          head_slot_r <= head_slot_next;
          ready_r[head_slot_r] <= 1'b0;
        end
      end
    end

    // Store descriptor words
    always_ff @(posedge i_clk) begin
      if (beat_valid) begin
        case (beat_r)
          BEAT_W'(WORD_CONTROL): begin
            slot_r[fill_slot_r].word0 <= desc_word0_t'(i_desc_rsp.data);
            slot_r[fill_slot_r].read_err <= i_desc_rsp.err;
          end
          BEAT_W'(WORD_SRC): begin
            slot_r[fill_slot_r].src <= i_desc_rsp.data[ADDR_HALF_W-1:0];
            slot_r[fill_slot_r].src_high <= |i_desc_rsp.data[63:ADDR_HALF_W];
            slot_r[fill_slot_r].read_err <= slot_r[fill_slot_r].read_err | i_desc_rsp.err;
          end
          BEAT_W'(WORD_REL): begin
            slot_r[fill_slot_r].rel <= i_desc_rsp.data[ADDR_HALF_W-1:0];
            slot_r[fill_slot_r].rel_high <= |i_desc_rsp.data[63:ADDR_HALF_W];
            slot_r[fill_slot_r].read_err <= slot_r[fill_slot_r].read_err | i_desc_rsp.err;
          end
          BEAT_W'(WORD_DST): begin
            slot_r[fill_slot_r].dst <= i_desc_rsp.data[ADDR_HALF_W-1:0];
            slot_r[fill_slot_r].dst_high <= |i_desc_rsp.data[63:ADDR_HALF_W];
            slot_r[fill_slot_r].read_err <= slot_r[fill_slot_r].read_err | i_desc_rsp.err;
          end
        endcase
      end
    end

    assign o_head_valid[q] = ready_r[head_slot_r];
    assign o_head[q] = slot_r[head_slot_r];
    assign o_pending[q] = (count_r != '0);

`ifndef SYNTHESIS
    logic [SLOT_COUNT_W-1:0] reads_open_r;
    logic request_done;
    logic response_done;
    logic [RING_INDEX_W-1:0] last_index;

    assign request_done = req_valid_r && i_desc_rd_ready && (req_r.queue_id == queue_t'(q));
    assign response_done = beat_valid && i_desc_rsp.last;
    assign last_index = (fetch_index_r - 1'b1) & index_mask;

    // Count reads between request and last beat
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        reads_open_r <= '0;
      end else if (request_done && !response_done) begin
        reads_open_r <= reads_open_r + 1'b1;
      end else if (response_done && !request_done) begin
        reads_open_r <= reads_open_r - 1'b1;
      end
    end

    property p_count_bounded;
      @(posedge i_clk) disable iff (!i_rst_n) count_r <= SLOT_COUNT_W'(SLOTS);
    endproperty
    a_count_bounded :
    assert property (p_count_bounded);

    property p_beat_expected;
      @(posedge i_clk) disable iff (!i_rst_n) beat_valid |-> (reads_open_r != '0);
    endproperty
    a_beat_expected :
    assert property (p_beat_expected);

    property p_last_on_final_beat;
      @(posedge i_clk) disable iff (!i_rst_n)
      beat_valid |-> (i_desc_rsp.last == (32'(beat_r) == DESC_BEATS - 1));
    endproperty
    a_last_on_final_beat :
    assert property (p_last_on_final_beat);

    property p_pop_ready;
      @(posedge i_clk) disable iff (!i_rst_n) i_pop[q] |-> o_head_valid[q];
    endproperty
    a_pop_ready :
    assert property (p_pop_ready);

    property p_start_idle;
      @(posedge i_clk) disable iff (!i_rst_n) i_start[q] |-> (count_r == '0);
    endproperty
    a_start_idle :
    assert property (p_start_idle);

    // Written as |-> ##1 because this Verilator release evaluates |=> in a generate block
    // with the signals of another iteration
    property p_request_in_ring_order;
      @(posedge i_clk) disable iff (!i_rst_n)
      reserve |-> ##1 (o_desc_rd.addr == i_desc_base[q] + (addr_t'(last_index) << DESC_SHIFT));
    endproperty
    a_request_in_ring_order :
    assert property (p_request_in_ring_order);
`endif
  end

`ifndef SYNTHESIS
  property p_request_held;
    @(posedge i_clk) disable iff (!i_rst_n) o_desc_rd_valid && !i_desc_rd_ready |=> o_desc_rd_valid;
  endproperty
  a_request_held :
  assert property (p_request_held);

  property p_request_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (o_desc_rd_valid && !i_desc_rd_ready) |=> $stable(
        o_desc_rd
    );
  endproperty
  a_request_stable :
  assert property (p_request_stable);

  property p_response_ready;
    @(posedge i_clk) disable iff (!i_rst_n) o_desc_rsp_ready;
  endproperty
  a_response_ready :
  assert property (p_response_ready);
`endif

endmodule
