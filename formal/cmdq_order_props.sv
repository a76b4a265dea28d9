// Descriptor order checker for bth_cmdq

module cmdq_order_props
  import bth_pkg::*;
  import bth_cmdq_pkg::*;
#(
    parameter int unsigned QUEUE_COUNT = NUM_QUEUES,
    parameter int unsigned RING_INDEX_W = RING_IDX_W,
    parameter int unsigned TAG_COUNT = NUM_TAGS,
    parameter int unsigned TAG_LIMIT = TAGS_PER_QUEUE_MAX,
    parameter int unsigned WRITES_PER_QUEUE = STATUS_WRITES_PER_QUEUE,
    parameter bit CHECK_USER_TAG = 1'b1
) (
    input logic                           i_clk,
    input logic                           i_rst_n,
    input queue_cfg_t   [QUEUE_COUNT-1:0] i_queue_cfg,
    input queue_stat_t  [QUEUE_COUNT-1:0] i_queue_stat,
    input logic                           i_desc_rd_valid,
    input logic                           i_desc_rd_ready,
    input desc_rd_req_t                   i_desc_rd,
    input logic                           i_job_valid,
    input logic                           i_job_ready,
    input job_t                           i_job,
    input logic                           i_stat_wr_valid,
    input logic                           i_stat_wr_ready,
    input status_wr_t                     i_stat_wr,
    input logic                           i_stat_rsp_valid,
    input logic                           i_stat_rsp_err,
    input logic                           i_ctx_claim_valid,
    input logic                           i_ctx_claim_ready,
    input ctx_claim_t                     i_ctx_claim,
    input logic                           i_tag_free_valid,
    input tag_t                           i_tag_free
);

  localparam int unsigned OPEN_W = $clog2(TAG_LIMIT + PREFETCH_PER_QUEUE + 2);
  localparam int unsigned WRITES_MAX = QUEUE_COUNT * WRITES_PER_QUEUE;
  localparam int unsigned WRITE_PTR_W = $clog2(WRITES_MAX);
  localparam int unsigned WRITE_COUNT_W = $clog2(WRITES_MAX + 1);
  localparam int unsigned TAG_INDEX_W = (TAG_COUNT > 1) ? $clog2(TAG_COUNT) : 1;
  localparam int unsigned KEY_W = $bits(queue_t) + RING_INDEX_W;

  // Shadow of every queue
  logic [QUEUE_COUNT-1:0][RING_INDEX_W-1:0] fetch_next_r;
  logic [QUEUE_COUNT-1:0][RING_INDEX_W-1:0] retire_next_r;
  logic [QUEUE_COUNT-1:0][OPEN_W-1:0] open_r;
  qstate_e [QUEUE_COUNT-1:0] state_past_r;
  logic [QUEUE_COUNT-1:0][15:0] drain_count_past_r;
  logic [QUEUE_COUNT-1:0][OPEN_W-1:0] issued_count_r;

  // Status writes awaiting their response
  queue_t write_queue_r[WRITES_MAX];
  logic [RING_INDEX_W-1:0] write_index_r[WRITES_MAX];
  logic [WRITE_PTR_W-1:0] write_head_r;
  logic [WRITE_PTR_W-1:0] write_tail_r;
  logic [WRITE_COUNT_W-1:0] write_count_r;
  logic check_cons_r;
  logic check_error_r;
  logic check_late_r;
  logic response_late;
  queue_t checked_queue_r;
  logic [RING_INDEX_W-1:0] checked_index_r;

  // Tags issued to the datapath and not yet freed
  logic [TAG_COUNT-1:0] issued_r;
  queue_t issued_queue_r[TAG_COUNT];

  // Handshake history
  logic active_r;
  logic desc_rd_wait_r;
  desc_rd_req_t desc_rd_past_r;
  logic job_wait_r;
  job_t job_past_r;
  logic stat_wr_wait_r;
  status_wr_t stat_wr_past_r;
  logic claim_wait_r;
  ctx_claim_t claim_past_r;

  logic fetch_event;
  logic write_event;
  logic write_new;
  // Only USER_TAG, RESULT and DESC_INDEX of a record take part in the order checks
  /* verilator lint_off UNUSEDSIGNAL */
  status_word0_t write_word0;
  status_word1_t write_word1;
  /* verilator lint_on UNUSEDSIGNAL */
  logic job_event;
  logic [TAG_INDEX_W-1:0] job_tag;
  logic [TAG_INDEX_W-1:0] free_tag;

  logic [QUEUE_COUNT-1:0] ok_fetch_order;
  logic [QUEUE_COUNT-1:0] ok_write_order;
  logic [QUEUE_COUNT-1:0] ok_write_state;
  logic [QUEUE_COUNT-1:0] ok_user_tag;
  logic [QUEUE_COUNT-1:0] ok_no_duplicate;
  logic [QUEUE_COUNT-1:0] ok_no_loss;
  logic [QUEUE_COUNT-1:0] ok_open_bounded;
  logic [QUEUE_COUNT-1:0] ok_tag_limit;
  logic ok_cons_after_write;
  logic ok_late_drained;
  logic ok_writes_bounded;
  logic ok_response_expected;
  logic ok_tag_unique;
  logic ok_desc_rd_stable;
  logic ok_job_stable;
  logic ok_stat_wr_stable;
  logic ok_claim_stable;

  assign fetch_event = i_desc_rd_valid && i_desc_rd_ready;
  assign write_event = i_stat_wr_valid && i_stat_wr_ready;
  assign write_new = i_stat_wr_valid && !stat_wr_wait_r;
  assign write_word0 = status_word0_t'(i_stat_wr.record[63:0]);
  assign write_word1 = status_word1_t'(i_stat_wr.record[127:64]);
  assign job_event = i_job_valid && i_job_ready;
  assign job_tag = i_job.tag[TAG_INDEX_W-1:0];
  assign free_tag = i_tag_free[TAG_INDEX_W-1:0];

  for (genvar q = 0; q < QUEUE_COUNT; q++) begin : g_queue
    logic [RING_INDEX_W-1:0] index_mask;
    logic start;
    logic fetch_here;
    logic write_here;
    logic new_here;
    logic late_here;
    logic drain_here;
    logic [OPEN_W-1:0] open_now;
    logic [KEY_W-1:0] expected_key;
    logic job_here;
    logic free_here;

    assign index_mask = RING_INDEX_W'(ring_mask(i_queue_cfg[q].size_log2));
    assign start = (state_past_r[q] == QSTATE_DISABLED) && (i_queue_stat[q].state != QSTATE_DISABLED);
    assign fetch_here = fetch_event && (i_desc_rd.queue_id == queue_t'(q));
    assign write_here = write_event && (i_stat_wr.queue_id == queue_t'(q));
    assign new_here = write_new && (i_stat_wr.queue_id == queue_t'(q));
    assign late_here = check_late_r && (checked_queue_r == queue_t'(q));

    // A drain shows as DRAIN_COUNT stepping while the queue was in error. The step after a late
    // response retires a record that was already written.
    assign drain_here = (state_past_r[q] == QSTATE_ERROR)
        && (i_queue_stat[q].drain_count == drain_count_past_r[q] + 1'b1) && !late_here;
    assign open_now = open_r[q] - OPEN_W'(drain_here);
    assign expected_key = {queue_t'(q), retire_next_r[q]};
    assign job_here = job_event && (i_job.queue_id == queue_t'(q));
    assign free_here = i_tag_free_valid && issued_r[free_tag]
        && (issued_queue_r[free_tag] == queue_t'(q));

    // Descriptors are fetched in ring order from the start index
    assign ok_fetch_order[q] = !fetch_here
        || (i_desc_rd.addr == i_queue_cfg[q].desc_base + (addr_t'(fetch_next_r[q]) << DESC_SHIFT));

    // Status records are written in ring order, one per fetched descriptor
    assign ok_write_order[q] = !write_here
        || ((i_stat_wr.addr == i_queue_cfg[q].status_base
        + (addr_t'(retire_next_r[q]) << STATUS_SHIFT))
        && (write_word1.desc_index == 16'(retire_next_r[q])));
    // A record offered before the queue failed may still be taken after it
    assign ok_write_state[q] = (!write_here || (i_queue_stat[q].state != QSTATE_DISABLED))
        && (!new_here || ((state_past_r[q] != QSTATE_ERROR)
        && (state_past_r[q] != QSTATE_DISABLED)));
    assign ok_user_tag[q] = !write_here || !CHECK_USER_TAG
        || (write_word0.result == RES_DESC_READ_ERR)
        || (write_word0.user_tag[KEY_W-1:0] == expected_key);
    assign ok_no_duplicate[q] = !(write_here || drain_here) || (open_r[q] != '0);
    assign ok_no_loss[q] = !i_queue_stat[q].drained || (open_now == '0);
    assign ok_open_bounded[q] = (open_r[q] <= OPEN_W'(TAG_LIMIT + PREFETCH_PER_QUEUE));
    assign ok_tag_limit[q] = (issued_count_r[q] <= OPEN_W'(TAG_LIMIT));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        fetch_next_r[q] <= '0;
        retire_next_r[q] <= '0;
        open_r[q] <= '0;
        state_past_r[q] <= QSTATE_DISABLED;
        drain_count_past_r[q] <= '0;
        issued_count_r[q] <= '0;
      end else begin
        state_past_r[q] <= i_queue_stat[q].state;
        drain_count_past_r[q] <= i_queue_stat[q].drain_count;

        if (start) begin
          fetch_next_r[q]  <= RING_INDEX_W'(i_queue_stat[q].cons) & index_mask;
          retire_next_r[q] <= RING_INDEX_W'(i_queue_stat[q].cons) & index_mask;
        end else begin
          if (fetch_here) begin
            fetch_next_r[q] <= (fetch_next_r[q] + 1'b1) & index_mask;
          end
          if (write_here || drain_here) begin
            retire_next_r[q] <= (retire_next_r[q] + 1'b1) & index_mask;
          end
        end

        open_r[q] <= open_r[q] + OPEN_W'(fetch_here) - OPEN_W'(write_here) - OPEN_W'(drain_here);
        issued_count_r[q] <= issued_count_r[q] + OPEN_W'(job_here) - OPEN_W'(free_here);
      end
    end
  end

  // Track status writes until their response
  assign ok_writes_bounded = (write_count_r < WRITE_COUNT_W'(WRITES_MAX)) || !write_event;
  assign ok_response_expected = !i_stat_rsp_valid || (write_count_r != '0);
  assign response_late = (i_queue_stat[write_queue_r[write_head_r]].state == QSTATE_ERROR);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_head_r <= '0;
      write_tail_r <= '0;
      write_count_r <= '0;
      check_cons_r <= 1'b0;
      check_error_r <= 1'b0;
      check_late_r <= 1'b0;
      checked_queue_r <= '0;
      checked_index_r <= '0;
    end else begin
      if (write_event) begin
        write_queue_r[write_tail_r] <= i_stat_wr.queue_id;
        write_index_r[write_tail_r] <= RING_INDEX_W'(write_word1.desc_index);
        write_tail_r <= write_tail_r + 1'b1;
      end
      if (i_stat_rsp_valid) begin
        write_head_r <= write_head_r + 1'b1;
      end
      write_count_r <= write_count_r + WRITE_COUNT_W'(write_event)
          - WRITE_COUNT_W'(i_stat_rsp_valid);
      check_cons_r <= i_stat_rsp_valid && !i_stat_rsp_err && !response_late;
      check_error_r <= i_stat_rsp_valid && i_stat_rsp_err && !response_late;
      check_late_r <= i_stat_rsp_valid && response_late;
      checked_queue_r <= write_queue_r[write_head_r];
      checked_index_r <= write_index_r[write_head_r];
    end
  end

  // After a response CONS moves past the record, or stays on it with the queue in error
  always_comb begin
    logic [RING_INDEX_W-1:0] mask;
    logic [RING_INDEX_W-1:0] cons;
    mask = RING_INDEX_W'(ring_mask(i_queue_cfg[checked_queue_r].size_log2));
    cons = RING_INDEX_W'(i_queue_stat[checked_queue_r].cons);
    ok_cons_after_write = 1'b1;
    if (check_cons_r) begin
      ok_cons_after_write = (cons == ((checked_index_r + 1'b1) & mask));
    end else if (check_error_r) begin
      ok_cons_after_write = (cons == checked_index_r)
          && (i_queue_stat[checked_queue_r].state == QSTATE_ERROR);
    end
  end

  // A late response leaves CONS and counts as a drain
  always_comb begin
    ok_late_drained = 1'b1;
    if (check_late_r) begin
      ok_late_drained = (i_queue_stat[checked_queue_r].state == QSTATE_ERROR)
          && (i_queue_stat[checked_queue_r].drain_count
          == drain_count_past_r[checked_queue_r] + 1'b1);
    end
  end

  // Issued tags are unique until freed
  assign ok_tag_unique = !job_event || ((32'(i_job.tag) < TAG_COUNT) && !issued_r[job_tag]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issued_r <= '0;
    end else begin
      if (i_tag_free_valid) begin
        issued_r[free_tag] <= 1'b0;
      end
      if (job_event) begin
        issued_r[job_tag] <= 1'b1;
        issued_queue_r[job_tag] <= i_job.queue_id;
      end
    end
  end

  // Valid stays up with a stable payload until ready
  assign ok_desc_rd_stable = !desc_rd_wait_r || (i_desc_rd_valid && (i_desc_rd == desc_rd_past_r));
  assign ok_job_stable = !job_wait_r || (i_job_valid && (i_job == job_past_r));
  assign ok_stat_wr_stable = !stat_wr_wait_r || (i_stat_wr_valid && (i_stat_wr == stat_wr_past_r));
  assign ok_claim_stable = !claim_wait_r || (i_ctx_claim_valid && (i_ctx_claim == claim_past_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      desc_rd_wait_r <= 1'b0;
      job_wait_r <= 1'b0;
      stat_wr_wait_r <= 1'b0;
      claim_wait_r <= 1'b0;
    end else begin
      active_r <= 1'b1;
      desc_rd_wait_r <= i_desc_rd_valid && !i_desc_rd_ready;
      job_wait_r <= i_job_valid && !i_job_ready;
      stat_wr_wait_r <= i_stat_wr_valid && !i_stat_wr_ready;
      claim_wait_r <= i_ctx_claim_valid && !i_ctx_claim_ready;
    end
    desc_rd_past_r <= i_desc_rd;
    job_past_r <= i_job;
    stat_wr_past_r <= i_stat_wr;
    claim_past_r <= i_ctx_claim;
  end

`ifdef FORMAL
  always @(posedge i_clk) begin
    if (i_rst_n && active_r) begin
      assert (ok_fetch_order == '1);
      assert (ok_write_order == '1);
      assert (ok_write_state == '1);
      assert (ok_no_duplicate == '1);
      assert (ok_no_loss == '1);
      assert (ok_open_bounded == '1);
      assert (ok_cons_after_write);
      assert (ok_late_drained);
      assert (ok_writes_bounded);
      assert (ok_response_expected);
      assert (ok_tag_limit == '1);
      assert (ok_tag_unique);
      assert (ok_desc_rd_stable);
      assert (ok_job_stable);
      assert (ok_stat_wr_stable);
      assert (ok_claim_stable);
      assert (ok_user_tag == '1);
    end
  end
`else
  a_fetch_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !active_r) ok_fetch_order == '1);
  a_write_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !active_r) ok_write_order == '1);
  a_write_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !active_r) ok_write_state == '1);
  a_user_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !active_r) ok_user_tag == '1);
  a_no_duplicate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !active_r) ok_no_duplicate == '1);
  a_no_loss :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !active_r) ok_no_loss == '1);
  a_open_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !active_r) ok_open_bounded == '1);
  a_tag_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !active_r) ok_tag_limit == '1);
  a_cons_after_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !active_r) ok_cons_after_write);
  a_late_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !active_r) ok_late_drained);
  a_writes_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !active_r) ok_writes_bounded);
  a_response_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !active_r) ok_response_expected);
  a_tag_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !active_r) ok_tag_unique);
  a_desc_rd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !active_r) ok_desc_rd_stable);
  a_job_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !active_r) ok_job_stable);
  a_stat_wr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !active_r) ok_stat_wr_stable);
  a_claim_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !active_r) ok_claim_stable);
`endif

endmodule
