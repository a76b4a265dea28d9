// DMA read engine

module bth_dma_rd
  import bth_pkg::*;
#(
    parameter  int unsigned STREAM_BYTES   = 128,
    parameter  int unsigned BURST_BEATS    = 8,
    parameter  int unsigned DESC_RSP_DEPTH = 8,
    parameter  int unsigned JOB_DEPTH      = 4,
    localparam int unsigned BEAT_BYTES     = AXI_STRB_W,
    localparam int unsigned LANE_W         = $clog2(BEAT_BYTES),
    localparam int unsigned STREAM_COUNT_W = $clog2(STREAM_BYTES + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Descriptor reads
    input  logic         i_desc_rd_valid,
    output logic         o_desc_rd_ready,
    input  desc_rd_req_t i_desc_rd,
    output logic         o_desc_rsp_valid,
    input  logic         i_desc_rsp_ready,
    output desc_rd_rsp_t o_desc_rsp,

    // Jobs
    input  logic     i_job_valid,
    output logic     o_job_ready,
    input  job_hdr_t i_job_hdr,
    input  addr_t    i_job_src,
    input  addr_t    i_job_rel,

    // Job headers in issue order
    output logic     o_hdr_valid,
    input  logic     i_hdr_ready,
    output job_hdr_t o_hdr,
    output len_t     o_hdr_len,

    // Byte buffer writes
    output logic                        o_src_wr_valid,
    output logic [      AXI_DATA_W-1:0] o_src_wr_data,
    output logic                        o_rel_wr_valid,
    output logic [BEAT_BYTES*REL_W-1:0] o_rel_wr_data,
    output logic [          LANE_W-1:0] o_wr_offset,
    output logic [            LANE_W:0] o_wr_count,
    output logic                        o_wr_err,
    input  logic                        i_src_pop,
    input  logic                        i_rel_pop,

    // AXI4 read address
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

    // AXI4 read data
    input  logic                  i_rvalid,
    output logic                  o_rready,
    input  logic [  AXI_ID_W-1:0] i_rid,
    input  logic [AXI_DATA_W-1:0] i_rdata,
    input  logic [           1:0] i_rresp,
    input  logic                  i_rlast,

    output logic o_busy
);

  // Read requesters
  localparam int unsigned REQ_DESC = 0;
  localparam int unsigned REQ_SRC = 1;
  localparam int unsigned REQ_REL = 2;
  localparam int unsigned NUM_REQ = 3;
  localparam int unsigned REQ_W = 2;

  // Byte streams
  localparam int unsigned STREAM_SRC = 0;
  localparam int unsigned STREAM_REL = 1;
  localparam int unsigned NUM_STREAMS = 2;

  localparam int unsigned PAGE_BYTES = 4096;
  localparam int unsigned PAGE_W = $clog2(PAGE_BYTES);
  localparam int unsigned PAGE_BEAT_W = PAGE_W - LANE_W + 1;
  localparam int unsigned BURST_BEAT_W = $clog2(BURST_BEATS + 1);
  localparam int unsigned BURST_BYTES_MAX =
      (BURST_BEATS * BEAT_BYTES > DESC_BYTES) ? BURST_BEATS * BEAT_BYTES : DESC_BYTES;
  localparam int unsigned BURST_BYTES_W = $clog2(BURST_BYTES_MAX + 1);
  localparam int unsigned DESC_COUNT_W = $clog2(DESC_RSP_DEPTH + 1);
  localparam int unsigned TRACK_W = REQ_W + QUEUE_W + LANE_W + BURST_BYTES_W;
  localparam int unsigned HDR_ENTRY_W = JOB_HDR_W + N_W;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [2:0] AXI_SIZE_8 = 3'd3;
  localparam logic [3:0] AXI_CACHE_MODIFIABLE = 4'b0011;

  // Job stage
  logic                                         job_valid_r;
  job_hdr_t                                     job_hdr_r;
  addr_t                                        job_src_r;
  addr_t                                        job_rel_r;
  logic                                         job_take;
  logic                                         job_advance;
  len_t                                         job_len;
  logic                                         job_has_rel;
  logic                                         hdr_push_ready;
  logic         [              HDR_ENTRY_W-1:0] hdr_entry;
  logic         [    $clog2(JOB_DEPTH + 1)-1:0] hdr_count;

  // Stream cursors and burst plans
  addr_t                                        cursor_addr_r    [NUM_STREAMS];
  len_t                                         cursor_left_r    [NUM_STREAMS];
  logic                                         cursors_idle;
  logic         [              NUM_STREAMS-1:0] plan_valid_r;
  logic         [             BURST_BEAT_W-1:0] plan_beats_r     [NUM_STREAMS];
  logic         [            BURST_BYTES_W-1:0] plan_bytes_r     [NUM_STREAMS];
  logic         [             BURST_BEAT_W-1:0] plan_beats       [NUM_STREAMS];
  logic         [            BURST_BYTES_W-1:0] plan_bytes       [NUM_STREAMS];
  logic         [           STREAM_COUNT_W-1:0] reserved_r       [NUM_STREAMS];
  logic         [              NUM_STREAMS-1:0] stream_issue;
  logic         [              NUM_STREAMS-1:0] stream_pop;

  // Address issue
  logic         [                  NUM_REQ-1:0] request;
  logic                                         can_issue;
  logic                                         grant_valid;
  logic         [                    REQ_W-1:0] grant_index;
  logic                                         grant_desc;
  logic                                         grant_stream;
  logic                                         issue;
  logic                                         ar_valid_r;
  addr_t                                        ar_addr_r;
  logic         [                AXI_LEN_W-1:0] ar_len_r;
  logic         [             DESC_COUNT_W-1:0] desc_reserved_r;

  // Outstanding reads in issue order
  logic         [                  TRACK_W-1:0] track_push_data;
  logic                                         track_push_ready;
  logic                                         track_valid;
  logic         [                  TRACK_W-1:0] track_head;
  logic                                         track_pop;
  logic         [$clog2(AXI_READS_MAX + 1)-1:0] track_count;
  logic         [                    REQ_W-1:0] head_kind;
  queue_t                                       head_queue;
  logic         [                   LANE_W-1:0] head_offset;
  logic         [            BURST_BYTES_W-1:0] head_bytes;

  // Read data
  logic                                         r_valid_q;
  logic         [               AXI_DATA_W-1:0] r_data_q;
  logic         [                          1:0] r_resp_q;
  logic                                         r_last_q;
  logic                                         head_first_r;
  logic         [            BURST_BYTES_W-1:0] head_left_r;
  logic         [                   LANE_W-1:0] beat_offset;
  logic         [            BURST_BYTES_W-1:0] beat_left;
  logic         [            BURST_BYTES_W-1:0] beat_room;
  logic         [            BURST_BYTES_W-1:0] beat_count;
  logic         [            BURST_BYTES_W-1:0] beat_left_after;
  logic                                         beat_done;
  logic                                         desc_push;
  logic                                         desc_push_ready;
  desc_rd_rsp_t                                 desc_push_data;
  logic                                         desc_pop;
  logic         [             DESC_COUNT_W-1:0] desc_count;

  // Stage one job
  assign job_advance = job_valid_r && cursors_idle && hdr_push_ready;
  assign o_job_ready = !job_valid_r || job_advance;
  assign job_take = i_job_valid && o_job_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_valid_r <= 1'b0;
    end else if (o_job_ready) begin
      job_valid_r <= i_job_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (job_take) begin
      job_hdr_r <= i_job_hdr;
      job_src_r <= i_job_src;
      job_rel_r <= i_job_rel;
    end
  end

  // Size the input of the staged job
  always_comb begin
    unique case (job_hdr_r.op)
      OP_DECODE: begin
        job_len = job_hdr_r.profile.n - len_t'(mask_count(job_hdr_r.profile.punct));
        job_has_rel = 1'b1;
      end
      OP_RESUME: begin
        job_len = len_t'(mask_count(job_hdr_r.mask));
        job_has_rel = 1'b1;
      end
      default: begin
        job_len = data_len(job_hdr_r.profile.n, job_hdr_r.profile.check);
        job_has_rel = 1'b0;
      end
    endcase
  end

  assign hdr_entry = {job_hdr_r, job_len};

  bth_fifo #(
      .WIDTH(HDR_ENTRY_W),
      .DEPTH(JOB_DEPTH)
  ) u_hdr_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(job_advance),
      .o_push_ready(hdr_push_ready),
      .i_push_data (hdr_entry),
      .o_pop_valid (o_hdr_valid),
      .i_pop_ready (i_hdr_ready),
      .o_pop_data  ({o_hdr, o_hdr_len}),
      .o_count     (hdr_count)
  );

  // Walk each stream in bursts
  assign cursors_idle = (cursor_left_r[STREAM_SRC] == '0) && (cursor_left_r[STREAM_REL] == '0);
  assign stream_issue[STREAM_SRC] = issue && (grant_index == REQ_W'(REQ_SRC));
  assign stream_issue[STREAM_REL] = issue && (grant_index == REQ_W'(REQ_REL));
  assign stream_pop[STREAM_SRC] = i_src_pop;
  assign stream_pop[STREAM_REL] = i_rel_pop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        cursor_left_r[s] <= '0;
      end
    end else if (job_advance) begin
      cursor_left_r[STREAM_SRC] <= job_len;
      cursor_left_r[STREAM_REL] <= job_has_rel ? job_len : '0;
    end else begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (stream_issue[s]) begin
          cursor_left_r[s] <= cursor_left_r[s] - len_t'(plan_bytes_r[s]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (job_advance) begin
      cursor_addr_r[STREAM_SRC] <= job_src_r;
      cursor_addr_r[STREAM_REL] <= job_rel_r;
    end else begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (stream_issue[s]) begin
          cursor_addr_r[s] <= cursor_addr_r[s] + addr_t'(plan_bytes_r[s]);
        end
      end
    end
  end

  // Plan the next burst
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_plan
    logic [LANE_W-1:0] offset;
    logic [PAGE_BEAT_W-1:0] page_beats;
    logic [PAGE_BEAT_W-1:0] need_beats;
    logic [PAGE_BEAT_W-1:0] beats;
    logic [PAGE_BEAT_W+LANE_W-1:0] span;

    assign offset = cursor_addr_r[s][LANE_W-1:0];
    assign page_beats = PAGE_BEAT_W'(PAGE_BYTES / BEAT_BYTES) -
        PAGE_BEAT_W'(cursor_addr_r[s][PAGE_W-1:LANE_W]);
    assign need_beats = (PAGE_BEAT_W'(offset) + PAGE_BEAT_W'(cursor_left_r[s]) +
                         PAGE_BEAT_W'(BEAT_BYTES - 1)) >> LANE_W;

    always_comb begin
      beats = PAGE_BEAT_W'(BURST_BEATS);
      if (page_beats < beats) begin
        beats = page_beats;
      end
      if (need_beats < beats) begin
        beats = need_beats;
      end
    end

    assign span = ((PAGE_BEAT_W + LANE_W)'(beats) << LANE_W) - (PAGE_BEAT_W + LANE_W)'(offset);
    assign plan_beats[s] = BURST_BEAT_W'(beats);
    assign plan_bytes[s] = ((PAGE_BEAT_W + LANE_W)'(cursor_left_r[s]) < span) ?
        BURST_BYTES_W'(cursor_left_r[s]) : BURST_BYTES_W'(span);
  end

  // Register the plan to keep the burst arithmetic off the issue path. The plan is
  // invalid for one cycle after each cursor move.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      plan_valid_r <= '0;
      for (int s = 0; s < NUM_STREAMS; s++) begin
        plan_beats_r[s] <= '0;
        plan_bytes_r[s] <= '0;
      end
    end else begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        plan_valid_r[s] <= !job_advance && !stream_issue[s] && (cursor_left_r[s] != '0);
        plan_beats_r[s] <= plan_beats[s];
        plan_bytes_r[s] <= plan_bytes[s];
      end
    end
  end

  // Count bytes in flight or buffered per stream
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        reserved_r[s] <= '0;
      end
    end else begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        reserved_r[s] <= reserved_r[s] +
            (stream_issue[s] ? STREAM_COUNT_W'(plan_bytes_r[s]) : '0) -
            STREAM_COUNT_W'(stream_pop[s]);
      end
    end
  end

  // Request a read only with room reserved for its data
  assign request[REQ_DESC] = i_desc_rd_valid &&
      (32'(desc_reserved_r) + DESC_BEATS <= DESC_RSP_DEPTH);
  assign request[REQ_SRC] = plan_valid_r[STREAM_SRC] &&
      (32'(reserved_r[STREAM_SRC]) + 32'(plan_bytes_r[STREAM_SRC]) <= STREAM_BYTES);
  assign request[REQ_REL] = plan_valid_r[STREAM_REL] &&
      (32'(reserved_r[STREAM_REL]) + 32'(plan_bytes_r[STREAM_REL]) <= STREAM_BYTES);
  assign can_issue = (!ar_valid_r || i_arready) && track_push_ready;
  assign issue = can_issue && grant_valid;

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

  assign grant_desc = grant_index == REQ_W'(REQ_DESC);
  assign grant_stream = (grant_index == REQ_W'(REQ_REL)) ? 1'(STREAM_REL) : 1'(STREAM_SRC);
  assign o_desc_rd_ready = issue && grant_desc;

  // Load the read address register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r <= 1'b0;
      ar_addr_r  <= '0;
      ar_len_r   <= '0;
    end else if (issue) begin
      ar_valid_r <= 1'b1;
      if (grant_desc) begin
        ar_addr_r <= i_desc_rd.addr;
        ar_len_r  <= AXI_LEN_W'(DESC_BEATS - 1);
      end else begin
        ar_addr_r <= {cursor_addr_r[grant_stream][AXI_ADDR_W-1:LANE_W], LANE_W'(0)};
        ar_len_r  <= AXI_LEN_W'(plan_beats_r[grant_stream]) - AXI_LEN_W'(1);
      end
    end else if (i_arready) begin
      ar_valid_r <= 1'b0;
    end
  end

  assign o_arvalid = ar_valid_r;
  assign o_arid = '0;
  assign o_araddr = ar_addr_r;
  assign o_arlen = ar_len_r;
  assign o_arsize = AXI_SIZE_8;
  assign o_arburst = AXI_BURST_INCR;
  assign o_arlock = 1'b0;
  assign o_arcache = AXI_CACHE_MODIFIABLE;
  assign o_arprot = '0;
  assign o_arqos = '0;

  // Reserve descriptor response entries
  assign desc_pop = o_desc_rsp_valid && i_desc_rsp_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      desc_reserved_r <= '0;
    end else begin
      desc_reserved_r <= desc_reserved_r +
          ((issue && grant_desc) ? DESC_COUNT_W'(DESC_BEATS) : '0) -
          DESC_COUNT_W'(desc_pop);
    end
  end

  // Record every read until its last beat
  always_comb begin
    if (grant_desc) begin
      track_push_data = {
        REQ_W'(REQ_DESC), i_desc_rd.queue_id, LANE_W'(0), BURST_BYTES_W'(DESC_BYTES)
      };
    end else begin
      track_push_data = {
        grant_index,
        QUEUE_W'(0),
        cursor_addr_r[grant_stream][LANE_W-1:0],
        plan_bytes_r[grant_stream]
      };
    end
  end

  bth_fifo #(
      .WIDTH(TRACK_W),
      .DEPTH(AXI_READS_MAX)
  ) u_track_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(issue),
      .o_push_ready(track_push_ready),
      .i_push_data (track_push_data),
      .o_pop_valid (track_valid),
      .i_pop_ready (track_pop),
      .o_pop_data  (track_head),
      .o_count     (track_count)
  );

  assign {head_kind, head_queue, head_offset, head_bytes} = track_head;

  // Register the read data channel
  assign o_rready = i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= i_rvalid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rvalid) begin
      r_data_q <= i_rdata;
      r_resp_q <= i_rresp;
      r_last_q <= i_rlast;
    end
  end

  // Take the wanted bytes of each beat
  assign beat_offset = head_first_r ? head_offset : '0;
  assign beat_left = head_first_r ? head_bytes : head_left_r;
  assign beat_room = BURST_BYTES_W'(BEAT_BYTES) - BURST_BYTES_W'(beat_offset);
  assign beat_count = (beat_left < beat_room) ? beat_left : beat_room;
  assign beat_left_after = beat_left - beat_count;
  assign beat_done = beat_left_after == '0;
  assign track_pop = r_valid_q && track_valid && beat_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_first_r <= 1'b1;
      head_left_r  <= '0;
    end else if (r_valid_q) begin
      head_first_r <= beat_done;
      head_left_r  <= beat_left_after;
    end
  end

  // Route the beat to its destination
  assign o_src_wr_valid = r_valid_q && track_valid && (head_kind == REQ_W'(REQ_SRC));
  assign o_rel_wr_valid = r_valid_q && track_valid && (head_kind == REQ_W'(REQ_REL));
  assign o_src_wr_data  = r_data_q;
  always_comb begin
    for (int m = 0; m < BEAT_BYTES; m++) begin
      o_rel_wr_data[m*REL_W+:REL_W] = r_data_q[m*SYM_W+:REL_W];
    end
  end
  assign o_wr_offset = beat_offset;
  assign o_wr_count = (LANE_W + 1)'(beat_count);
  assign o_wr_err = r_resp_q != AXI_RESP_OKAY;

  assign desc_push = r_valid_q && track_valid && (head_kind == REQ_W'(REQ_DESC));
  assign desc_push_data = '{
          queue_id: head_queue,
          data: r_data_q,
          err: r_resp_q != AXI_RESP_OKAY,
          last: beat_done
      };

  bth_fifo #(
      .WIDTH($bits(desc_rd_rsp_t)),
      .DEPTH(DESC_RSP_DEPTH)
  ) u_desc_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(desc_push),
      .o_push_ready(desc_push_ready),
      .i_push_data (desc_push_data),
      .o_pop_valid (o_desc_rsp_valid),
      .i_pop_ready (i_desc_rsp_ready),
      .o_pop_data  (o_desc_rsp),
      .o_count     (desc_count)
  );

  assign o_busy = job_valid_r || !cursors_idle || ar_valid_r || (track_count != '0) ||
      (desc_count != '0) || (hdr_count != '0) || r_valid_q;

`ifndef SYNTHESIS
  logic [$clog2(AXI_READS_MAX + 1):0] reads_open_r;

  // Count reads between address handshake and last beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reads_open_r <= '0;
    end else begin
      reads_open_r <= reads_open_r + $bits(reads_open_r)'(o_arvalid && i_arready) -
          $bits(reads_open_r)'(i_rvalid && o_rready && i_rlast);
    end
  end

  property p_reads_bounded;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(reads_open_r) <= AXI_READS_MAX;
  endproperty
  a_reads_bounded :
  assert property (p_reads_bounded);

  property p_ar_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (o_arvalid && !i_arready) |=> (o_arvalid && $stable(
        o_araddr
    ) && $stable(
        o_arlen
    ));
  endproperty
  a_ar_stable :
  assert property (p_ar_stable);

  property p_ar_in_page;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_arvalid |-> 32'(o_araddr[PAGE_W-1:0]) + (32'(o_arlen) + 1) * BEAT_BYTES <= PAGE_BYTES;
  endproperty
  a_ar_in_page :
  assert property (p_ar_in_page);

  property p_ar_len;
    @(posedge i_clk) disable iff (!i_rst_n) o_arvalid |-> 32'(o_arlen) < AXI_BURST_MAX;
  endproperty
  a_ar_len :
  assert property (p_ar_len);

  property p_ar_aligned;
    @(posedge i_clk) disable iff (!i_rst_n) o_arvalid |-> o_araddr[LANE_W-1:0] == '0;
  endproperty
  a_ar_aligned :
  assert property (p_ar_aligned);

  property p_rready_out_of_reset;
    @(posedge i_clk) i_rst_n |-> o_rready;
  endproperty
  a_rready_out_of_reset :
  assert property (p_rready_out_of_reset);

  property p_r_expected;
    @(posedge i_clk) disable iff (!i_rst_n) r_valid_q |-> track_valid;
  endproperty
  a_r_expected :
  assert property (p_r_expected);

  property p_r_last_matches;
    @(posedge i_clk) disable iff (!i_rst_n) r_valid_q |-> (r_last_q == beat_done);
  endproperty
  a_r_last_matches :
  assert property (p_r_last_matches);

  property p_rid_zero;
    @(posedge i_clk) disable iff (!i_rst_n) i_rvalid |-> (i_rid == '0);
  endproperty
  a_rid_zero :
  assert property (p_rid_zero);

  property p_desc_room;
    @(posedge i_clk) disable iff (!i_rst_n) desc_push |-> desc_push_ready;
  endproperty
  a_desc_room :
  assert property (p_desc_room);

  property p_desc_aligned;
    @(posedge i_clk) disable iff (!i_rst_n) i_desc_rd_valid |-> i_desc_rd.addr[$clog2(
        DESC_BYTES
    )-1:0] == '0;
  endproperty
  a_desc_aligned :
  assert property (p_desc_aligned);

  property p_reservation_bounded;
    @(posedge i_clk) disable iff (!i_rst_n)
    (32'(reserved_r[STREAM_SRC]) <= STREAM_BYTES) && (32'(reserved_r[STREAM_REL]) <= STREAM_BYTES);
  endproperty
  a_reservation_bounded :
  assert property (p_reservation_bounded);

  property p_job_not_empty;
    @(posedge i_clk) disable iff (!i_rst_n) job_advance |-> (job_len != '0);
  endproperty
  a_job_not_empty :
  assert property (p_job_not_empty);

  property p_job_op_known;
    @(posedge i_clk) disable iff (!i_rst_n)
    job_valid_r |-> (job_hdr_r.op inside {OP_ENCODE, OP_RELEASE, OP_DECODE, OP_RESUME});
  endproperty
  a_job_op_known :
  assert property (p_job_op_known);
`endif

endmodule
