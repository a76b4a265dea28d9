// Word store and contexts

module bth_ctx
  import bth_pkg::*;
#(
    parameter int unsigned NUM_READERS          = WS_READERS,
    parameter int unsigned NUM_PRIORITY_READERS = 0,
    parameter int unsigned NUM_FREES            = 2,
    parameter int unsigned NUM_CONTEXTS         = NUM_CTX
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_alloc_valid,
    output logic                              o_alloc_ready,
    output ws_slot_t                          o_alloc_slot,
    input  logic           [   NUM_FREES-1:0] i_free_valid,
    input  ws_slot_t       [   NUM_FREES-1:0] i_free_slot,
    input  logic                              i_wr_valid,
    output logic                              o_wr_ready,
    input  ws_wr_t                            i_wr,
    input  logic           [ NUM_READERS-1:0] i_rd_valid,
    output logic           [ NUM_READERS-1:0] o_rd_ready,
    input  ws_rd_req_t     [ NUM_READERS-1:0] i_rd,
    output logic           [ NUM_READERS-1:0] o_rd_rsp_valid,
    output ws_row_data_t                      o_rd_rsp_data,
    input  logic                              i_claim_valid,
    output logic                              o_claim_ready,
    input  ctx_claim_t                        i_claim,
    output logic                              o_claim_rsp_valid,
    output ctx_claim_rsp_t                    o_claim_rsp,
    input  logic                              i_tag_free_valid,
    input  tag_t                              i_tag_free,
    input  logic                              i_tag_free_park,
    input  logic                              i_stat_sent_valid,
    input  tag_t                              i_stat_sent_tag,
    input  logic                              i_release_valid,
    input  ctx_t                              i_release_ctx,
    input  logic           [            31:0] i_timeout,
    output ctx_state_e     [NUM_CONTEXTS-1:0] o_ctx_state,
    output queue_t         [NUM_CONTEXTS-1:0] o_ctx_owner,
    output logic                              o_evt_expired
);

  bth_ctx_store #(
      .NUM_READERS         (NUM_READERS),
      .NUM_PRIORITY_READERS(NUM_PRIORITY_READERS),
      .NUM_FREES           (NUM_FREES),
      .NUM_CONTEXTS        (NUM_CONTEXTS)
  ) u_store (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_alloc_valid (i_alloc_valid),
      .o_alloc_ready (o_alloc_ready),
      .o_alloc_slot  (o_alloc_slot),
      .i_free_valid  (i_free_valid),
      .i_free_slot   (i_free_slot),
      .i_wr_valid    (i_wr_valid),
      .o_wr_ready    (o_wr_ready),
      .i_wr          (i_wr),
      .i_rd_valid    (i_rd_valid),
      .o_rd_ready    (o_rd_ready),
      .i_rd          (i_rd),
      .o_rd_rsp_valid(o_rd_rsp_valid),
      .o_rd_rsp_data (o_rd_rsp_data)
  );

  bth_ctx_table #(
      .NUM_CONTEXTS(NUM_CONTEXTS)
  ) u_table (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_claim_valid    (i_claim_valid),
      .o_claim_ready    (o_claim_ready),
      .i_claim          (i_claim),
      .o_claim_rsp_valid(o_claim_rsp_valid),
      .o_claim_rsp      (o_claim_rsp),
      .i_tag_free_valid (i_tag_free_valid),
      .i_tag_free       (i_tag_free),
      .i_tag_free_park  (i_tag_free_park),
      .i_stat_sent_valid(i_stat_sent_valid),
      .i_stat_sent_tag  (i_stat_sent_tag),
      .i_release_valid  (i_release_valid),
      .i_release_ctx    (i_release_ctx),
      .i_timeout        (i_timeout),
      .o_ctx_state      (o_ctx_state),
      .o_ctx_owner      (o_ctx_owner),
      .o_evt_expired    (o_evt_expired)
  );

endmodule
