// Bethel-RS subsystem top

module bth_top
  import bth_pkg::*;
  import bth_gmd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_mode,

    // APB4 completer
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    input  logic [           3:0] i_pstrb,
    input  logic [           2:0] i_pprot,
    output logic                  o_pready,
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pslverr,

    // AXI4 manager, write address
    output logic                  o_awvalid,
    input  logic                  i_awready,
    output logic [  AXI_ID_W-1:0] o_awid,
    output logic [AXI_ADDR_W-1:0] o_awaddr,
    output logic [ AXI_LEN_W-1:0] o_awlen,
    output logic [           2:0] o_awsize,
    output logic [           1:0] o_awburst,
    output logic                  o_awlock,
    output logic [           3:0] o_awcache,
    output logic [           2:0] o_awprot,
    output logic [           3:0] o_awqos,

    // AXI4 manager, write data
    output logic                  o_wvalid,
    input  logic                  i_wready,
    output logic [AXI_DATA_W-1:0] o_wdata,
    output logic [AXI_STRB_W-1:0] o_wstrb,
    output logic                  o_wlast,

    // AXI4 manager, write response
    input  logic                i_bvalid,
    output logic                o_bready,
    input  logic [AXI_ID_W-1:0] i_bid,
    input  logic [         1:0] i_bresp,

    // AXI4 manager, read address
    output logic                  o_arvalid,
    input  logic                  i_arready,
    output logic [  AXI_ID_W-1:0] o_arid,
    output logic [AXI_ADDR_W-1:0] o_araddr,
    output logic [ AXI_LEN_W-1:0] o_arlen,
    output logic [           2:0] o_arsize,
    output logic [           1:0] o_arburst,
    output logic                  o_arlock,
    output logic [           3:0] o_arcache,
    output logic [           2:0] o_arprot,
    output logic [           3:0] o_arqos,

    // AXI4 manager, read data
    input  logic                  i_rvalid,
    output logic                  o_rready,
    input  logic [  AXI_ID_W-1:0] i_rid,
    input  logic [AXI_DATA_W-1:0] i_rdata,
    input  logic [           1:0] i_rresp,
    input  logic                  i_rlast,

    // Interrupt
    output logic o_irq,

    // AMBA Q-Channel
    input  logic i_qreqn,
    output logic o_qacceptn,
    output logic o_qdeny,
    output logic o_qactive
);

  // Word store readers: the two hard readers, served first, then three of each engine
  localparam int unsigned READER_HDD = 0;
  localparam int unsigned READER_HARD = 1;
  localparam int unsigned PRIORITY_READERS = 2;
  localparam int unsigned ENGINE_READERS = 3;
  localparam int unsigned READERS = PRIORITY_READERS + ENGINE_READERS * SOFT_ENGINES;

  // Word store frees: bth_hdd, then one for each engine
  localparam int unsigned FREE_HDD = 0;
  localparam int unsigned FREES = 1 + SOFT_ENGINES;

  // Clock gating of the core
  logic core_clk_enable;
  logic core_clk;

  bth_clock_gate u_core_gate (
      .i_clk       (i_clk),
      .i_enable    (core_clk_enable),
      .i_force_open(i_test_mode || !i_rst_n),
      .o_gclk      (core_clk)
  );

  // Registers to queues
  queue_cfg_t     [  NUM_QUEUES-1:0] queue_cfg;
  logic           [  NUM_QUEUES-1:0] queue_abort;
  logic           [  NUM_QUEUES-1:0] cons_load;
  ring_idx_t                         cons_load_value;
  queue_stat_t    [  NUM_QUEUES-1:0] queue_stat;
  profile_t       [NUM_PROFILES-1:0] profile;
  logic           [NUM_PROFILES-1:0] profile_valid;
  logic           [            31:0] ctx_timeout;
  logic                              ctx_release_valid;
  ctx_t                              ctx_release_ctx;
  ctx_state_e     [     NUM_CTX-1:0] ctx_state;
  queue_t         [     NUM_CTX-1:0] ctx_owner;
  logic           [  NUM_QUEUES-1:0] evt_done;
  logic           [  NUM_QUEUES-1:0] evt_abort_done;
  logic                              evt_status_err;
  queue_t                            evt_status_err_queue;
  addr_t                             evt_status_err_addr;
  logic                              evt_ctx_expired;
  logic                              core_busy;

  // Queues to the manager
  logic                              desc_rd_valid;
  logic                              desc_rd_ready;
  desc_rd_req_t                      desc_rd;
  logic                              desc_rsp_valid;
  logic                              desc_rsp_ready;
  desc_rd_rsp_t                      desc_rsp;
  logic                              job_valid;
  logic                              job_ready;
  job_t                              job;
  logic                              cpl_valid;
  logic                              cpl_ready;
  completion_t                       cpl;
  logic                              stat_wr_valid;
  logic                              stat_wr_ready;
  status_wr_t                        stat_wr;
  logic                              stat_sent_valid;
  tag_t                              stat_sent_tag;
  logic                              stat_rsp_valid;
  logic                              stat_rsp_err;
  logic           [    NUM_TAGS-1:0] abort_tags;
  logic                              tag_free_valid;
  tag_t                              tag_free;
  logic                              tag_free_park;
  logic                              cmdq_busy;

  // Context claims
  logic                              claim_valid;
  logic                              claim_ready;
  ctx_claim_t                        claim;
  logic                              claim_rsp_valid;
  ctx_claim_rsp_t                    claim_rsp;

  // Input streams
  logic                              enc_in_valid;
  logic                              enc_in_ready;
  in_beat_t                          enc_in;
  logic                              dec_in_valid;
  logic                              dec_in_ready;
  in_beat_t                          dec_in;

  // Output streams
  logic                              enc_out_valid;
  logic                              enc_out_ready;
  out_beat_t                         enc_out;
  logic                              hdd_out_valid;
  logic                              hdd_out_ready;
  out_beat_t                         hdd_out;
  logic                              sel_out_valid;
  logic                              sel_out_ready;
  out_beat_t                         sel_out;
  logic                              res_out_valid;
  logic                              res_out_ready;
  out_beat_t                         res_out;
  logic           [SOFT_ENGINES-1:0] engine_sel_out_valid;
  logic           [SOFT_ENGINES-1:0] engine_sel_out_ready;
  out_beat_t      [SOFT_ENGINES-1:0] engine_sel_out;
  logic           [SOFT_ENGINES-1:0] engine_res_out_valid;
  logic           [SOFT_ENGINES-1:0] engine_res_out_ready;
  out_beat_t      [SOFT_ENGINES-1:0] engine_res_out;
  logic                              dma_busy;
  logic                              enc_busy;

  // Word store ports
  logic                              ws_alloc_valid;
  logic                              ws_alloc_ready;
  ws_slot_t                          ws_alloc_slot;
  logic           [       FREES-1:0] ws_free_valid;
  ws_slot_t       [       FREES-1:0] ws_free_slot;
  logic                              ws_wr_valid;
  logic                              ws_wr_ready;
  ws_wr_t                            ws_wr;
  logic           [     READERS-1:0] ws_rd_valid;
  logic           [     READERS-1:0] ws_rd_ready;
  ws_rd_req_t     [     READERS-1:0] ws_rd;
  logic           [     READERS-1:0] ws_rd_rsp_valid;
  ws_row_data_t                      ws_rd_rsp_data;

  // Hard path
  logic                              synd_valid;
  logic                              synd_ready;
  synd_rec_t                         synd;
  logic                              syn_busy;
  logic                              hdd_busy;

  // Hard decision of a RESUME and its verdict, for each engine
  logic           [SOFT_ENGINES-1:0] resume_hard_valid;
  logic           [SOFT_ENGINES-1:0] resume_hard_ready;
  resume_hard_t   [SOFT_ENGINES-1:0] resume_hard;
  logic           [SOFT_ENGINES-1:0] verdict_valid;
  logic           [SOFT_ENGINES-1:0] verdict_ready;
  hard_verdict_t  [SOFT_ENGINES-1:0] verdict;

  // Soft queue and soft engines
  logic                              payload_write;
  logic                              payload_free;
  soft_req_t                         payload;
  logic                              soft_valid;
  logic                              soft_ready;
  ws_slot_t                          soft_slot;
  logic                              syn_res_valid;
  logic                              syn_res_ready;
  soft_req_t                         syn_res;
  logic           [     NUM_CTX-1:0] syn_res_err;
  logic           [SOFT_ENGINES-1:0] sort_req_valid;
  logic           [SOFT_ENGINES-1:0] sort_req_ready;
  logic           [SOFT_ENGINES-1:0] resume_req_valid;
  logic           [SOFT_ENGINES-1:0] resume_req_ready;
  soft_req_t      [SOFT_ENGINES-1:0] queue_head;
  pass_count_t    [SOFT_ENGINES-1:0] engine_passes;
  logic           [SOFT_ENGINES-1:0] engine_busy;
  logic                              soft_queue_busy;

  // Every engine must be idle with no pass left before the core may stop
  assign core_busy = cmdq_busy || dma_busy || enc_busy || syn_busy || hdd_busy ||
      soft_queue_busy || (engine_busy != '0);

  // Registers and Q-Channel
  bth_regs u_regs (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_psel                (i_psel),
      .i_penable             (i_penable),
      .i_pwrite              (i_pwrite),
      .i_paddr               (i_paddr),
      .i_pwdata              (i_pwdata),
      .i_pstrb               (i_pstrb),
      .i_pprot               (i_pprot),
      .o_pready              (o_pready),
      .o_prdata              (o_prdata),
      .o_pslverr             (o_pslverr),
      .o_queue_cfg           (queue_cfg),
      .o_queue_abort         (queue_abort),
      .o_cons_load           (cons_load),
      .o_cons_load_value     (cons_load_value),
      .i_queue_stat          (queue_stat),
      .o_profile             (profile),
      .o_profile_valid       (profile_valid),
      .o_ctx_timeout         (ctx_timeout),
      .o_ctx_release_valid   (ctx_release_valid),
      .o_ctx_release_ctx     (ctx_release_ctx),
      .i_ctx_state           (ctx_state),
      .i_ctx_owner           (ctx_owner),
      .i_evt_done            (evt_done),
      .i_evt_abort_done      (evt_abort_done),
      .i_evt_status_err      (evt_status_err),
      .i_evt_status_err_queue(evt_status_err_queue),
      .i_evt_status_err_addr (evt_status_err_addr),
      .i_evt_ctx_expired     (evt_ctx_expired),
      .o_irq                 (o_irq),
      .i_qreqn               (i_qreqn),
      .o_qacceptn            (o_qacceptn),
      .o_qdeny               (o_qdeny),
      .o_qactive             (o_qactive),
      .i_core_busy           (core_busy),
      .o_core_clk_enable     (core_clk_enable)
  );

  // Descriptor queues
  bth_cmdq u_cmdq (
      .i_clk                 (core_clk),
      .i_rst_n               (i_rst_n),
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
      .o_ctx_claim_valid     (claim_valid),
      .i_ctx_claim_ready     (claim_ready),
      .o_ctx_claim           (claim),
      .i_ctx_claim_rsp_valid (claim_rsp_valid),
      .i_ctx_claim_rsp       (claim_rsp),
      .o_abort_tags          (abort_tags),
      .o_tag_free_valid      (tag_free_valid),
      .o_tag_free            (tag_free),
      .o_tag_free_park       (tag_free_park),
      .o_evt_done            (evt_done),
      .o_evt_abort_done      (evt_abort_done),
      .o_evt_status_err      (evt_status_err),
      .o_evt_status_err_queue(evt_status_err_queue),
      .o_evt_status_err_addr (evt_status_err_addr),
      .o_busy                (cmdq_busy)
  );

  // AXI manager
  bth_dma u_dma (
      .i_clk           (core_clk),
      .i_rst_n         (i_rst_n),
      .o_awvalid       (o_awvalid),
      .i_awready       (i_awready),
      .o_awid          (o_awid),
      .o_awaddr        (o_awaddr),
      .o_awlen         (o_awlen),
      .o_awsize        (o_awsize),
      .o_awburst       (o_awburst),
      .o_awlock        (o_awlock),
      .o_awcache       (o_awcache),
      .o_awprot        (o_awprot),
      .o_awqos         (o_awqos),
      .o_wvalid        (o_wvalid),
      .i_wready        (i_wready),
      .o_wdata         (o_wdata),
      .o_wstrb         (o_wstrb),
      .o_wlast         (o_wlast),
      .i_bvalid        (i_bvalid),
      .o_bready        (o_bready),
      .i_bid           (i_bid),
      .i_bresp         (i_bresp),
      .o_arvalid       (o_arvalid),
      .i_arready       (i_arready),
      .o_arid          (o_arid),
      .o_araddr        (o_araddr),
      .o_arlen         (o_arlen),
      .o_arsize        (o_arsize),
      .o_arburst       (o_arburst),
      .o_arlock        (o_arlock),
      .o_arcache       (o_arcache),
      .o_arprot        (o_arprot),
      .o_arqos         (o_arqos),
      .i_rvalid        (i_rvalid),
      .o_rready        (o_rready),
      .i_rid           (i_rid),
      .i_rdata         (i_rdata),
      .i_rresp         (i_rresp),
      .i_rlast         (i_rlast),
      .i_desc_rd_valid (desc_rd_valid),
      .o_desc_rd_ready (desc_rd_ready),
      .i_desc_rd       (desc_rd),
      .o_desc_rsp_valid(desc_rsp_valid),
      .i_desc_rsp_ready(desc_rsp_ready),
      .o_desc_rsp      (desc_rsp),
      .i_job_valid     (job_valid),
      .o_job_ready     (job_ready),
      .i_job           (job),
      .o_enc_valid     (enc_in_valid),
      .i_enc_ready     (enc_in_ready),
      .o_enc           (enc_in),
      .o_dec_valid     (dec_in_valid),
      .i_dec_ready     (dec_in_ready),
      .o_dec           (dec_in),
      .i_enc_out_valid (enc_out_valid),
      .o_enc_out_ready (enc_out_ready),
      .i_enc_out       (enc_out),
      .i_hdd_out_valid (hdd_out_valid),
      .o_hdd_out_ready (hdd_out_ready),
      .i_hdd_out       (hdd_out),
      .i_sel_out_valid (sel_out_valid),
      .o_sel_out_ready (sel_out_ready),
      .i_sel_out       (sel_out),
      .i_res_out_valid (res_out_valid),
      .o_res_out_ready (res_out_ready),
      .i_res_out       (res_out),
      .i_stat_wr_valid (stat_wr_valid),
      .o_stat_wr_ready (stat_wr_ready),
      .i_stat_wr       (stat_wr),
      .o_stat_rsp_valid(stat_rsp_valid),
      .o_stat_rsp_err  (stat_rsp_err),
      .o_cpl_valid     (cpl_valid),
      .i_cpl_ready     (cpl_ready),
      .o_cpl           (cpl),
      .i_abort_tags    (abort_tags),
      .o_busy          (dma_busy)
  );

  // Encoder
  bth_enc u_enc (
      .i_clk       (core_clk),
      .i_rst_n     (i_rst_n),
      .i_in_valid  (enc_in_valid),
      .o_in_ready  (enc_in_ready),
      .i_in        (enc_in),
      .o_out_valid (enc_out_valid),
      .i_out_ready (enc_out_ready),
      .o_out       (enc_out),
      .i_abort_tags(abort_tags),
      .o_busy      (enc_busy)
  );

  // Word store and contexts
  bth_ctx #(
      .NUM_READERS         (READERS),
      .NUM_PRIORITY_READERS(PRIORITY_READERS),
      .NUM_FREES           (FREES)
  ) u_ctx (
      .i_clk            (core_clk),
      .i_rst_n          (i_rst_n),
      .i_alloc_valid    (ws_alloc_valid),
      .o_alloc_ready    (ws_alloc_ready),
      .o_alloc_slot     (ws_alloc_slot),
      .i_free_valid     (ws_free_valid),
      .i_free_slot      (ws_free_slot),
      .i_wr_valid       (ws_wr_valid),
      .o_wr_ready       (ws_wr_ready),
      .i_wr             (ws_wr),
      .i_rd_valid       (ws_rd_valid),
      .o_rd_ready       (ws_rd_ready),
      .i_rd             (ws_rd),
      .o_rd_rsp_valid   (ws_rd_rsp_valid),
      .o_rd_rsp_data    (ws_rd_rsp_data),
      .i_claim_valid    (claim_valid),
      .o_claim_ready    (claim_ready),
      .i_claim          (claim),
      .o_claim_rsp_valid(claim_rsp_valid),
      .o_claim_rsp      (claim_rsp),
      .i_tag_free_valid (tag_free_valid),
      .i_tag_free       (tag_free),
      .i_tag_free_park  (tag_free_park),
      .i_stat_sent_valid(stat_sent_valid),
      .i_stat_sent_tag  (stat_sent_tag),
      .i_release_valid  (ctx_release_valid),
      .i_release_ctx    (ctx_release_ctx),
      .i_timeout        (ctx_timeout),
      .o_ctx_state      (ctx_state),
      .o_ctx_owner      (ctx_owner),
      .o_evt_expired    (evt_ctx_expired)
  );

  // Syndromes
  bth_syn u_syn (
      .i_clk        (core_clk),
      .i_rst_n      (i_rst_n),
      .i_in_valid   (dec_in_valid),
      .o_in_ready   (dec_in_ready),
      .i_in         (dec_in),
      .o_alloc_valid(ws_alloc_valid),
      .i_alloc_ready(ws_alloc_ready),
      .i_alloc_slot (ws_alloc_slot),
      .o_wr_valid   (ws_wr_valid),
      .i_wr_ready   (ws_wr_ready),
      .o_wr         (ws_wr),
      .o_rec_valid  (synd_valid),
      .i_rec_ready  (synd_ready),
      .o_rec        (synd),
      .o_res_valid  (syn_res_valid),
      .i_res_ready  (syn_res_ready),
      .o_res        (syn_res),
      .o_res_err    (syn_res_err),
      .i_abort_tags (abort_tags),
      .o_busy       (syn_busy)
  );

  // Hard decoder
  bth_hdd #(
      .ENGINES(SOFT_ENGINES)
  ) u_hdd (
      .i_clk              (core_clk),
      .i_rst_n            (i_rst_n),
      .i_rec_valid        (synd_valid),
      .o_rec_ready        (synd_ready),
      .i_rec              (synd),
      .i_hard_valid       (resume_hard_valid),
      .o_hard_ready       (resume_hard_ready),
      .i_hard             (resume_hard),
      .o_hard_rd_valid    (ws_rd_valid[READER_HARD]),
      .i_hard_rd_ready    (ws_rd_ready[READER_HARD]),
      .o_hard_rd          (ws_rd[READER_HARD]),
      .i_hard_rd_rsp_valid(ws_rd_rsp_valid[READER_HARD]),
      .o_rd_valid         (ws_rd_valid[READER_HDD]),
      .i_rd_ready         (ws_rd_ready[READER_HDD]),
      .o_rd               (ws_rd[READER_HDD]),
      .i_rd_rsp_valid     (ws_rd_rsp_valid[READER_HDD]),
      .i_rd_rsp_data      (ws_rd_rsp_data),
      .o_free_valid       (ws_free_valid[FREE_HDD]),
      .o_free_slot        (ws_free_slot[FREE_HDD]),
      .o_payload_write    (payload_write),
      .i_payload_free     (payload_free),
      .o_payload          (payload),
      .o_soft_valid       (soft_valid),
      .i_soft_ready       (soft_ready),
      .o_soft_slot        (soft_slot),
      .o_out_valid        (hdd_out_valid),
      .i_out_ready        (hdd_out_ready),
      .o_out              (hdd_out),
      .o_verdict_valid    (verdict_valid),
      .i_verdict_ready    (verdict_ready),
      .o_verdict          (verdict),
      .i_abort_tags       (abort_tags),
      .o_busy             (hdd_busy)
  );

  // Soft queue, on the core clock because it starts the soft engines
  bth_sort_queue #(
      .ENGINES(SOFT_ENGINES)
  ) u_soft_queue (
      .i_clk          (core_clk),
      .i_rst_n        (i_rst_n),
      .i_payload_write(payload_write),
      .o_payload_free (payload_free),
      .i_payload      (payload),
      .i_word_valid   (soft_valid),
      .o_word_ready   (soft_ready),
      .i_word_slot    (soft_slot),
      .i_res_valid    (syn_res_valid),
      .o_res_ready    (syn_res_ready),
      .i_res          (syn_res),
      .o_sort_valid   (sort_req_valid),
      .i_sort_ready   (sort_req_ready),
      .o_resume_valid (resume_req_valid),
      .i_resume_ready (resume_req_ready),
      .o_out          (queue_head),
      .i_passes       (engine_passes),
      .o_busy         (soft_queue_busy)
  );

  // Soft engines, each on its own gated clock
  for (genvar e = 0; e < int'(SOFT_ENGINES); e++) begin : g_soft
    localparam int unsigned READER_BASE = PRIORITY_READERS + ENGINE_READERS * e;

    bth_soft u_soft (
        .i_clk          (core_clk),
        .i_rst_n        (i_rst_n),
        .i_test_mode    (i_test_mode),
        .i_sort_valid   (sort_req_valid[e]),
        .o_sort_ready   (sort_req_ready[e]),
        .i_resume_valid (resume_req_valid[e]),
        .o_resume_ready (resume_req_ready[e]),
        .i_req          (queue_head[e]),
        .i_req_err      (syn_res_err),
        .o_rd_valid     (ws_rd_valid[READER_BASE+:ENGINE_READERS]),
        .i_rd_ready     (ws_rd_ready[READER_BASE+:ENGINE_READERS]),
        .o_rd           (ws_rd[READER_BASE+:ENGINE_READERS]),
        .i_rd_rsp_valid (ws_rd_rsp_valid[READER_BASE+:ENGINE_READERS]),
        .i_rd_rsp_data  (ws_rd_rsp_data),
        .o_free_valid   (ws_free_valid[FREE_HDD+1+e]),
        .o_free_slot    (ws_free_slot[FREE_HDD+1+e]),
        .o_hard_valid   (resume_hard_valid[e]),
        .i_hard_ready   (resume_hard_ready[e]),
        .o_hard         (resume_hard[e]),
        .i_verdict_valid(verdict_valid[e]),
        .o_verdict_ready(verdict_ready[e]),
        .i_verdict      (verdict[e]),
        .o_sel_out_valid(engine_sel_out_valid[e]),
        .i_sel_out_ready(engine_sel_out_ready[e]),
        .o_sel_out      (engine_sel_out[e]),
        .o_res_out_valid(engine_res_out_valid[e]),
        .i_res_out_ready(engine_res_out_ready[e]),
        .o_res_out      (engine_res_out[e]),
        .i_abort_tags   (abort_tags),
        .o_passes       (engine_passes[e]),
        .o_busy         (engine_busy[e])
    );
  end

  // Outputs of the engines toward bth_dma, one job at a time
  bth_soft_out #(
      .ENGINES(SOFT_ENGINES)
  ) u_sel_out (
      .i_clk  (core_clk),
      .i_rst_n(i_rst_n),
      .i_valid(engine_sel_out_valid),
      .o_ready(engine_sel_out_ready),
      .i_beat (engine_sel_out),
      .o_valid(sel_out_valid),
      .i_ready(sel_out_ready),
      .o_beat (sel_out)
  );

  bth_soft_out #(
      .ENGINES(SOFT_ENGINES)
  ) u_res_out (
      .i_clk  (core_clk),
      .i_rst_n(i_rst_n),
      .i_valid(engine_res_out_valid),
      .o_ready(engine_res_out_ready),
      .i_beat (engine_res_out),
      .o_valid(res_out_valid),
      .i_ready(res_out_ready),
      .o_beat (res_out)
  );

endmodule
