// DMA and AXI4 manager

module bth_dma
  import bth_pkg::*;
#(
    parameter int unsigned STREAM_BYTES = 128,
    parameter int unsigned READ_BURST_BEATS = 8,
    parameter int unsigned RES_BEAT_DEPTH = 2
) (
    input logic i_clk,
    input logic i_rst_n,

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

    // Descriptor reads
    input  logic         i_desc_rd_valid,
    output logic         o_desc_rd_ready,
    input  desc_rd_req_t i_desc_rd,
    output logic         o_desc_rsp_valid,
    input  logic         i_desc_rsp_ready,
    output desc_rd_rsp_t o_desc_rsp,

    // Jobs
    input  logic i_job_valid,
    output logic o_job_ready,
    input  job_t i_job,

    // Input streams
    output logic     o_enc_valid,
    input  logic     i_enc_ready,
    output in_beat_t o_enc,
    output logic     o_dec_valid,
    input  logic     i_dec_ready,
    output in_beat_t o_dec,

    // Output streams
    input  logic      i_enc_out_valid,
    output logic      o_enc_out_ready,
    input  out_beat_t i_enc_out,
    input  logic      i_hdd_out_valid,
    output logic      o_hdd_out_ready,
    input  out_beat_t i_hdd_out,
    input  logic      i_sel_out_valid,
    output logic      o_sel_out_ready,
    input  out_beat_t i_sel_out,
    input  logic      i_res_out_valid,
    output logic      o_res_out_ready,
    input  out_beat_t i_res_out,

    // Status records
    input  logic       i_stat_wr_valid,
    output logic       o_stat_wr_ready,
    // The queue of a status write is not needed because responses return in issue order
    /* verilator lint_off UNUSEDSIGNAL */
    input  status_wr_t i_stat_wr,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       o_stat_rsp_valid,
    output logic       o_stat_rsp_err,

    // Completions
    output logic        o_cpl_valid,
    input  logic        i_cpl_ready,
    output completion_t o_cpl,

    input  logic [NUM_TAGS-1:0] i_abort_tags,
    output logic                o_busy
);

  localparam int unsigned BEAT_BYTES = AXI_STRB_W;
  localparam int unsigned LANE_W = $clog2(BEAT_BYTES);
  localparam int unsigned NUM_PACKERS = 4;
  localparam int unsigned PACK_ENC = 0;
  localparam int unsigned PACK_HDD = 1;
  localparam int unsigned PACK_SEL = 2;
  localparam int unsigned PACK_RES = 3;
  localparam int unsigned DATA_BEAT_DEPTH = AXI_BURST_MAX + 4;
  localparam int unsigned BURST_LEN_W = $clog2(AXI_BURST_MAX);
  localparam int unsigned STREAM_COUNT_W = $clog2(STREAM_BYTES + 1);

  // Read side
  logic                                              desc_rd_ready;
  job_hdr_t                                          job_hdr;
  logic                                              job_ready;
  logic                                              job_take;
  logic                                              hdr_valid;
  logic                                              hdr_ready;
  job_hdr_t                                          hdr;
  len_t                                              hdr_len;
  logic                                              src_wr_valid;
  logic      [      AXI_DATA_W-1:0]                  src_wr_data;
  logic                                              rel_wr_valid;
  logic      [BEAT_BYTES*REL_W-1:0]                  rel_wr_data;
  logic      [          LANE_W-1:0]                  wr_offset;
  logic      [            LANE_W:0]                  wr_count;
  logic                                              wr_err;
  logic                                              src_valid;
  sym_t                                              src_data;
  logic                                              src_err;
  logic                                              src_pop;
  logic                                              rel_valid;
  rel_t                                              rel_data;
  logic                                              rel_err;
  logic                                              rel_pop;
  logic      [  STREAM_COUNT_W-1:0]                  src_count;
  logic      [  STREAM_COUNT_W-1:0]                  rel_count;
  logic                                              rd_busy;
  logic                                              unpack_busy;

  // Write side
  logic      [     NUM_PACKERS-1:0]                  out_valid;
  logic      [     NUM_PACKERS-1:0]                  out_ready;
  out_beat_t [     NUM_PACKERS-1:0]                  out_beat;
  addr_t     [        NUM_TAGS-1:0]                  dst_table;
  logic      [     NUM_PACKERS-1:0]                  beat_valid;
  logic      [     NUM_PACKERS-1:0]                  beat_pop;
  logic      [     NUM_PACKERS-1:0][ AXI_DATA_W-1:0] beat_data;
  logic      [     NUM_PACKERS-1:0][ AXI_STRB_W-1:0] beat_strb;
  logic      [     NUM_PACKERS-1:0]                  entry_valid;
  logic      [     NUM_PACKERS-1:0]                  entry_pop;
  logic      [     NUM_PACKERS-1:0]                  entry_is_outcome;
  tag_t      [     NUM_PACKERS-1:0]                  entry_tag;
  addr_t     [     NUM_PACKERS-1:0]                  entry_addr;
  logic      [     NUM_PACKERS-1:0][BURST_LEN_W-1:0] entry_len;
  outcome_t  [     NUM_PACKERS-1:0]                  entry_outcome;
  logic      [     NUM_PACKERS-1:0]                  pack_busy;
  logic                                              stat_wr_ready;
  logic                                              wr_busy;

  // Refuse transfers during reset
  assign o_desc_rd_ready = desc_rd_ready && i_rst_n;
  assign o_job_ready = job_ready && i_rst_n;
  assign o_enc_out_ready = out_ready[PACK_ENC] && i_rst_n;
  assign o_hdd_out_ready = out_ready[PACK_HDD] && i_rst_n;
  assign o_sel_out_ready = out_ready[PACK_SEL] && i_rst_n;
  assign o_res_out_ready = out_ready[PACK_RES] && i_rst_n;
  assign o_stat_wr_ready = stat_wr_ready && i_rst_n;
  assign job_take = i_job_valid && o_job_ready;

  // Split the job record
  always_comb begin
    job_hdr = '{
        tag: i_job.tag,
        queue_id: i_job.queue_id,
        op: i_job.op,
        profile: i_job.profile,
        park: i_job.park,
        ctx: i_job.ctx,
        mask: i_job.mask
    };
  end

  bth_dma_rd #(
      .STREAM_BYTES(STREAM_BYTES),
      .BURST_BEATS (READ_BURST_BEATS)
  ) u_rd (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_desc_rd_valid (i_desc_rd_valid),
      .o_desc_rd_ready (desc_rd_ready),
      .i_desc_rd       (i_desc_rd),
      .o_desc_rsp_valid(o_desc_rsp_valid),
      .i_desc_rsp_ready(i_desc_rsp_ready),
      .o_desc_rsp      (o_desc_rsp),
      .i_job_valid     (i_job_valid && i_rst_n),
      .o_job_ready     (job_ready),
      .i_job_hdr       (job_hdr),
      .i_job_src       (i_job.src),
      .i_job_rel       (i_job.rel),
      .o_hdr_valid     (hdr_valid),
      .i_hdr_ready     (hdr_ready),
      .o_hdr           (hdr),
      .o_hdr_len       (hdr_len),
      .o_src_wr_valid  (src_wr_valid),
      .o_src_wr_data   (src_wr_data),
      .o_rel_wr_valid  (rel_wr_valid),
      .o_rel_wr_data   (rel_wr_data),
      .o_wr_offset     (wr_offset),
      .o_wr_count      (wr_count),
      .o_wr_err        (wr_err),
      .i_src_pop       (src_pop),
      .i_rel_pop       (rel_pop),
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
      .o_busy          (rd_busy)
  );

  bth_dma_bytebuf #(
      .DEPTH (STREAM_BYTES),
      .BYTE_W(SYM_W)
  ) u_src_buf (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_wr_valid (src_wr_valid),
      .i_wr_data  (src_wr_data),
      .i_wr_offset(wr_offset),
      .i_wr_count (wr_count),
      .i_wr_err   (wr_err),
      .o_rd_valid (src_valid),
      .o_rd_data  (src_data),
      .o_rd_err   (src_err),
      .i_rd_pop   (src_pop),
      .o_count    (src_count)
  );

  bth_dma_bytebuf #(
      .DEPTH (STREAM_BYTES),
      .BYTE_W(REL_W)
  ) u_rel_buf (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_wr_valid (rel_wr_valid),
      .i_wr_data  (rel_wr_data),
      .i_wr_offset(wr_offset),
      .i_wr_count (wr_count),
      .i_wr_err   (wr_err),
      .o_rd_valid (rel_valid),
      .o_rd_data  (rel_data),
      .o_rd_err   (rel_err),
      .i_rd_pop   (rel_pop),
      .o_count    (rel_count)
  );

  bth_dma_unpack u_unpack (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_hdr_valid(hdr_valid),
      .o_hdr_ready(hdr_ready),
      .i_hdr      (hdr),
      .i_hdr_len  (hdr_len),
      .i_src_valid(src_valid),
      .i_src_data (src_data),
      .i_src_err  (src_err),
      .o_src_pop  (src_pop),
      .i_rel_valid(rel_valid),
      .i_rel_data (rel_data),
      .i_rel_err  (rel_err),
      .o_rel_pop  (rel_pop),
      .o_enc_valid(o_enc_valid),
      .i_enc_ready(i_enc_ready),
      .o_enc      (o_enc),
      .o_dec_valid(o_dec_valid),
      .i_dec_ready(i_dec_ready),
      .o_dec      (o_dec),
      .o_busy     (unpack_busy)
  );

  // Gather the producers in requester order
  always_comb begin
    out_valid[PACK_ENC] = i_enc_out_valid && i_rst_n;
    out_valid[PACK_HDD] = i_hdd_out_valid && i_rst_n;
    out_valid[PACK_SEL] = i_sel_out_valid && i_rst_n;
    out_valid[PACK_RES] = i_res_out_valid && i_rst_n;
    out_beat[PACK_ENC]  = i_enc_out;
    out_beat[PACK_HDD]  = i_hdd_out;
    out_beat[PACK_SEL]  = i_sel_out;
    out_beat[PACK_RES]  = i_res_out;
  end

  // Give the outcome-only resume port a small beat buffer
  for (genvar p = 0; p < NUM_PACKERS; p++) begin : g_pack
    bth_dma_pack #(
        .BEAT_DEPTH  ((p == PACK_RES) ? RES_BEAT_DEPTH : DATA_BEAT_DEPTH),
        .OUTCOME_ONLY(p == PACK_RES)
    ) u_pack (
        .i_clk             (i_clk),
        .i_rst_n           (i_rst_n),
        .i_out_valid       (out_valid[p]),
        .o_out_ready       (out_ready[p]),
        .i_out             (out_beat[p]),
        .i_abort_tags      (i_abort_tags),
        .i_dst_table       (dst_table),
        .o_beat_valid      (beat_valid[p]),
        .i_beat_pop        (beat_pop[p]),
        .o_beat_data       (beat_data[p]),
        .o_beat_strb       (beat_strb[p]),
        .o_entry_valid     (entry_valid[p]),
        .i_entry_pop       (entry_pop[p]),
        .o_entry_is_outcome(entry_is_outcome[p]),
        .o_entry_tag       (entry_tag[p]),
        .o_entry_addr      (entry_addr[p]),
        .o_entry_len       (entry_len[p]),
        .o_entry_outcome   (entry_outcome[p]),
        .o_busy            (pack_busy[p])
    );
  end

  bth_dma_wr #(
      .NUM_PACKERS(NUM_PACKERS),
      .BURST_LEN_W(BURST_LEN_W)
  ) u_wr (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_job_take        (job_take),
      .i_job_tag         (i_job.tag),
      .i_job_dst         (i_job.dst),
      .o_dst_table       (dst_table),
      .i_beat_valid      (beat_valid),
      .o_beat_pop        (beat_pop),
      .i_beat_data       (beat_data),
      .i_beat_strb       (beat_strb),
      .i_entry_valid     (entry_valid),
      .o_entry_pop       (entry_pop),
      .i_entry_is_outcome(entry_is_outcome),
      .i_entry_tag       (entry_tag),
      .i_entry_addr      (entry_addr),
      .i_entry_len       (entry_len),
      .i_entry_outcome   (entry_outcome),
      .i_stat_wr_valid   (i_stat_wr_valid && i_rst_n),
      .o_stat_wr_ready   (stat_wr_ready),
      .i_stat_wr_addr    (i_stat_wr.addr),
      .i_stat_wr_record  (i_stat_wr.record),
      .o_stat_rsp_valid  (o_stat_rsp_valid),
      .o_stat_rsp_err    (o_stat_rsp_err),
      .o_cpl_valid       (o_cpl_valid),
      .i_cpl_ready       (i_cpl_ready),
      .o_cpl             (o_cpl),
      .o_awvalid         (o_awvalid),
      .i_awready         (i_awready),
      .o_awid            (o_awid),
      .o_awaddr          (o_awaddr),
      .o_awlen           (o_awlen),
      .o_awsize          (o_awsize),
      .o_awburst         (o_awburst),
      .o_awlock          (o_awlock),
      .o_awcache         (o_awcache),
      .o_awprot          (o_awprot),
      .o_awqos           (o_awqos),
      .o_wvalid          (o_wvalid),
      .i_wready          (i_wready),
      .o_wdata           (o_wdata),
      .o_wstrb           (o_wstrb),
      .o_wlast           (o_wlast),
      .i_bvalid          (i_bvalid),
      .o_bready          (o_bready),
      .i_bid             (i_bid),
      .i_bresp           (i_bresp),
      .o_busy            (wr_busy)
  );

  assign o_busy = rd_busy || unpack_busy || (|pack_busy) || wr_busy ||
      (src_count != '0) || (rel_count != '0);

`ifndef SYNTHESIS
  property p_desc_rsp_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
    (o_desc_rsp_valid && !i_desc_rsp_ready) |=> (o_desc_rsp_valid && $stable(
        o_desc_rsp
    ));
  endproperty
  a_desc_rsp_stable :
  assert property (p_desc_rsp_stable);

  property p_idle_in_reset;
    @(posedge i_clk) !i_rst_n |=>
        !(o_awvalid || o_wvalid || o_arvalid || o_enc_valid || o_dec_valid ||
          o_desc_rsp_valid || o_cpl_valid || o_stat_rsp_valid);
  endproperty
  a_idle_in_reset :
  assert property (p_idle_in_reset);

  property p_no_ready_in_reset;
    @(posedge i_clk) !i_rst_n |->
        !(o_rready || o_bready || o_desc_rd_ready || o_job_ready || o_enc_out_ready ||
          o_hdd_out_ready || o_sel_out_ready || o_res_out_ready || o_stat_wr_ready);
  endproperty
  a_no_ready_in_reset :
  assert property (p_no_ready_in_reset);
`endif

endmodule
