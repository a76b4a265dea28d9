// DMA write engine

module bth_dma_wr
  import bth_pkg::*;
#(
    parameter  int unsigned NUM_PACKERS  = 3,
    parameter  int unsigned BURST_LEN_W  = $clog2(AXI_BURST_MAX),
    parameter  int unsigned WRITES_MAX   = 8,
    parameter  int unsigned STATUS_DEPTH = 2,
    parameter  int unsigned ORDER_DEPTH  = 2,
    localparam int unsigned BEAT_BYTES   = AXI_STRB_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // Job issue, for the destination table
    input logic i_job_take,
    input tag_t i_job_tag,
    input addr_t i_job_dst,
    output addr_t [NUM_TAGS-1:0] o_dst_table,

    // Packed beats per producer
    input  logic [NUM_PACKERS-1:0]                 i_beat_valid,
    output logic [NUM_PACKERS-1:0]                 o_beat_pop,
    input  logic [NUM_PACKERS-1:0][AXI_DATA_W-1:0] i_beat_data,
    input  logic [NUM_PACKERS-1:0][AXI_STRB_W-1:0] i_beat_strb,

    // Bursts and outcomes per producer
    input  logic     [NUM_PACKERS-1:0]                  i_entry_valid,
    output logic     [NUM_PACKERS-1:0]                  o_entry_pop,
    input  logic     [NUM_PACKERS-1:0]                  i_entry_is_outcome,
    input  tag_t     [NUM_PACKERS-1:0]                  i_entry_tag,
    input  addr_t    [NUM_PACKERS-1:0]                  i_entry_addr,
    input  logic     [NUM_PACKERS-1:0][BURST_LEN_W-1:0] i_entry_len,
    input  outcome_t [NUM_PACKERS-1:0]                  i_entry_outcome,

    // Status records
    input  logic                     i_stat_wr_valid,
    output logic                     o_stat_wr_ready,
    input  addr_t                    i_stat_wr_addr,
    input  logic  [2*AXI_DATA_W-1:0] i_stat_wr_record,
    output logic                     o_stat_rsp_valid,
    output logic                     o_stat_rsp_err,

    // Completions
    output logic        o_cpl_valid,
    input  logic        i_cpl_ready,
    output completion_t o_cpl,

    // AXI4 write address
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

    // AXI4 write data
    output logic                  o_wvalid,
    input  logic                  i_wready,
    output logic [AXI_DATA_W-1:0] o_wdata,
    output logic [AXI_STRB_W-1:0] o_wstrb,
    output logic                  o_wlast,

    // AXI4 write response
    input  logic                i_bvalid,
    output logic                o_bready,
    input  logic [AXI_ID_W-1:0] i_bid,
    input  logic [         1:0] i_bresp,

    output logic o_busy
);

  // Write requesters, the status writer last
  localparam int unsigned NUM_REQ = NUM_PACKERS + 1;
  localparam int unsigned REQ_W = $clog2(NUM_REQ);
  localparam int unsigned PACKER_W = (NUM_PACKERS > 1) ? $clog2(NUM_PACKERS) : 1;
  localparam int unsigned REQ_STATUS = NUM_PACKERS;
  localparam int unsigned STATUS_BEATS = STATUS_BYTES / BEAT_BYTES;

  localparam int unsigned LANE_W = $clog2(BEAT_BYTES);
  localparam int unsigned PAGE_W = 12;
  localparam int unsigned ORDER_W = REQ_W + BURST_LEN_W;
  localparam int unsigned OWNER_W = 1 + TAG_W;
  localparam int unsigned COUNT_W = $clog2(WRITES_MAX + 1);
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [2:0] AXI_SIZE_8 = 3'd3;
  localparam logic [3:0] AXI_CACHE_MODIFIABLE = 4'b0011;

  // Per-tag state
  addr_t                                      dst_r            [NUM_TAGS];
  logic        [                NUM_TAGS-1:0] open_r;
  logic        [                NUM_TAGS-1:0] done_r;
  logic        [                NUM_TAGS-1:0] write_err_r;
  logic        [                 COUNT_W-1:0] count_r          [NUM_TAGS];
  logic        [                NUM_TAGS-1:0] count_up;
  logic        [                NUM_TAGS-1:0] count_down;
  outcome_t                                   outcome_r        [NUM_TAGS];

  // Status records waiting
  logic                                       stat_valid;
  addr_t                                      stat_addr;
  logic        [            2*AXI_DATA_W-1:0] stat_record;
  logic                                       stat_pop;
  logic                                       stat_aw_done_r;
  logic        [$clog2(STATUS_DEPTH + 1)-1:0] stat_count;

  // Address issue
  logic        [                 NUM_REQ-1:0] request;
  logic                                       can_issue;
  logic                                       grant_valid;
  logic        [                   REQ_W-1:0] grant_index;
  logic                                       grant_status;
  logic                                       issue;
  tag_t                                       issue_tag;
  logic        [             NUM_PACKERS-1:0] take_outcome;
  logic                                       aw_valid_r;
  addr_t                                      aw_addr_r;
  logic        [               AXI_LEN_W-1:0] aw_len_r;

  // Data order
  logic                                       order_push_ready;
  logic                                       order_valid;
  logic        [                 ORDER_W-1:0] order_head;
  logic        [                   REQ_W-1:0] w_source;
  logic        [             BURST_LEN_W-1:0] w_len;
  logic        [             BURST_LEN_W-1:0] w_beat_r;
  logic                                       w_fire;
  logic                                       w_done;
  logic        [ $clog2(ORDER_DEPTH + 1)-1:0] order_count;

  // Response owners
  logic                                       owner_push_ready;
  logic                                       owner_valid;
  logic        [                 OWNER_W-1:0] owner_head;
  logic                                       owner_is_status;
  tag_t                                       owner_tag;
  logic        [  $clog2(WRITES_MAX + 1)-1:0] owner_count;
  logic                                       b_valid_q;
  logic                                       b_take;
  logic                                       b_err_q;

  // Completions
  logic        [                NUM_TAGS-1:0] cpl_request;
  logic                                       cpl_load;
  logic                                       cpl_grant_valid;
  tag_t                                       cpl_grant_tag;
  logic                                       cpl_select;
  logic                                       cpl_valid_r;
  completion_t                                cpl_r;
  outcome_t                                   cpl_outcome;

  // Record the destination at job issue
  always_ff @(posedge i_clk) begin
    if (i_job_take) begin
      dst_r[i_job_tag] <= i_job_dst;
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_TAGS; t++) begin
      o_dst_table[t] = dst_r[t];
    end
  end

  // Queue status records
  bth_fifo #(
      .WIDTH(AXI_ADDR_W + 2 * AXI_DATA_W),
      .DEPTH(STATUS_DEPTH)
  ) u_stat_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_stat_wr_valid),
      .o_push_ready(o_stat_wr_ready),
      .i_push_data ({i_stat_wr_addr, i_stat_wr_record}),
      .o_pop_valid (stat_valid),
      .i_pop_ready (stat_pop),
      .o_pop_data  ({stat_addr, stat_record}),
      .o_count     (stat_count)
  );

  // Take outcomes as they reach the head of their queue
  always_comb begin
    for (int r = 0; r < NUM_PACKERS; r++) begin
      request[r] = i_entry_valid[r] && !i_entry_is_outcome[r];
      take_outcome[r] = i_entry_valid[r] && i_entry_is_outcome[r];
    end
    request[REQ_STATUS] = stat_valid && !stat_aw_done_r;
  end

  // Grant one whole burst at a time, round robin
  assign can_issue = (!aw_valid_r || i_awready) && order_push_ready && owner_push_ready;
  assign issue = can_issue && grant_valid;
  assign grant_status = grant_index == REQ_W'(REQ_STATUS);
  assign issue_tag = grant_status ? '0 : i_entry_tag[grant_index[PACKER_W-1:0]];

  bth_dma_arb #(
      .WIDTH(NUM_REQ)
  ) u_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_request    (request),
      .i_accept     (issue),
      .o_grant_valid(grant_valid),
      .o_grant_index(grant_index)
  );

  always_comb begin
    for (int r = 0; r < NUM_PACKERS; r++) begin
      o_entry_pop[r] = take_outcome[r] || (issue && grant_index == REQ_W'(r));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_valid_r <= 1'b0;
      aw_addr_r  <= '0;
      aw_len_r   <= '0;
    end else if (issue) begin
      aw_valid_r <= 1'b1;
      if (grant_status) begin
        aw_addr_r <= stat_addr;
        aw_len_r  <= AXI_LEN_W'(STATUS_BEATS - 1);
      end else begin
        aw_addr_r <= i_entry_addr[grant_index[PACKER_W-1:0]];
        aw_len_r  <= AXI_LEN_W'(i_entry_len[grant_index[PACKER_W-1:0]]);
      end
    end else if (i_awready) begin
      aw_valid_r <= 1'b0;
    end
  end

  assign o_awvalid = aw_valid_r;
  assign o_awid = '0;
  assign o_awaddr = aw_addr_r;
  assign o_awlen = aw_len_r;
  assign o_awsize = AXI_SIZE_8;
  assign o_awburst = AXI_BURST_INCR;
  assign o_awlock = 1'b0;
  assign o_awcache = AXI_CACHE_MODIFIABLE;
  assign o_awprot = '0;
  assign o_awqos = '0;

  // Keep the status record until its data is sent
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stat_aw_done_r <= 1'b0;
    end else if (issue && grant_status) begin
      stat_aw_done_r <= 1'b1;
    end else if (stat_pop) begin
      stat_aw_done_r <= 1'b0;
    end
  end

  // Send data in address order
  bth_fifo #(
      .WIDTH(ORDER_W),
      .DEPTH(ORDER_DEPTH)
  ) u_order_fifo (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push_valid(issue),
      .o_push_ready(order_push_ready),
      .i_push_data({
        grant_index,
        grant_status ? BURST_LEN_W'(STATUS_BEATS - 1) : i_entry_len[grant_index[PACKER_W-1:0]]
      }),
      .o_pop_valid(order_valid),
      .i_pop_ready(w_done),
      .o_pop_data(order_head),
      .o_count(order_count)
  );

  assign {w_source, w_len} = order_head;

  always_comb begin
    if (w_source == REQ_W'(REQ_STATUS)) begin
      o_wvalid = order_valid;
      o_wdata  = w_beat_r[0] ? stat_record[2*AXI_DATA_W-1:AXI_DATA_W] : stat_record[AXI_DATA_W-1:0];
      o_wstrb  = '1;
    end else begin
      o_wvalid = order_valid && i_beat_valid[w_source[PACKER_W-1:0]];
      o_wdata  = i_beat_data[w_source[PACKER_W-1:0]];
      o_wstrb  = i_beat_strb[w_source[PACKER_W-1:0]];
    end
  end

  assign o_wlast  = w_beat_r == w_len;
  assign w_fire   = o_wvalid && i_wready;
  assign w_done   = w_fire && o_wlast;
  assign stat_pop = w_done && (w_source == REQ_W'(REQ_STATUS));

  always_comb begin
    for (int r = 0; r < NUM_PACKERS; r++) begin
      o_beat_pop[r] = w_fire && (w_source == REQ_W'(r));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_beat_r <= '0;
    end else if (w_done) begin
      w_beat_r <= '0;
    end else if (w_fire) begin
      w_beat_r <= w_beat_r + BURST_LEN_W'(1);
    end
  end

  // Record the owner of every write. Responses return in issue order because every
  // write uses ID 0.
  bth_fifo #(
      .WIDTH(OWNER_W),
      .DEPTH(WRITES_MAX)
  ) u_owner_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(issue),
      .o_push_ready(owner_push_ready),
      .i_push_data ({grant_status, issue_tag}),
      .o_pop_valid (owner_valid),
      .i_pop_ready (b_take),
      .o_pop_data  (owner_head),
      .o_count     (owner_count)
  );

  assign {owner_is_status, owner_tag} = owner_head;

  // Register the response channel
  assign o_bready = i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_q <= 1'b0;
      b_err_q   <= 1'b0;
    end else begin
      b_valid_q <= i_bvalid;
      b_err_q   <= i_bresp != AXI_RESP_OKAY;
    end
  end

  assign b_take = b_valid_q && owner_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_stat_rsp_valid <= 1'b0;
      o_stat_rsp_err   <= 1'b0;
    end else begin
      o_stat_rsp_valid <= b_take && owner_is_status;
      o_stat_rsp_err   <= b_err_q;
    end
  end

  // Count writes per tag and collect outcomes
  always_comb begin
    for (int t = 0; t < NUM_TAGS; t++) begin
      count_up[t]   = issue && !grant_status && (issue_tag == tag_t'(t));
      count_down[t] = b_take && !owner_is_status && (owner_tag == tag_t'(t));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r      <= '0;
      done_r      <= '0;
      write_err_r <= '0;
      for (int t = 0; t < NUM_TAGS; t++) begin
        count_r[t] <= '0;
      end
    end else begin
      for (int t = 0; t < NUM_TAGS; t++) begin
        count_r[t] <= count_r[t] + COUNT_W'(count_up[t]) - COUNT_W'(count_down[t]);
        if (count_down[t] && b_err_q) begin
          write_err_r[t] <= 1'b1;
        end
        for (int r = 0; r < NUM_PACKERS; r++) begin
          if (take_outcome[r] && i_entry_tag[r] == tag_t'(t)) begin
            done_r[t] <= 1'b1;
          end
        end
        if (cpl_select && cpl_grant_tag == tag_t'(t)) begin
          done_r[t]      <= 1'b0;
          write_err_r[t] <= 1'b0;
        end
        if (i_job_take && i_job_tag == tag_t'(t)) begin
          open_r[t] <= 1'b1;
        end else if (o_cpl_valid && i_cpl_ready && o_cpl.tag == tag_t'(t)) begin
          open_r[t] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int r = 0; r < NUM_PACKERS; r++) begin
      if (take_outcome[r]) begin
        outcome_r[i_entry_tag[r]] <= i_entry_outcome[r];
      end
    end
  end

  // Complete a tag after its outcome and last response
  always_comb begin
    for (int t = 0; t < NUM_TAGS; t++) begin
      cpl_request[t] = done_r[t] && (count_r[t] == '0);
    end
  end

  assign cpl_load   = !cpl_valid_r || i_cpl_ready;
  assign cpl_select = cpl_load && cpl_grant_valid;

  bth_dma_arb #(
      .WIDTH(NUM_TAGS)
  ) u_cpl_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_request    (cpl_request),
      .i_accept     (cpl_select),
      .o_grant_valid(cpl_grant_valid),
      .o_grant_index(cpl_grant_tag)
  );

  // Fold a write error into a result that carries no earlier error
  always_comb begin
    cpl_outcome = outcome_r[cpl_grant_tag];
    if (write_err_r[cpl_grant_tag] && (cpl_outcome.result < RES_MALFORMED)) begin
      cpl_outcome = outcome_of(RES_DATA_WRITE_ERR, '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cpl_valid_r <= 1'b0;
      cpl_r       <= '0;
    end else if (cpl_load) begin
      cpl_valid_r <= cpl_grant_valid;
      if (cpl_grant_valid) begin
        cpl_r <= '{tag: cpl_grant_tag, outcome: cpl_outcome};
      end
    end
  end

  assign o_cpl_valid = cpl_valid_r;
  assign o_cpl = cpl_r;

  assign o_busy = (|open_r) || aw_valid_r || (order_count != '0) || (owner_count != '0) ||
      (stat_count != '0) || b_valid_q || o_stat_rsp_valid || cpl_valid_r;

`ifndef SYNTHESIS
  logic [AXI_LEN_W-1:0] check_len_q  [$];
  logic [AXI_LEN_W-1:0] check_beat_r;

  // Follow burst lengths in address order to check WLAST
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_len_q.delete();
      check_beat_r <= '0;
    end else begin
      if (issue) begin
        check_len_q.push_back(
            grant_status ? AXI_LEN_W'(STATUS_BEATS - 1) : AXI_LEN_W'(i_entry_len[grant_index[PACKER_W-1:0]]));
      end
      if (w_fire) begin
        if (check_len_q.size() == 0) begin
          $error("bth_dma_wr: write data with no burst issued");
        end else if (o_wlast != (check_beat_r == check_len_q[0])) begin
          $error("bth_dma_wr: WLAST on beat %0d of a %0d-beat burst", check_beat_r,
                 check_len_q[0] + 1);
        end
        if (o_wlast) begin
          void'(check_len_q.pop_front());
          check_beat_r <= '0;
        end else begin
          check_beat_r <= check_beat_r + AXI_LEN_W'(1);
        end
      end
    end
  end

  property p_aw_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (o_awvalid && !i_awready) |=> (o_awvalid && $stable(
        o_awaddr
    ) && $stable(
        o_awlen
    ));
  endproperty
  a_aw_stable :
  assert property (p_aw_stable);

  property p_w_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (o_wvalid && !i_wready) |=> (o_wvalid && $stable(
        o_wdata
    ) && $stable(
        o_wstrb
    ) && $stable(
        o_wlast
    ));
  endproperty
  a_w_stable :
  assert property (p_w_stable);

  property p_aw_in_page;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_awvalid |-> 32'(o_awaddr[PAGE_W-1:0]) + (32'(o_awlen) + 1) * BEAT_BYTES <= (1 << PAGE_W);
  endproperty
  a_aw_in_page :
  assert property (p_aw_in_page);

  property p_aw_len;
    @(posedge i_clk) disable iff (!i_rst_n) o_awvalid |-> 32'(o_awlen) < AXI_BURST_MAX;
  endproperty
  a_aw_len :
  assert property (p_aw_len);

  property p_aw_aligned;
    @(posedge i_clk) disable iff (!i_rst_n) o_awvalid |-> o_awaddr[LANE_W-1:0] == '0;
  endproperty
  a_aw_aligned :
  assert property (p_aw_aligned);

  property p_w_data_ready;
    @(posedge i_clk) disable iff (!i_rst_n)
    (order_valid && w_source != REQ_W'(REQ_STATUS)) |-> i_beat_valid[w_source[PACKER_W-1:0]];
  endproperty
  a_w_data_ready :
  assert property (p_w_data_ready);

  property p_w_strobe;
    @(posedge i_clk) disable iff (!i_rst_n) o_wvalid |-> (o_wstrb != '0);
  endproperty
  a_w_strobe :
  assert property (p_w_strobe);

  property p_bready_out_of_reset;
    @(posedge i_clk) i_rst_n |-> o_bready;
  endproperty
  a_bready_out_of_reset :
  assert property (p_bready_out_of_reset);

  property p_b_expected;
    @(posedge i_clk) disable iff (!i_rst_n) b_valid_q |-> owner_valid;
  endproperty
  a_b_expected :
  assert property (p_b_expected);

  property p_bid_zero;
    @(posedge i_clk) disable iff (!i_rst_n) i_bvalid |-> (i_bid == '0);
  endproperty
  a_bid_zero :
  assert property (p_bid_zero);

  property p_status_aligned;
    @(posedge i_clk) disable iff (!i_rst_n) i_stat_wr_valid |-> (i_stat_wr_addr[$clog2(
        STATUS_BYTES
    )-1:0] == '0);
  endproperty
  a_status_aligned :
  assert property (p_status_aligned);

  property p_job_tag_free;
    @(posedge i_clk) disable iff (!i_rst_n) i_job_take |-> !open_r[i_job_tag];
  endproperty
  a_job_tag_free :
  assert property (p_job_tag_free);

  property p_write_tag_open;
    @(posedge i_clk) disable iff (!i_rst_n) (issue && !grant_status) |-> open_r[issue_tag];
  endproperty
  a_write_tag_open :
  assert property (p_write_tag_open);

  for (genvar r = 0; r < NUM_PACKERS; r++) begin : g_outcome_check
    property p_one_outcome;
      @(posedge i_clk) disable iff (!i_rst_n)
      take_outcome[r] |-> (open_r[i_entry_tag[r]] && !done_r[i_entry_tag[r]]);
    endproperty
    a_one_outcome :
    assert property (p_one_outcome);
  end

  property p_cpl_open;
    @(posedge i_clk) disable iff (!i_rst_n) o_cpl_valid |-> open_r[o_cpl.tag];
  endproperty
  a_cpl_open :
  assert property (p_cpl_open);

  property p_cpl_once;
    @(posedge i_clk) disable iff (!i_rst_n)
    (o_cpl_valid && i_cpl_ready) |=> !(o_cpl_valid && o_cpl.tag == $past(
        o_cpl.tag
    ));
  endproperty
  a_cpl_once :
  assert property (p_cpl_once);

  property p_cpl_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
    (o_cpl_valid && !i_cpl_ready) |=> (o_cpl_valid && $stable(
        o_cpl
    ));
  endproperty
  a_cpl_stable :
  assert property (p_cpl_stable);
`endif

endmodule
