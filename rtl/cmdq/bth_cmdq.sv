// Descriptor queues, job table and completion

module bth_cmdq
  import bth_pkg::*;
  import bth_cmdq_pkg::*;
#(
    parameter int unsigned QUEUE_COUNT = NUM_QUEUES,
    parameter int unsigned RING_INDEX_W = RING_IDX_W,
    parameter int unsigned TAG_COUNT = NUM_TAGS,
    parameter int unsigned TAG_LIMIT = TAGS_PER_QUEUE_MAX,
    parameter int unsigned WRITES_PER_QUEUE = STATUS_WRITES_PER_QUEUE
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  queue_cfg_t     [ QUEUE_COUNT-1:0] i_queue_cfg,
    input  logic           [ QUEUE_COUNT-1:0] i_queue_abort,
    input  logic           [ QUEUE_COUNT-1:0] i_cons_load,
    input  ring_idx_t                         i_cons_load_value,
    output queue_stat_t    [ QUEUE_COUNT-1:0] o_queue_stat,
    input  profile_t       [NUM_PROFILES-1:0] i_profile,
    input  logic           [NUM_PROFILES-1:0] i_profile_valid,
    output logic                              o_desc_rd_valid,
    input  logic                              i_desc_rd_ready,
    output desc_rd_req_t                      o_desc_rd,
    input  logic                              i_desc_rsp_valid,
    output logic                              o_desc_rsp_ready,
    input  desc_rd_rsp_t                      i_desc_rsp,
    output logic                              o_job_valid,
    input  logic                              i_job_ready,
    output job_t                              o_job,
    input  logic                              i_cpl_valid,
    output logic                              o_cpl_ready,
    input  completion_t                       i_cpl,
    output logic                              o_stat_wr_valid,
    input  logic                              i_stat_wr_ready,
    output status_wr_t                        o_stat_wr,
    output logic                              o_stat_sent_valid,
    output tag_t                              o_stat_sent_tag,
    input  logic                              i_stat_rsp_valid,
    input  logic                              i_stat_rsp_err,
    output logic                              o_ctx_claim_valid,
    input  logic                              i_ctx_claim_ready,
    output ctx_claim_t                        o_ctx_claim,
    input  logic                              i_ctx_claim_rsp_valid,
    input  ctx_claim_rsp_t                    i_ctx_claim_rsp,
    output logic           [   TAG_COUNT-1:0] o_abort_tags,
    output logic                              o_tag_free_valid,
    output tag_t                              o_tag_free,
    output logic                              o_tag_free_park,
    output logic           [ QUEUE_COUNT-1:0] o_evt_done,
    output logic           [ QUEUE_COUNT-1:0] o_evt_abort_done,
    output logic                              o_evt_status_err,
    output queue_t                            o_evt_status_err_queue,
    output addr_t                             o_evt_status_err_addr,
    output logic                              o_busy
);

  localparam int unsigned TAG_COUNT_W = $clog2(TAG_LIMIT + 1);

  ring_idx_t [QUEUE_COUNT-1:0] prod;
  logic [QUEUE_COUNT-1:0][3:0] size_log2;
  addr_t [QUEUE_COUNT-1:0] desc_base;

  logic [QUEUE_COUNT-1:0] fetch_enable;
  logic [QUEUE_COUNT-1:0] start;
  logic [QUEUE_COUNT-1:0][RING_INDEX_W-1:0] start_index;
  logic [QUEUE_COUNT-1:0] head_valid;
  pf_desc_t [QUEUE_COUNT-1:0] head;
  logic [QUEUE_COUNT-1:0] pop;
  logic [QUEUE_COUNT-1:0] fetch_pending;

  logic [TAG_COUNT-1:0] tag_free;
  logic [TAG_COUNT-1:0] tag_done;
  logic [QUEUE_COUNT-1:0][TAG_COUNT_W-1:0] queue_tags;
  logic [QUEUE_COUNT-1:0] stop;
  logic [QUEUE_COUNT-1:0] aborted;

  logic alloc_valid;
  tag_t alloc_tag;
  queue_t alloc_queue;
  logic [15:0] alloc_user_tag;
  ctx_t alloc_ctx;
  logic done_valid;
  tag_t done_tag;
  outcome_t done_outcome;
  logic issue_valid;

  tag_t read_tag;
  outcome_t read_outcome;
  logic [15:0] read_user_tag;
  ctx_t read_ctx;
  logic retire_valid;
  tag_t retire_tag;
  logic status_busy;
  logic stage_idle;

  for (genvar q = 0; q < QUEUE_COUNT; q++) begin : g_cfg
    assign prod[q] = i_queue_cfg[q].prod;
    assign size_log2[q] = i_queue_cfg[q].size_log2;
    assign desc_base[q] = i_queue_cfg[q].desc_base;
  end

  bth_cmdq_fetch #(
      .QUEUE_COUNT (QUEUE_COUNT),
      .RING_INDEX_W(RING_INDEX_W)
  ) u_fetch (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_fetch_enable  (fetch_enable),
      .i_prod          (prod),
      .i_size_log2     (size_log2),
      .i_desc_base     (desc_base),
      .i_start         (start),
      .i_start_index   (start_index),
      .o_desc_rd_valid (o_desc_rd_valid),
      .i_desc_rd_ready (i_desc_rd_ready),
      .o_desc_rd       (o_desc_rd),
      .i_desc_rsp_valid(i_desc_rsp_valid),
      .o_desc_rsp_ready(o_desc_rsp_ready),
      .i_desc_rsp      (i_desc_rsp),
      .o_head_valid    (head_valid),
      .o_head          (head),
      .i_pop           (pop),
      .o_pending       (fetch_pending)
  );

  bth_cmdq_check #(
      .QUEUE_COUNT(QUEUE_COUNT),
      .TAG_COUNT  (TAG_COUNT),
      .TAG_LIMIT  (TAG_LIMIT)
  ) u_check (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_head_valid         (head_valid),
      .i_head               (head),
      .o_pop                (pop),
      .i_tag_free           (tag_free),
      .i_queue_tags         (queue_tags),
      .i_stop               (stop),
      .i_profile            (i_profile),
      .i_profile_valid      (i_profile_valid),
      .o_alloc_valid        (alloc_valid),
      .o_alloc_tag          (alloc_tag),
      .o_alloc_queue        (alloc_queue),
      .o_alloc_user_tag     (alloc_user_tag),
      .o_alloc_ctx          (alloc_ctx),
      .o_done_valid         (done_valid),
      .o_done_tag           (done_tag),
      .o_done_outcome       (done_outcome),
      .o_job_valid          (o_job_valid),
      .i_job_ready          (i_job_ready),
      .o_job                (o_job),
      .o_ctx_claim_valid    (o_ctx_claim_valid),
      .i_ctx_claim_ready    (i_ctx_claim_ready),
      .o_ctx_claim          (o_ctx_claim),
      .i_ctx_claim_rsp_valid(i_ctx_claim_rsp_valid),
      .i_ctx_claim_rsp      (i_ctx_claim_rsp),
      .i_stat_sent_valid    (o_stat_sent_valid),
      .i_stat_sent_tag      (o_stat_sent_tag),
      .i_tag_freed_valid    (o_tag_free_valid),
      .i_tag_freed          (o_tag_free),
      .o_idle               (stage_idle)
  );

  assign issue_valid = o_job_valid && i_job_ready;

  bth_cmdq_tags #(
      .QUEUE_COUNT(QUEUE_COUNT),
      .TAG_COUNT  (TAG_COUNT),
      .TAG_LIMIT  (TAG_LIMIT)
  ) u_tags (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_alloc_valid   (alloc_valid),
      .i_alloc_tag     (alloc_tag),
      .i_alloc_queue   (alloc_queue),
      .i_alloc_user_tag(alloc_user_tag),
      .i_alloc_ctx     (alloc_ctx),
      .i_issue_valid   (issue_valid),
      .i_issue_tag     (o_job.tag),
      .i_done_valid    (done_valid),
      .i_done_tag      (done_tag),
      .i_done_outcome  (done_outcome),
      .i_cpl_valid     (i_cpl_valid),
      .o_cpl_ready     (o_cpl_ready),
      .i_cpl           (i_cpl),
      .i_free_valid    (retire_valid),
      .i_free_tag      (retire_tag),
      .i_aborted       (aborted),
      .i_read_tag      (read_tag),
      .o_read_outcome  (read_outcome),
      .o_read_user_tag (read_user_tag),
      .o_read_ctx      (read_ctx),
      .o_free          (tag_free),
      .o_done          (tag_done),
      .o_abort_tags    (o_abort_tags)
  );

  bth_cmdq_status #(
      .QUEUE_COUNT     (QUEUE_COUNT),
      .RING_INDEX_W    (RING_INDEX_W),
      .TAG_COUNT       (TAG_COUNT),
      .TAG_LIMIT       (TAG_LIMIT),
      .WRITES_PER_QUEUE(WRITES_PER_QUEUE)
  ) u_status (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_queue_cfg           (i_queue_cfg),
      .i_queue_abort         (i_queue_abort),
      .i_cons_load           (i_cons_load),
      .i_cons_load_value     (i_cons_load_value),
      .o_queue_stat          (o_queue_stat),
      .i_alloc_valid         (alloc_valid),
      .i_alloc_queue         (alloc_queue),
      .i_alloc_tag           (alloc_tag),
      .i_fetch_pending       (fetch_pending),
      .i_tag_done            (tag_done),
      .o_read_tag            (read_tag),
      .i_read_outcome        (read_outcome),
      .i_read_user_tag       (read_user_tag),
      .i_read_ctx            (read_ctx),
      .o_stat_wr_valid       (o_stat_wr_valid),
      .i_stat_wr_ready       (i_stat_wr_ready),
      .o_stat_wr             (o_stat_wr),
      .o_stat_sent_valid     (o_stat_sent_valid),
      .o_stat_sent_tag       (o_stat_sent_tag),
      .i_stat_rsp_valid      (i_stat_rsp_valid),
      .i_stat_rsp_err        (i_stat_rsp_err),
      .o_retire_valid        (retire_valid),
      .o_retire_tag          (retire_tag),
      .o_tag_free_valid      (o_tag_free_valid),
      .o_tag_free            (o_tag_free),
      .o_tag_free_park       (o_tag_free_park),
      .o_queue_tags          (queue_tags),
      .o_fetch_enable        (fetch_enable),
      .o_start               (start),
      .o_start_index         (start_index),
      .o_stop                (stop),
      .o_aborted             (aborted),
      .o_evt_done            (o_evt_done),
      .o_evt_abort_done      (o_evt_abort_done),
      .o_evt_status_err      (o_evt_status_err),
      .o_evt_status_err_queue(o_evt_status_err_queue),
      .o_evt_status_err_addr (o_evt_status_err_addr),
      .o_busy                (status_busy)
  );

  assign o_busy = status_busy || (fetch_pending != '0) || !stage_idle;

`ifndef SYNTHESIS
  property p_busy_while_issuing;
    @(posedge i_clk) disable iff (!i_rst_n) (o_job_valid || o_stat_wr_valid) |-> o_busy;
  endproperty
  a_busy_while_issuing :
  assert property (p_busy_while_issuing);

  property p_abort_tags_known;
    @(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
        o_abort_tags
    );
  endproperty
  a_abort_tags_known :
  assert property (p_abort_tags_known);
`endif

endmodule
