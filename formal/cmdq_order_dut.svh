// bth_cmdq with its order checker

  queue_stat_t [QUEUE_COUNT-1:0] queue_stat;
  logic desc_rd_valid;
  desc_rd_req_t desc_rd;
  logic desc_rsp_ready;
  logic job_valid;
  job_t job;
  logic cpl_ready;
  logic stat_wr_valid;
  status_wr_t stat_wr;
  logic stat_sent_valid;
  tag_t stat_sent_tag;
  logic ctx_claim_valid;
  ctx_claim_t ctx_claim;
  logic [TAG_COUNT-1:0] abort_tags;
  logic tag_free_valid;
  tag_t tag_free;
  logic tag_free_park;
  logic [QUEUE_COUNT-1:0] evt_done;
  logic [QUEUE_COUNT-1:0] evt_abort_done;
  logic evt_status_err;
  queue_t evt_status_err_queue;
  addr_t evt_status_err_addr;
  logic busy;

  bth_cmdq #(
      .QUEUE_COUNT     (QUEUE_COUNT),
      .RING_INDEX_W    (RING_INDEX_W),
      .TAG_COUNT       (TAG_COUNT),
      .TAG_LIMIT       (TAG_LIMIT),
      .WRITES_PER_QUEUE(WRITES_PER_QUEUE)
  ) u_dut (
      .i_clk                 (clk),
      .i_rst_n               (rst_n),
      .i_queue_cfg           (queue_cfg),
      .i_queue_abort         (queue_abort),
      .i_cons_load           (cons_load),
      .i_cons_load_value     (cons_load_value),
      .o_queue_stat          (queue_stat),
      .i_profile             (profile),
      .i_profile_valid       (profile_valid),
      .o_desc_rd_valid       (desc_rd_valid),
      .i_desc_rd_ready       (desc_rd_ready),
      .o_desc_rd             (desc_rd),
      .i_desc_rsp_valid      (desc_rsp_valid),
      .o_desc_rsp_ready      (desc_rsp_ready),
      .i_desc_rsp            (desc_rsp),
      .o_job_valid           (job_valid),
      .i_job_ready           (job_ready),
      .o_job                 (job),
      .i_cpl_valid           (cpl_valid),
      .o_cpl_ready           (cpl_ready),
      .i_cpl                 (cpl),
      .o_stat_wr_valid       (stat_wr_valid),
      .i_stat_wr_ready       (stat_wr_ready),
      .o_stat_wr             (stat_wr),
      .o_stat_sent_valid     (stat_sent_valid),
      .o_stat_sent_tag       (stat_sent_tag),
      .i_stat_rsp_valid      (stat_rsp_valid),
      .i_stat_rsp_err        (stat_rsp_err),
      .o_ctx_claim_valid     (ctx_claim_valid),
      .i_ctx_claim_ready     (ctx_claim_ready),
      .o_ctx_claim           (ctx_claim),
      .i_ctx_claim_rsp_valid (ctx_claim_rsp_valid),
      .i_ctx_claim_rsp       (ctx_claim_rsp),
      .o_abort_tags          (abort_tags),
      .o_tag_free_valid      (tag_free_valid),
      .o_tag_free            (tag_free),
      .o_tag_free_park       (tag_free_park),
      .o_evt_done            (evt_done),
      .o_evt_abort_done      (evt_abort_done),
      .o_evt_status_err      (evt_status_err),
      .o_evt_status_err_queue(evt_status_err_queue),
      .o_evt_status_err_addr (evt_status_err_addr),
      .o_busy                (busy)
  );

  // Order and loss checker
  cmdq_order_props #(
      .QUEUE_COUNT     (QUEUE_COUNT),
      .RING_INDEX_W    (RING_INDEX_W),
      .TAG_COUNT       (TAG_COUNT),
      .TAG_LIMIT       (TAG_LIMIT),
      .WRITES_PER_QUEUE(WRITES_PER_QUEUE)
  ) u_props (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_queue_cfg      (queue_cfg),
      .i_queue_stat     (queue_stat),
      .i_desc_rd_valid  (desc_rd_valid),
      .i_desc_rd_ready  (desc_rd_ready),
      .i_desc_rd        (desc_rd),
      .i_job_valid      (job_valid),
      .i_job_ready      (job_ready),
      .i_job            (job),
      .i_stat_wr_valid  (stat_wr_valid),
      .i_stat_wr_ready  (stat_wr_ready),
      .i_stat_wr        (stat_wr),
      .i_stat_rsp_valid (stat_rsp_valid),
      .i_stat_rsp_err   (stat_rsp_err),
      .i_ctx_claim_valid(ctx_claim_valid),
      .i_ctx_claim_ready(ctx_claim_ready),
      .i_ctx_claim      (ctx_claim),
      .i_tag_free_valid (tag_free_valid),
      .i_tag_free       (tag_free)
  );
