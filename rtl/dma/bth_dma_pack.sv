// DMA output symbol packer

module bth_dma_pack
  import bth_pkg::*;
#(
    parameter  int unsigned BURST_BEATS  = AXI_BURST_MAX,
    parameter  int unsigned BEAT_DEPTH   = AXI_BURST_MAX + 4,
    parameter  int unsigned ENTRY_DEPTH  = 4,
    parameter  bit          OUTCOME_ONLY = 1'b0,
    localparam int unsigned BEAT_BYTES   = AXI_STRB_W,
    localparam int unsigned BURST_LEN_W  = $clog2(BURST_BEATS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Output stream of one producer
    input  logic      i_out_valid,
    output logic      o_out_ready,
    input  out_beat_t i_out,

    input logic  [NUM_TAGS-1:0] i_abort_tags,
    input addr_t [NUM_TAGS-1:0] i_dst_table,

    // Packed beats
    output logic                  o_beat_valid,
    input  logic                  i_beat_pop,
    output logic [AXI_DATA_W-1:0] o_beat_data,
    output logic [AXI_STRB_W-1:0] o_beat_strb,

    // Bursts and outcomes in stream order
    output logic                       o_entry_valid,
    input  logic                       i_entry_pop,
    output logic                       o_entry_is_outcome,
    output tag_t                       o_entry_tag,
    output addr_t                      o_entry_addr,
    output logic     [BURST_LEN_W-1:0] o_entry_len,
    output outcome_t                   o_entry_outcome,

    output logic o_busy
);

  localparam int unsigned LANE_W = $clog2(BEAT_BYTES);
  localparam int unsigned BEAT_ADDR_W = AXI_ADDR_W - LANE_W;
  localparam int unsigned PAGE_W = 12;
  localparam int unsigned BURST_COUNT_W = $clog2(BURST_BEATS + 1);
  localparam int unsigned BEAT_W = AXI_DATA_W + AXI_STRB_W;
  localparam int unsigned ENTRY_W = 1 + TAG_W + AXI_ADDR_W + BURST_LEN_W + OUTCOME_W;

  logic                                active_r;
  addr_t                               addr_r;
  sym_t  [             BEAT_BYTES-1:0] beat_data_r;
  logic  [             AXI_STRB_W-1:0] beat_strb_r;
  addr_t                               burst_addr_r;
  logic  [          BURST_COUNT_W-1:0] burst_beats_r;

  logic                                data_beat;
  logic                                outcome_beat;
  logic                                pending;
  logic                                space;
  logic                                take_data;
  logic                                take_outcome;
  logic                                flush;
  logic                                place;
  addr_t                               addr;
  logic  [                 LANE_W-1:0] lane;
  logic  [                   LANE_W:0] lane_end;
  addr_t                               addr_next;
  sym_t  [               OUT_SYMS-1:0] symbols;
  logic  [               OUT_SYMS-1:0] symbol_mask;
  sym_t  [             BEAT_BYTES-1:0] rotated;
  logic  [           2*BEAT_BYTES-1:0] window_strb;
  logic  [             AXI_STRB_W-1:0] current_strb;
  logic  [             AXI_STRB_W-1:0] spill_strb;
  sym_t  [             BEAT_BYTES-1:0] beat_data_new;
  logic  [             AXI_STRB_W-1:0] beat_strb_new;
  addr_t                               burst_start;
  addr_t                               next_beat_addr;
  logic                                beat_complete;
  logic  [          BURST_COUNT_W-1:0] beats_after;
  logic                                burst_close;
  logic                                flush_partial;
  logic  [          BURST_COUNT_W-1:0] flush_beats;

  logic                                beat_push;
  logic                                beat_push_ready;
  logic  [                 BEAT_W-1:0] beat_push_data;
  logic                                entry_push;
  logic                                entry_push_ready;
  logic  [                ENTRY_W-1:0] entry_push_data;
  logic  [                ENTRY_W-1:0] entry_head;
  logic  [ $clog2(BEAT_DEPTH + 1)-1:0] beat_count;
  logic  [$clog2(ENTRY_DEPTH + 1)-1:0] entry_count;

  // Classify the incoming beat. The data path of an outcome-only producer is tied off here and
  // removed by synthesis.
  assign data_beat = i_out_valid && !i_out.is_outcome && !OUTCOME_ONLY;
  assign outcome_beat = i_out_valid && i_out.is_outcome;
  assign pending = (beat_strb_r != '0) || (burst_beats_r != '0);
  assign space = beat_push_ready && entry_push_ready;

  // Close an open burst before taking the outcome
  assign take_data = data_beat && space;
  assign flush = outcome_beat && pending && space;
  assign take_outcome = outcome_beat && !pending && entry_push_ready;
  assign o_out_ready = take_data || take_outcome;

  // Drop the data of an aborted job
  assign place = take_data && !i_abort_tags[i_out.tag];

  // Advance the address by the symbol count
  assign addr = active_r ? addr_r : i_dst_table[i_out.tag];
  assign lane = addr[LANE_W-1:0];
  assign lane_end = {1'b0, lane} + (LANE_W + 1)'(i_out.count);
  assign addr_next = {
    addr[AXI_ADDR_W-1:LANE_W] + BEAT_ADDR_W'(lane_end[LANE_W]), lane_end[LANE_W-1:0]
  };
  assign next_beat_addr = {addr_next[AXI_ADDR_W-1:LANE_W], LANE_W'(0)};

  // Rotate the symbols onto their byte lanes. Lanes below the start lane wrap into the next
  // beat of the 16-byte window.
  assign symbols = i_out.payload[AXI_DATA_W-1:0];

  always_comb begin
    for (int b = 0; b < BEAT_BYTES; b++) begin
      rotated[b] = symbols[LANE_W'(b)-lane];
      symbol_mask[b] = OUT_SYM_COUNT_W'(b) < i_out.count;
    end
  end

  assign window_strb  = {AXI_STRB_W'(0), symbol_mask} << lane;
  assign current_strb = window_strb[AXI_STRB_W-1:0];
  assign spill_strb   = window_strb[2*AXI_STRB_W-1:AXI_STRB_W];

  // Merge the lanes of the current beat
  always_comb begin
    for (int b = 0; b < BEAT_BYTES; b++) begin
      beat_data_new[b] = current_strb[b] ? rotated[b] : beat_data_r[b];
    end
    beat_strb_new = beat_strb_r | current_strb;
  end

  // Complete at most one beat, closing the burst at 16 beats or at the end of a page
  assign burst_start = pending ? burst_addr_r : {addr[AXI_ADDR_W-1:LANE_W], LANE_W'(0)};
  assign beat_complete = place && lane_end[LANE_W];
  assign beats_after = burst_beats_r + BURST_COUNT_W'(1);
  assign burst_close = beat_complete &&
      ((beats_after == BURST_COUNT_W'(BURST_BEATS)) || (addr[PAGE_W-1:LANE_W] == '1));

  assign flush_partial = flush && (beat_strb_r != '0);
  assign flush_beats = flush_partial ? beats_after : burst_beats_r;

  // Queue full beats and the partial beat at job end
  assign beat_push = beat_complete || flush_partial;
  assign beat_push_data = beat_complete ? {beat_data_new, beat_strb_new} : {beat_data_r, beat_strb_r};

  // Queue each closed burst and each outcome
  assign entry_push = burst_close || flush || take_outcome;

  always_comb begin
    if (take_outcome) begin
      entry_push_data = {
        1'b1, i_out.tag, addr_t'(0), BURST_LEN_W'(0), outcome_t'(i_out.payload[OUTCOME_W-1:0])
      };
    end else if (flush) begin
      entry_push_data = {
        1'b0, i_out.tag, burst_addr_r, BURST_LEN_W'(flush_beats - BURST_COUNT_W'(1)), outcome_t'(0)
      };
    end else begin
      entry_push_data = {
        1'b0, i_out.tag, burst_start, BURST_LEN_W'(beats_after - BURST_COUNT_W'(1)), outcome_t'(0)
      };
    end
  end

  // Start the next burst on the spilled lanes when this one closes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r      <= 1'b0;
      addr_r        <= '0;
      beat_strb_r   <= '0;
      burst_addr_r  <= '0;
      burst_beats_r <= '0;
    end else begin
      if (place) begin
        active_r     <= 1'b1;
        addr_r       <= addr_next;
        burst_addr_r <= burst_close ? next_beat_addr : burst_start;
        if (beat_complete) begin
          beat_strb_r   <= spill_strb;
          burst_beats_r <= burst_close ? '0 : beats_after;
        end else begin
          beat_strb_r <= beat_strb_new;
        end
      end
      if (flush) begin
        beat_strb_r   <= '0;
        burst_beats_r <= '0;
      end
      if (take_outcome) begin
        active_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (place) begin
      beat_data_r <= beat_complete ? rotated : beat_data_new;
    end
  end

  bth_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(BEAT_DEPTH)
  ) u_beat_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(beat_push),
      .o_push_ready(beat_push_ready),
      .i_push_data (beat_push_data),
      .o_pop_valid (o_beat_valid),
      .i_pop_ready (i_beat_pop),
      .o_pop_data  ({o_beat_data, o_beat_strb}),
      .o_count     (beat_count)
  );

  bth_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(ENTRY_DEPTH)
  ) u_entry_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(entry_push),
      .o_push_ready(entry_push_ready),
      .i_push_data (entry_push_data),
      .o_pop_valid (o_entry_valid),
      .i_pop_ready (i_entry_pop),
      .o_pop_data  (entry_head),
      .o_count     (entry_count)
  );

  assign {o_entry_is_outcome, o_entry_tag, o_entry_addr, o_entry_len, o_entry_outcome} = entry_head;

  assign o_busy = active_r || pending || (beat_count != '0) || (entry_count != '0);

`ifndef SYNTHESIS
  tag_t tag_r;

  // Remember the tag of the open job
  always_ff @(posedge i_clk) begin
    if (place) begin
      tag_r <= i_out.tag;
    end
  end

  initial begin
    assert ((BEAT_DEPTH >= BURST_BEATS || OUTCOME_ONLY) && BURST_BEATS <= AXI_BURST_MAX)
    else $fatal(1, "bth_dma_pack: beat buffer must hold a whole burst");
  end

  property p_one_tag_per_job;
    @(posedge i_clk) disable iff (!i_rst_n) (active_r && i_out_valid) |-> (i_out.tag == tag_r);
  endproperty
  a_one_tag_per_job :
  assert property (p_one_tag_per_job);

  property p_data_count;
    @(posedge i_clk) disable iff (!i_rst_n)
    data_beat |-> (i_out.count != '0) && (32'(i_out.count) <= OUT_SYMS);
  endproperty
  a_data_count :
  assert property (p_data_count);

  property p_outcome_count;
    @(posedge i_clk) disable iff (!i_rst_n) outcome_beat |-> (i_out.count == '0);
  endproperty
  a_outcome_count :
  assert property (p_outcome_count);

  property p_lanes_free;
    @(posedge i_clk) disable iff (!i_rst_n) place |-> ((beat_strb_r & current_strb) == '0);
  endproperty
  a_lanes_free :
  assert property (p_lanes_free);

  property p_spill_on_complete;
    @(posedge i_clk) disable iff (!i_rst_n) (place && !beat_complete) |-> (spill_strb == '0);
  endproperty
  a_spill_on_complete :
  assert property (p_spill_on_complete);

  if (OUTCOME_ONLY) begin : g_outcome_only
    property p_outcome_only;
      @(posedge i_clk) disable iff (!i_rst_n) i_out_valid |-> i_out.is_outcome;
    endproperty
    a_outcome_only :
    assert property (p_outcome_only);
  end

  property p_burst_bounded;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(burst_beats_r) < BURST_BEATS;
  endproperty
  a_burst_bounded :
  assert property (p_burst_bounded);
`endif

endmodule
