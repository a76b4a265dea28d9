// Word store

module bth_ctx_store
  import bth_pkg::*;
#(
    parameter int unsigned NUM_READERS          = WS_READERS,
    parameter int unsigned NUM_PRIORITY_READERS = 0,
    parameter int unsigned NUM_FREES            = 2,
    parameter int unsigned NUM_CONTEXTS         = NUM_CTX
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_alloc_valid,
    output logic                           o_alloc_ready,
    output ws_slot_t                       o_alloc_slot,
    input  logic         [  NUM_FREES-1:0] i_free_valid,
    input  ws_slot_t     [  NUM_FREES-1:0] i_free_slot,
    input  logic                           i_wr_valid,
    output logic                           o_wr_ready,
    input  ws_wr_t                         i_wr,
    input  logic         [NUM_READERS-1:0] i_rd_valid,
    output logic         [NUM_READERS-1:0] o_rd_ready,
    input  ws_rd_req_t   [NUM_READERS-1:0] i_rd,
    output logic         [NUM_READERS-1:0] o_rd_rsp_valid,
    output ws_row_data_t                   o_rd_rsp_data
);

  localparam int unsigned SLOTS = STREAM_SLOTS + NUM_CONTEXTS;
  localparam int unsigned DEPTH = SLOTS * WS_ROWS_PER_SLOT;
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned ROW_W = $bits(ws_row_data_t);
  localparam int unsigned LANE_W = $clog2(WS_ROW_SYMS);

  typedef logic [LANE_W-1:0] lane_t;
  typedef logic [ADDR_W-1:0] ram_addr_t;

  // Stream slot allocation
  logic [STREAM_SLOTS-1:0] slot_busy_r;
  logic [STREAM_SLOTS-1:0] slot_busy_nxt;
  logic alloc_fire;
  logic [NUM_FREES-1:0] free_hit;

  // Row assembly
  logic wr_fire;
  lane_t wr_lane;
  logic row_done;
  ws_row_data_t row_r;
  ws_row_data_t row_out;
  ws_row_data_t row_mask;
  logic [WS_ROW_SYMS-1:0] row_lanes_r;
  logic row_partial_r;
  ws_slot_t row_slot_r;
  ws_row_t row_index_r;
  lane_t row_lane_r;
  logic row_open_r;
  logic row_write_r;

  // Read arbitration
  typedef logic [NUM_READERS-1:0] reader_mask_t;

  // Readers below an index
  function automatic reader_mask_t readers_below(int unsigned index);
    reader_mask_t mask;
    for (int reader = 0; reader < NUM_READERS; reader++) begin
      mask[reader] = 32'(reader) < index;
    end
    return mask;
  endfunction

  localparam reader_mask_t PRIORITY_MASK = readers_below(NUM_PRIORITY_READERS);

  logic [NUM_READERS-1:0] rd_eligible;
  logic [NUM_READERS-1:0] rd_priority;
  logic [NUM_READERS-1:0] rd_shared;
  logic [NUM_READERS-1:0] rd_masked;
  logic [NUM_READERS-1:0] rd_grant;
  logic [NUM_READERS-1:0] rr_mask_r;
  logic [NUM_READERS-1:0] rr_mask_nxt;
  logic [NUM_READERS-1:0] rd_pending_r;
  logic [NUM_READERS-1:0] rsp_valid_r;
  ws_row_data_t rsp_data_r;
  ram_addr_t rd_addr;

  // Single-port RAM
  logic ram_enable;
  ram_addr_t ram_addr;
  logic [ROW_W-1:0] ram_rdata;

  // Grant the lowest free stream slot
  always_comb begin
    o_alloc_slot = '0;
    for (int s = STREAM_SLOTS - 1; s >= 0; s--) begin
      if (!slot_busy_r[s]) begin
        o_alloc_slot = ws_slot_t'(s);
      end
    end
  end

  assign o_alloc_ready = i_rst_n && !(&slot_busy_r);
  assign alloc_fire = i_alloc_valid && o_alloc_ready;

  // Take frees from every port in the same cycle
  always_comb begin
    for (int f = 0; f < NUM_FREES; f++) begin
      free_hit[f] = i_free_valid[f] && (32'(i_free_slot[f]) < STREAM_SLOTS);
    end
  end

  always_comb begin
    slot_busy_nxt = slot_busy_r;
    for (int s = 0; s < STREAM_SLOTS; s++) begin
      for (int f = 0; f < NUM_FREES; f++) begin
        if (free_hit[f] && (i_free_slot[f] == ws_slot_t'(s))) begin
          slot_busy_nxt[s] = 1'b0;
        end
      end
      if (alloc_fire && (o_alloc_slot == ws_slot_t'(s))) begin
        slot_busy_nxt[s] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_busy_r <= '0;
    end else begin
      slot_busy_r <= slot_busy_nxt;
    end
  end

  // Collect symbols into the row buffer
  assign o_wr_ready = i_rst_n;
  assign wr_fire = i_wr_valid && o_wr_ready;
  assign wr_lane = i_wr.pos[LANE_W-1:0];
  assign row_done = wr_fire && i_wr.row_last;

  always_ff @(posedge i_clk) begin
    if (wr_fire) begin
      row_r.sym[wr_lane] <= i_wr.sym;
      row_r.rel[wr_lane] <= i_wr.rel;
      row_slot_r <= i_wr.slot;
      row_index_r <= ws_row_t'(i_wr.pos >> LANE_W);
      row_lane_r <= wr_lane;
      row_partial_r <= i_wr.partial;
    end
  end

  // Mark the lanes of a partial row as they arrive
  always_ff @(posedge i_clk) begin
    if (wr_fire) begin
      for (int lane = 0; lane < WS_ROW_SYMS; lane++) begin
        if (wr_lane == lane_t'(lane)) begin
          row_lanes_r[lane] <= 1'b1;
        end else if (!row_open_r) begin
          row_lanes_r[lane] <= 1'b0;
        end
      end
    end
  end

  // Write a finished row in the next cycle, ahead of any read. The next row's first symbol
  // lands in the buffer at the same edge that the RAM takes this row, so one buffer is enough.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_open_r  <= 1'b0;
      row_write_r <= 1'b0;
    end else begin
      row_write_r <= row_done;
      if (wr_fire) begin
        row_open_r <= !row_done;
      end
    end
  end

  // Zero the lanes past the end of a short last row, and keep the unwritten lanes of a
  // partial row
  always_comb begin
    row_out = row_r;
    for (int lane = 0; lane < WS_ROW_SYMS; lane++) begin
      if (lane_t'(lane) > row_lane_r) begin
        row_out.sym[lane] = '0;
        row_out.rel[lane] = '0;
      end
      row_mask.sym[lane] = (row_partial_r && !row_lanes_r[lane]) ? '0 : '1;
      row_mask.rel[lane] = (row_partial_r && !row_lanes_r[lane]) ? '0 : '1;
    end
  end

  // Hold reads of a slot whose row is still being collected, so that no read overtakes an
  // accepted write of its slot
  always_comb begin
    for (int r = 0; r < NUM_READERS; r++) begin
      rd_eligible[r] = i_rd_valid[r] && i_rst_n && !row_write_r &&
          !(row_open_r && (i_rd[r].slot == row_slot_r));
    end
  end

  // Serve the priority readers first, lowest index first, then the others round robin
  assign rd_priority = rd_eligible & PRIORITY_MASK;
  assign rd_shared   = rd_eligible & ~PRIORITY_MASK;
  assign rd_masked   = rd_shared & rr_mask_r;

  always_comb begin
    rd_grant = '0;
    for (int r = NUM_READERS - 1; r >= 0; r--) begin
      if ((rd_priority != '0) ? rd_priority[r] :
          ((rd_masked != '0) ? rd_masked[r] : rd_shared[r])) begin
        rd_grant = '0;
        rd_grant[r] = 1'b1;
      end
    end
  end

  // Give the readers above the granted one priority next
  always_comb begin
    logic granted;
    granted = 1'b0;
    for (int r = 0; r < NUM_READERS; r++) begin
      rr_mask_nxt[r] = granted;
      granted = granted || rd_grant[r];
    end
  end

  // Move the round robin only on a grant to a shared reader
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rr_mask_r <= '0;
    end else if ((rd_grant & ~PRIORITY_MASK) != '0) begin
      rr_mask_r <= rr_mask_nxt;
    end
  end

  assign o_rd_ready = rd_grant;

  always_comb begin
    rd_addr = '0;
    for (int r = 0; r < NUM_READERS; r++) begin
      if (rd_grant[r]) begin
        rd_addr = ram_addr_t'({i_rd[r].slot, i_rd[r].row});
      end
    end
  end

  // Share the port between row writes and reads
  assign ram_enable = i_rst_n && (row_write_r || (rd_grant != '0));
  assign ram_addr   = row_write_r ? ram_addr_t'({row_slot_r, row_index_r}) : rd_addr;

  bth_ram_sp_masked #(
      .DEPTH(DEPTH),
      .WIDTH(ROW_W)
  ) u_ram (
      .i_clk   (i_clk),
      .i_enable(ram_enable),
      .i_write (row_write_r),
      .i_addr  (ram_addr),
      .i_wdata (row_out),
      .i_wmask (row_mask),
      .o_rdata (ram_rdata)
  );

  // Register the read data one cycle after the RAM
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_pending_r <= '0;
      rsp_valid_r  <= '0;
    end else begin
      rd_pending_r <= rd_grant;
      rsp_valid_r  <= rd_pending_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_pending_r != '0) begin
      rsp_data_r <= ram_rdata;
    end
  end

  assign o_rd_rsp_valid = rsp_valid_r;
  assign o_rd_rsp_data  = rsp_data_r;

`ifndef SYNTHESIS
  localparam int unsigned SLOT_CODES = 1 << WS_SLOT_W;

  logic [SLOT_CODES-1:0] slot_busy_any;

  assign slot_busy_any = SLOT_CODES'(slot_busy_r);

  // Context slots are always usable, stream slots once allocated
  function automatic logic slot_in_use(ws_slot_t slot);
    return (32'(slot) >= STREAM_SLOTS) ? (32'(slot) < SLOTS) : slot_busy_any[slot];
  endfunction

  property p_alloc_once;
    @(posedge i_clk) disable iff (!i_rst_n) alloc_fire |-> !slot_busy_any[o_alloc_slot];
  endproperty
  a_alloc_once :
  assert property (p_alloc_once);

  // A context slot free is taken and ignored
  for (genvar f = 0; f < NUM_FREES; f++) begin : g_free_sva
    property p_free_allocated;
      @(posedge i_clk) disable iff (!i_rst_n)
      i_free_valid[f] |-> (free_hit[f] ? slot_busy_any[i_free_slot[f]] : slot_in_use(
          i_free_slot[f]
      ));
    endproperty
    a_free_allocated :
    assert property (p_free_allocated);

    for (genvar other = f + 1; other < NUM_FREES; other++) begin : g_pair
      property p_free_distinct;
        @(posedge i_clk) disable iff (!i_rst_n)
        (i_free_valid[f] && i_free_valid[other]) |-> (i_free_slot[f] != i_free_slot[other]);
      endproperty
      a_free_distinct :
      assert property (p_free_distinct);
    end
  end

  property p_write_slot;
    @(posedge i_clk) disable iff (!i_rst_n) wr_fire |-> slot_in_use(
        i_wr.slot
    );
  endproperty
  a_write_slot :
  assert property (p_write_slot);

  // A full row is written lane by lane, a partial row in increasing lanes of one row
  property p_write_in_order;
    @(posedge i_clk) disable iff (!i_rst_n)
    (wr_fire && row_open_r && !i_wr.partial) |->
        ((i_wr.slot == row_slot_r) && (i_wr.pos == {row_index_r, row_lane_r + lane_t'(1)}));
  endproperty
  a_write_in_order :
  assert property (p_write_in_order);

  property p_partial_in_order;
    @(posedge i_clk) disable iff (!i_rst_n)
    (wr_fire && row_open_r && i_wr.partial) |-> (row_partial_r && (i_wr.slot == row_slot_r) &&
        (ws_row_t'(i_wr.pos >> LANE_W) == row_index_r) && (wr_lane > row_lane_r));
  endproperty
  a_partial_in_order :
  assert property (p_partial_in_order);

  property p_write_row_start;
    @(posedge i_clk) disable iff (!i_rst_n)
    (wr_fire && !row_open_r && !i_wr.partial) |-> (wr_lane == '0);
  endproperty
  a_write_row_start :
  assert property (p_write_row_start);

  // A full row ends at its last lane or at the end of the word
  property p_full_row_end;
    @(posedge i_clk) disable iff (!i_rst_n)
    (wr_fire && !i_wr.partial) |-> (i_wr.row_last == (i_wr.last || (wr_lane == lane_t'(
        WS_ROW_SYMS - 1
    ))));
  endproperty
  a_full_row_end :
  assert property (p_full_row_end);

  // A partial row is written only to a context slot
  property p_partial_context;
    @(posedge i_clk) disable iff (!i_rst_n)
    (wr_fire && i_wr.partial) |-> (32'(i_wr.slot) >= STREAM_SLOTS);
  endproperty
  a_partial_context :
  assert property (p_partial_context);

  for (genvar r = 0; r < NUM_READERS; r++) begin : g_reader_sva
    property p_read_stable;
      @(posedge i_clk) disable iff (!i_rst_n)
      (i_rd_valid[r] && !o_rd_ready[r]) |=> (i_rd_valid[r] && $stable(
          i_rd[r]
      ));
    endproperty
    a_read_stable :
    assert property (p_read_stable);

    property p_read_slot;
      @(posedge i_clk) disable iff (!i_rst_n) i_rd_valid[r] |-> slot_in_use(
          i_rd[r].slot
      );
    endproperty
    a_read_slot :
    assert property (p_read_slot);

    property p_read_after_write;
      @(posedge i_clk) disable iff (!i_rst_n)
      o_rd_ready[r] |-> (!row_write_r && !(row_open_r && (i_rd[r].slot == row_slot_r)));
    endproperty
    a_read_after_write :
    assert property (p_read_after_write);

    property p_read_latency;
      @(posedge i_clk) disable iff (!i_rst_n) o_rd_ready[r] |-> ##2 o_rd_rsp_valid[r];
    endproperty
    a_read_latency :
    assert property (p_read_latency);
  end

  // A priority reader never waits for a shared one, nor for a priority reader of higher index
  for (genvar r = 0; r < NUM_PRIORITY_READERS; r++) begin : g_priority_sva
    property p_priority_first;
      @(posedge i_clk) disable iff (!i_rst_n)
      rd_eligible[r] |-> (rd_grant[r] || ((rd_grant & readers_below(
          r
      )) != '0));
    endproperty
    a_priority_first :
    assert property (p_priority_first);
  end

  property p_one_grant;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        rd_grant
    );
  endproperty
  a_one_grant :
  assert property (p_one_grant);

  property p_row_write_follows_row;
    @(posedge i_clk) disable iff (!i_rst_n) row_write_r |-> $past(
        row_done
    );
  endproperty
  a_row_write_follows_row :
  assert property (p_row_write_follows_row);

  property p_no_ready_in_reset;
    @(posedge i_clk) !i_rst_n |-> (!o_alloc_ready && !o_wr_ready && (o_rd_ready == '0));
  endproperty
  a_no_ready_in_reset :
  assert property (p_no_ready_in_reset);
`endif

  // Stop the build when the priority readers do not fit
  if (NUM_PRIORITY_READERS > NUM_READERS) begin : g_readers_check
    $error("bth_ctx_store needs NUM_PRIORITY_READERS at most NUM_READERS");
  end

endmodule
