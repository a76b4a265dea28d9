// Queue states, in-order status records and tag retirement

module bth_cmdq_status
  import bth_pkg::*;
  import bth_cmdq_pkg::*;
#(
    parameter int unsigned QUEUE_COUNT = NUM_QUEUES,
    parameter int unsigned RING_INDEX_W = RING_IDX_W,
    parameter int unsigned TAG_COUNT = NUM_TAGS,
    parameter int unsigned TAG_LIMIT = TAGS_PER_QUEUE_MAX,
    parameter int unsigned WRITES_PER_QUEUE = STATUS_WRITES_PER_QUEUE,
    localparam int unsigned TAG_COUNT_W = $clog2(TAG_LIMIT + 1)
) (
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    input  queue_cfg_t  [QUEUE_COUNT-1:0]                   i_queue_cfg,
    input  logic        [QUEUE_COUNT-1:0]                   i_queue_abort,
    input  logic        [QUEUE_COUNT-1:0]                   i_cons_load,
    input  ring_idx_t                                       i_cons_load_value,
    output queue_stat_t [QUEUE_COUNT-1:0]                   o_queue_stat,
    input  logic                                            i_alloc_valid,
    input  queue_t                                          i_alloc_queue,
    input  tag_t                                            i_alloc_tag,
    input  logic        [QUEUE_COUNT-1:0]                   i_fetch_pending,
    input  logic        [  TAG_COUNT-1:0]                   i_tag_done,
    output tag_t                                            o_read_tag,
    input  outcome_t                                        i_read_outcome,
    input  logic        [           15:0]                   i_read_user_tag,
    input  ctx_t                                            i_read_ctx,
    output logic                                            o_stat_wr_valid,
    input  logic                                            i_stat_wr_ready,
    output status_wr_t                                      o_stat_wr,
    output logic                                            o_stat_sent_valid,
    output tag_t                                            o_stat_sent_tag,
    input  logic                                            i_stat_rsp_valid,
    input  logic                                            i_stat_rsp_err,
    output logic                                            o_retire_valid,
    output tag_t                                            o_retire_tag,
    output logic                                            o_tag_free_valid,
    output tag_t                                            o_tag_free,
    output logic                                            o_tag_free_park,
    output logic        [QUEUE_COUNT-1:0][ TAG_COUNT_W-1:0] o_queue_tags,
    output logic        [QUEUE_COUNT-1:0]                   o_fetch_enable,
    output logic        [QUEUE_COUNT-1:0]                   o_start,
    output logic        [QUEUE_COUNT-1:0][RING_INDEX_W-1:0] o_start_index,
    output logic        [QUEUE_COUNT-1:0]                   o_stop,
    output logic        [QUEUE_COUNT-1:0]                   o_aborted,
    output logic        [QUEUE_COUNT-1:0]                   o_evt_done,
    output logic        [QUEUE_COUNT-1:0]                   o_evt_abort_done,
    output logic                                            o_evt_status_err,
    output queue_t                                          o_evt_status_err_queue,
    output addr_t                                           o_evt_status_err_addr,
    output logic                                            o_busy
);

  localparam int unsigned TAG_INDEX_W = (TAG_COUNT > 1) ? $clog2(TAG_COUNT) : 1;
  localparam int unsigned OPEN_DEPTH = QUEUE_COUNT * WRITES_PER_QUEUE;
  localparam int unsigned OPEN_COUNT_W = $clog2(OPEN_DEPTH + 1);
  localparam int unsigned FLIGHT_W = $clog2(WRITES_PER_QUEUE + 1);

  qstate_e [QUEUE_COUNT-1:0] state_r;
  logic [QUEUE_COUNT-1:0][RING_INDEX_W-1:0] cons_r;
  logic [QUEUE_COUNT-1:0][RING_INDEX_W-1:0] index_mask;
  logic [QUEUE_COUNT-1:0][FLIGHT_W-1:0] flight_r;
  logic [QUEUE_COUNT-1:0] aborted_r;
  logic [QUEUE_COUNT-1:0] enable_r;
  logic [QUEUE_COUNT-1:0][15:0] drain_count_r;

  logic [QUEUE_COUNT-1:0] order_valid;
  logic [QUEUE_COUNT-1:0] order_push_ready;
  tag_t [QUEUE_COUNT-1:0] head_tag;
  logic [QUEUE_COUNT-1:0] head_done;
  logic [QUEUE_COUNT-1:0] empty;
  logic [QUEUE_COUNT-1:0] retire_pop;
  logic [QUEUE_COUNT-1:0] send_valid;
  tag_t [QUEUE_COUNT-1:0] send_tag;
  logic [QUEUE_COUNT-1:0] send_pop;
  logic [QUEUE_COUNT-1:0] send_push_ready;

  logic [QUEUE_COUNT-1:0] write_ready;
  logic [QUEUE_COUNT-1:0] write_grant;
  queue_t write_queue;
  queue_t last_write_r;
  logic write_load;
  logic stat_valid_r;
  status_wr_t stat_r;
  status_word0_t word0;
  status_word1_t word1;
  logic stat_accept;
  logic [RING_INDEX_W-1:0] send_index;

  logic open_valid;
  logic open_push_ready;
  // Only PARKED of the record being sent is kept for its response
  /* verilator lint_off UNUSEDSIGNAL */
  status_word0_t stat_word0;
  /* verilator lint_on UNUSEDSIGNAL */
  open_wr_t open_push;
  open_wr_t open_head;
  queue_t rsp_queue;
  logic [OPEN_COUNT_W-1:0] open_count;

  logic [QUEUE_COUNT-1:0] drain_ready;
  logic drain;
  queue_t drain_queue;
  logic retire;
  queue_t retire_queue;
  logic rsp_live;
  logic rsp_late;
  logic rsp_ok;
  logic rsp_err;

  logic tag_free_valid_r;
  tag_t tag_free_r;
  logic tag_free_park_r;
  logic [QUEUE_COUNT-1:0] evt_done_r;
  logic [QUEUE_COUNT-1:0] evt_abort_done_r;
  logic evt_status_err_r;
  queue_t evt_status_err_queue_r;
  addr_t evt_status_err_addr_r;

  // Tags of each queue in descriptor order
  for (genvar q = 0; q < QUEUE_COUNT; q++) begin : g_order
    logic [TAG_COUNT_W-1:0] order_count;
    logic [TAG_COUNT_W-1:0] send_count;

    bth_fifo #(
        .WIDTH($bits(tag_t)),
        .DEPTH(TAG_LIMIT)
    ) u_order (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push_valid(i_alloc_valid && (i_alloc_queue == queue_t'(q))),
        .o_push_ready(order_push_ready[q]),
        .i_push_data (i_alloc_tag),
        .o_pop_valid (order_valid[q]),
        .i_pop_ready (retire_pop[q]),
        .o_pop_data  (head_tag[q]),
        .o_count     (order_count)
    );

    // Keep a second copy of the order for the records not yet sent
    bth_fifo #(
        .WIDTH($bits(tag_t)),
        .DEPTH(TAG_LIMIT)
    ) u_send (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push_valid(i_alloc_valid && (i_alloc_queue == queue_t'(q))),
        .o_push_ready(send_push_ready[q]),
        .i_push_data (i_alloc_tag),
        .o_pop_valid (send_valid[q]),
        .i_pop_ready (send_pop[q]),
        .o_pop_data  (send_tag[q]),
        .o_count     (send_count)
    );

    assign o_queue_tags[q] = order_count;
    assign index_mask[q] = RING_INDEX_W'(ring_mask(i_queue_cfg[q].size_log2));
    assign head_done[q] = order_valid[q] && i_tag_done[head_tag[q][TAG_INDEX_W-1:0]];
    assign empty[q] = !order_valid[q] && !i_fetch_pending[q];
    assign write_ready[q] = send_valid[q] && i_tag_done[send_tag[q][TAG_INDEX_W-1:0]]
        && (32'(flight_r[q]) < WRITES_PER_QUEUE) && (state_r[q] != QSTATE_ERROR);

    // Drain only behind the records still in flight, which retire by their responses
    assign drain_ready[q] = head_done[q] && (flight_r[q] == '0) && (state_r[q] == QSTATE_ERROR);
    assign send_pop[q] = (write_load && write_grant[q]) || (drain && (drain_queue == queue_t'(q)));

`ifndef SYNTHESIS
    // Every held tag is either unsent or in flight
    property p_send_behind_order;
      @(posedge i_clk) disable iff (!i_rst_n)
      32'(order_count) == 32'(send_count) + 32'(flight_r[q]);
    endproperty
    a_send_behind_order :
    assert property (p_send_behind_order);
`endif
  end

  // Pick the next status record to write, round robin
  always_comb begin
    write_grant = '0;
    write_queue = '0;
    for (int step = 1; step <= QUEUE_COUNT; step++) begin
      int unsigned candidate;
      candidate = int'(last_write_r) + step;
      if (candidate >= QUEUE_COUNT) begin
        candidate = candidate - QUEUE_COUNT;
      end
      if (write_ready[candidate] && (write_grant == '0)) begin
        write_grant[candidate] = 1'b1;
        write_queue = queue_t'(candidate);
      end
    end
  end

  assign write_load = !stat_valid_r && (write_ready != '0);
  assign o_read_tag = send_tag[write_queue];

  // Name the job whose record starts its write, so a claim on its context can wait
  assign o_stat_sent_valid = write_load;
  assign o_stat_sent_tag = send_tag[write_queue];

  // Place the record behind those already in flight
  assign send_index = (cons_r[write_queue] + RING_INDEX_W'(flight_r[write_queue]))
      & index_mask[write_queue];

  // Build the record from the oldest unsent tag of the granted queue
  always_comb begin
    word0 = '0;
    word0.result = i_read_outcome.result;
    word0.detail = i_read_outcome.detail;
    word0.user_tag = i_read_user_tag;
    word0.errors = i_read_outcome.errors;
    word0.erasures = i_read_outcome.erasures;
    word0.ctx = i_read_ctx;
    word0.soft_path = i_read_outcome.soft_path;
    word0.parked = i_read_outcome.parked;
    word1 = '0;
    word1.gd = 16'(i_read_outcome.gd);
    word1.desc_index = 16'(send_index);
  end

  // Hold the status write until accepted
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stat_valid_r <= 1'b0;
      stat_r <= '0;
      last_write_r <= '0;
    end else if (write_load) begin
      stat_valid_r <= 1'b1;
      stat_r.queue_id <= write_queue;
      stat_r.addr <= i_queue_cfg[write_queue].status_base + (addr_t'(send_index) << STATUS_SHIFT);
      stat_r.record <= {word1, word0};
      last_write_r <= write_queue;
    end else if (i_stat_wr_ready) begin
      stat_valid_r <= 1'b0;
    end
  end

  assign o_stat_wr_valid = stat_valid_r;
  assign o_stat_wr = stat_r;
  assign stat_accept = stat_valid_r && i_stat_wr_ready;

  // Queues and parked flags of the status writes awaiting a response
  assign stat_word0 = status_word0_t'(stat_r.record[63:0]);
  assign open_push.parked = stat_word0.parked;
  assign open_push.queue_id = stat_r.queue_id;

  bth_fifo #(
      .WIDTH($bits(open_wr_t)),
      .DEPTH(OPEN_DEPTH)
  ) u_open (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(stat_accept),
      .o_push_ready(open_push_ready),
      .i_push_data (open_push),
      .o_pop_valid (open_valid),
      .i_pop_ready (i_stat_rsp_valid),
      .o_pop_data  (open_head),
      .o_count     (open_count)
  );

  assign rsp_queue = open_head.queue_id;

  // Retire one tag a cycle, a status response ahead of a drain
  always_comb begin
    drain_queue = '0;
    for (int q = QUEUE_COUNT - 1; q >= 0; q--) begin
      if (drain_ready[q]) begin
        drain_queue = queue_t'(q);
      end
    end
  end

  assign drain = !i_stat_rsp_valid && (drain_ready != '0);
  assign retire = i_stat_rsp_valid || drain;
  assign retire_queue = i_stat_rsp_valid ? rsp_queue : drain_queue;
  // A response that reaches a queue already in error belongs to a record sent before the
  // failure. It counts as a drain and moves neither CONS nor the error registers.
  assign rsp_late = i_stat_rsp_valid && (state_r[rsp_queue] == QSTATE_ERROR);
  assign rsp_live = i_stat_rsp_valid && !rsp_late;
  assign rsp_ok = rsp_live && !i_stat_rsp_err;
  assign rsp_err = rsp_live && i_stat_rsp_err;

  always_comb begin
    retire_pop = '0;
    retire_pop[retire_queue] = retire;
  end

  assign o_retire_valid = retire;
  assign o_retire_tag   = head_tag[retire_queue];

  // Queue state machines
  for (genvar q = 0; q < QUEUE_COUNT; q++) begin : g_queue
    logic enable;
    logic start;
    logic abort;
    logic ok_here;
    logic err_here;
    logic drain_here;
    logic late_here;
    logic [RING_INDEX_W-1:0] cons_loaded;
    qstate_e state_nxt;

    assign enable = i_queue_cfg[q].enable;
    assign abort = i_queue_abort[q];
    assign ok_here = rsp_ok && (rsp_queue == queue_t'(q));
    assign err_here = rsp_err && (rsp_queue == queue_t'(q));
    assign drain_here = drain && (drain_queue == queue_t'(q));
    assign late_here = rsp_late && (rsp_queue == queue_t'(q));
    assign start = (state_r[q] == QSTATE_DISABLED) && enable && !enable_r[q] && !abort;
    assign cons_loaded = (i_cons_load[q] && (state_r[q] == QSTATE_DISABLED))
        ? (RING_INDEX_W'(i_cons_load_value) & index_mask[q])
        : (cons_r[q] & index_mask[q]);

    always_comb begin
      state_nxt = state_r[q];
      case (state_r[q])
        QSTATE_DISABLED: begin
          if (abort) begin
            state_nxt = QSTATE_ABORTING;
          end else if (start) begin
            state_nxt = QSTATE_RUNNING;
          end
        end
        QSTATE_RUNNING: begin
          if (err_here) begin
            state_nxt = QSTATE_ERROR;
          end else if (abort) begin
            state_nxt = QSTATE_ABORTING;
          end else if (!enable && empty[q]) begin
            state_nxt = QSTATE_DISABLED;
          end
        end
        QSTATE_ABORTING: begin
          if (err_here) begin
            state_nxt = QSTATE_ERROR;
          end else if (empty[q] && aborted_r[q]) begin
            state_nxt = QSTATE_DISABLED;
          end
        end
        default: begin
          if (empty[q] && !enable) begin
            state_nxt = QSTATE_DISABLED;
          end
        end
      endcase
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        state_r[q] <= QSTATE_DISABLED;
        cons_r[q] <= '0;
        flight_r[q] <= '0;
        aborted_r[q] <= 1'b0;
        enable_r[q] <= 1'b0;
        drain_count_r[q] <= '0;
      end else begin
        state_r[q]  <= state_nxt;
        enable_r[q] <= enable;

        if (ok_here) begin
          cons_r[q] <= (cons_r[q] + 1'b1) & index_mask[q];
        end else if (state_r[q] == QSTATE_DISABLED) begin
          cons_r[q] <= cons_loaded;
        end

        flight_r[q] <= flight_r[q] + FLIGHT_W'(write_load && write_grant[q])
            - FLIGHT_W'(i_stat_rsp_valid && (rsp_queue == queue_t'(q)));

        // Hold the abort until the queue has nothing left
        if (abort) begin
          aborted_r[q] <= 1'b1;
        end else if (empty[q]) begin
          aborted_r[q] <= 1'b0;
        end

        if (err_here) begin
          drain_count_r[q] <= '0;
        end else if (drain_here || late_here) begin
          drain_count_r[q] <= drain_count_r[q] + 1'b1;
        end
      end
    end

    assign o_start[q] = start;
    assign o_start_index[q] = cons_loaded;
    assign o_fetch_enable[q] = (state_r[q] == QSTATE_RUNNING) && enable;
    assign o_stop[q] = aborted_r[q] || (state_r[q] == QSTATE_ERROR);
    assign o_aborted[q] = aborted_r[q];
    assign o_queue_stat[q].state = state_r[q];
    assign o_queue_stat[q].drained = empty[q];
    assign o_queue_stat[q].cons = ring_idx_t'(cons_r[q]);
    assign o_queue_stat[q].drain_count = drain_count_r[q];
  end

  // Events and the tag free, a cycle after the response
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_free_valid_r <= 1'b0;
      tag_free_r <= '0;
      tag_free_park_r <= 1'b0;
      evt_done_r <= '0;
      evt_abort_done_r <= '0;
      evt_status_err_r <= 1'b0;
      evt_status_err_queue_r <= '0;
      evt_status_err_addr_r <= '0;
    end else begin
      tag_free_valid_r <= retire;
      tag_free_r <= head_tag[retire_queue];
      tag_free_park_r <= rsp_ok && open_head.parked;
      evt_done_r <= '0;
      evt_done_r[rsp_queue] <= rsp_ok;
      evt_abort_done_r <= aborted_r & empty & ~i_queue_abort;
      evt_status_err_r <= rsp_err;
      if (rsp_err) begin
        evt_status_err_queue_r <= rsp_queue;
        evt_status_err_addr_r <= i_queue_cfg[rsp_queue].status_base
            + (addr_t'(cons_r[rsp_queue]) << STATUS_SHIFT);
      end
    end
  end

  assign o_tag_free_valid = tag_free_valid_r;
  assign o_tag_free = tag_free_r;
  assign o_tag_free_park = tag_free_park_r;
  assign o_evt_done = evt_done_r;
  assign o_evt_abort_done = evt_abort_done_r;
  assign o_evt_status_err = evt_status_err_r;
  assign o_evt_status_err_queue = evt_status_err_queue_r;
  assign o_evt_status_err_addr = evt_status_err_addr_r;

  // Work left on any queue. Posted descriptors count while the queue may fetch them, and also
  // in the DISABLED cycle in which ENABLE starts it. A queue in ERROR never fetches them.
  always_comb begin
    o_busy = stat_valid_r || open_valid;
    for (int q = 0; q < QUEUE_COUNT; q++) begin
      if (!empty[q]
          || (i_queue_cfg[q].enable && (state_r[q] != QSTATE_ERROR)
          && ((RING_INDEX_W'(i_queue_cfg[q].prod) & index_mask[q]) != cons_r[q]))) begin
        o_busy = 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  property p_status_held;
    @(posedge i_clk) disable iff (!i_rst_n) o_stat_wr_valid && !i_stat_wr_ready |=> o_stat_wr_valid;
  endproperty
  a_status_held :
  assert property (p_status_held);

  property p_status_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (o_stat_wr_valid && !i_stat_wr_ready) |=> $stable(
        o_stat_wr
    );
  endproperty
  a_status_stable :
  assert property (p_status_stable);

  property p_response_expected;
    @(posedge i_clk) disable iff (!i_rst_n) i_stat_rsp_valid |-> open_valid;
  endproperty
  a_response_expected :
  assert property (p_response_expected);

  property p_park_with_free;
    @(posedge i_clk) disable iff (!i_rst_n) o_tag_free_park |-> o_tag_free_valid;
  endproperty
  a_park_with_free :
  assert property (p_park_with_free);

  property p_open_push_ready;
    @(posedge i_clk) disable iff (!i_rst_n) stat_accept |-> open_push_ready;
  endproperty
  a_open_push_ready :
  assert property (p_open_push_ready);

  property p_open_bounded;
    @(posedge i_clk) disable iff (!i_rst_n) open_count <= OPEN_COUNT_W'(OPEN_DEPTH);
  endproperty
  a_open_bounded :
  assert property (p_open_bounded);

  property p_order_push_ready;
    @(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid |-> order_push_ready[i_alloc_queue];
  endproperty
  a_order_push_ready :
  assert property (p_order_push_ready);

  property p_send_push_ready;
    @(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid |-> send_push_ready[i_alloc_queue];
  endproperty
  a_send_push_ready :
  assert property (p_send_push_ready);

  // Only DESC_INDEX of the second record word is checked
  /* verilator lint_off UNUSEDSIGNAL */
  status_word1_t stat_word1;
  /* verilator lint_on UNUSEDSIGNAL */

  assign stat_word1 = status_word1_t'(stat_r.record[127:64]);

  for (genvar q = 0; q < QUEUE_COUNT; q++) begin : g_check
    logic accept_here;

    assign accept_here = stat_accept && (stat_r.queue_id == queue_t'(q));

    logic [RING_INDEX_W-1:0] last_sent;

    assign last_sent = (cons_r[q] + RING_INDEX_W'(flight_r[q]) - 1'b1) & index_mask[q];

    // Status writes of a queue follow its consumer index in ring order
    property p_status_at_cons;
      @(posedge i_clk) disable iff (!i_rst_n)
      accept_here && (state_r[q] != QSTATE_ERROR) |-> (flight_r[q] != '0)
          && (stat_r.addr == i_queue_cfg[q].status_base + (addr_t'(last_sent) << STATUS_SHIFT))
          && (stat_word1.desc_index == 16'(last_sent));
    endproperty
    a_status_at_cons :
    assert property (p_status_at_cons);

    // A record loaded before an error may still be taken after it
    property p_no_write_in_error;
      @(posedge i_clk) disable iff (!i_rst_n)
      (write_load && write_grant[q]) |-> (state_r[q] != QSTATE_ERROR)
          && (state_r[q] != QSTATE_DISABLED);
    endproperty
    a_no_write_in_error :
    assert property (p_no_write_in_error);

    property p_flight_bounded;
      @(posedge i_clk) disable iff (!i_rst_n) 32'(flight_r[q]) <= WRITES_PER_QUEUE;
    endproperty
    a_flight_bounded :
    assert property (p_flight_bounded);

    logic [RING_INDEX_W-1:0] cons_past_r;

    always_ff @(posedge i_clk) begin
      cons_past_r <= cons_r[q];
    end

    // Written with ##1 and a held copy because this Verilator release evaluates |=> and
    // $stable in a generate block with the signals of another iteration
    property p_cons_after_response;
      @(posedge i_clk) disable iff (!i_rst_n)
      (state_r[q] != QSTATE_DISABLED) && !(rsp_ok && (rsp_queue == queue_t'(q)))
          |-> ##1 (cons_r[q] == cons_past_r);
    endproperty
    a_cons_after_response :
    assert property (p_cons_after_response);

    property p_disabled_empty;
      @(posedge i_clk) disable iff (!i_rst_n)
      (state_r[q] == QSTATE_DISABLED) |-> empty[q] && (flight_r[q] == '0);
    endproperty
    a_disabled_empty :
    assert property (p_disabled_empty);
  end
`endif

endmodule
