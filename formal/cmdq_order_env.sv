// Free environment for the bth_cmdq order proof

module cmdq_order_env
  import bth_pkg::*;
  import bth_cmdq_pkg::*;
#(
    parameter int unsigned QUEUE_COUNT = 2,
    parameter int unsigned RING_INDEX_W = 2,
    parameter int unsigned TAG_COUNT = 4,
    parameter int unsigned TAG_LIMIT = 3,
    parameter int unsigned WRITES_PER_QUEUE = 2
) (
    input logic                    clk,
    input logic [ QUEUE_COUNT-1:0] enable,
    input logic [ QUEUE_COUNT-1:0] post,
    input logic [ QUEUE_COUNT-1:0] queue_abort,
    input logic [ QUEUE_COUNT-1:0] cons_load,
    input logic [RING_INDEX_W-1:0] cons_load_index,
    input logic [NUM_PROFILES-1:0] profile_valid,
    input logic                    desc_rd_ready,
    input logic                    desc_rsp_valid_seq,
    input logic [             3:0] desc_op,
    input logic [             3:0] desc_fields,
    input logic [             1:0] desc_mask,
    input logic                    desc_addr_low,
    input logic                    desc_addr_high,
    input logic                    desc_rsp_err,
    input logic                    job_ready,
    input logic                    cpl_valid,
    input tag_t                    cpl_tag_seq,
    input logic                    stat_wr_ready,
    input logic                    stat_rsp_valid,
    input logic                    stat_rsp_err,
    input logic                    ctx_claim_ready,
    input logic                    ctx_claim_rsp_valid,
    input logic                    claim_ok,
    input logic [             1:0] claim_failure
);

  localparam int unsigned SIZE_LOG2 = RING_INDEX_W;
  localparam int unsigned READS_MAX = QUEUE_COUNT * PREFETCH_PER_QUEUE;
  localparam int unsigned READ_PTR_W = $clog2(READS_MAX);
  localparam int unsigned READ_COUNT_W = $clog2(READS_MAX + 1);
  localparam int unsigned BEAT_W = $clog2(DESC_BEATS);
  localparam int unsigned KEY_W = $bits(queue_t) + RING_INDEX_W;
  localparam int unsigned TAG_INDEX_W = (TAG_COUNT > 1) ? $clog2(TAG_COUNT) : 1;
  localparam int unsigned OPEN_W = 4;


  // Reset for the first cycle only
  logic init_r = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) begin
    init_r <= 1'b0;
  end

  assign rst_n = !init_r;

  // Payload bits that steer no control are tied off to keep the state space small
  localparam profile_t PROFILE = '{
      n: len_t'(255),
      ext: 1'b0,
      check: chk_t'(CHK_MAX),
      first_root: '0,
      punct: chk_mask_t'(1),
      policy: POLICY_SOFT_ON_FAIL,
      erase_thresh: '0,
      accept: '0
  };

  profile_t [NUM_PROFILES-1:0] profile;
  ring_idx_t cons_load_value;
  completion_t cpl;
  ctx_claim_rsp_t ctx_claim_rsp;
  result_e failure_result;

  assign profile = {NUM_PROFILES{PROFILE}};
  assign cons_load_value = ring_idx_t'(cons_load_index);
  assign cpl.tag = cpl_tag_seq;
  assign cpl.outcome = outcome_of(RES_OK, 8'd0);

  always_comb begin
    case (claim_failure)
      2'd0: failure_result = RES_CTX_NOT_FREE;
      2'd1: failure_result = RES_CTX_EXPIRED;
      default: failure_result = RES_MALFORMED;
    endcase
  end

  assign ctx_claim_rsp.ok = claim_ok;
  assign ctx_claim_rsp.result = claim_ok ? RES_OK : failure_result;
  assign ctx_claim_rsp.profile = PROFILE;
  assign ctx_claim_rsp.held = '0;

  queue_cfg_t [QUEUE_COUNT-1:0] queue_cfg;
  ring_idx_t [QUEUE_COUNT-1:0] prod_r;
  logic desc_rsp_valid;
  desc_rd_rsp_t desc_rsp;

  `include "cmdq_order_dut.svh"

  status_word0_t stat_word0;
  status_word1_t stat_word1;

  assign stat_word0 = status_word0_t'(stat_wr.record[63:0]);
  assign stat_word1 = status_word1_t'(stat_wr.record[127:64]);

  // Software posts at most size-1 descriptors and moves PROD only forward
  for (genvar q = 0; q < QUEUE_COUNT; q++) begin : g_queue
    logic [RING_INDEX_W-1:0] posted;

    assign posted = RING_INDEX_W'(prod_r[q]) - RING_INDEX_W'(queue_stat[q].cons);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        prod_r[q] <= '0;
      end else if (post[q] && (posted != '1)) begin
        prod_r[q] <= ring_idx_t'(RING_INDEX_W'(prod_r[q] + 1'b1));
      end
    end

    assign queue_cfg[q].enable = enable[q];
    assign queue_cfg[q].size_log2 = 4'(SIZE_LOG2);
    assign queue_cfg[q].desc_base = 32'h0001_0000 + 32'(q << 12);
    assign queue_cfg[q].status_base = 32'h0002_0000 + 32'(q << 12);
    assign queue_cfg[q].prod = prod_r[q];

    // CONS is written only while the queue is disabled
    always_comb begin
      if (rst_n) begin
        assume (!cons_load[q] || (queue_stat[q].state == QSTATE_DISABLED));
      end
    end
  end

  // Descriptor memory answers reads in request order, four beats each
  queue_t read_queue_r[READS_MAX];
  logic [RING_INDEX_W-1:0] read_index_r[READS_MAX];
  logic [READ_PTR_W-1:0] read_head_r;
  logic [READ_PTR_W-1:0] read_tail_r;
  logic [READ_COUNT_W-1:0] read_count_r;
  logic [BEAT_W-1:0] beat_r;
  logic read_accept;
  logic beat_last;

  assign read_accept = desc_rd_valid && desc_rd_ready;
  assign desc_rsp_valid = desc_rsp_valid_seq && (read_count_r != '0);
  assign beat_last = (32'(beat_r) == DESC_BEATS - 1);

  always_comb begin
    desc_rsp.queue_id = read_queue_r[read_head_r];
    desc_rsp.data = '0;
    if (32'(beat_r) == WORD_CONTROL) begin
      desc_rsp.data[3:0] = desc_op;
      desc_rsp.data[4] = desc_fields[0];
      desc_rsp.data[7] = desc_fields[1];
      desc_rsp.data[8] = desc_fields[2];
      desc_rsp.data[12] = desc_fields[3];
      desc_rsp.data[16+:KEY_W] = {read_queue_r[read_head_r], read_index_r[read_head_r]};
      desc_rsp.data[33:32] = desc_mask;
    end else begin
      desc_rsp.data[0]  = desc_addr_low;
      desc_rsp.data[63] = desc_addr_high;
    end
    desc_rsp.err  = desc_rsp_err;
    desc_rsp.last = beat_last;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_head_r <= '0;
      read_tail_r <= '0;
      read_count_r <= '0;
      beat_r <= '0;
    end else begin
      if (read_accept) begin
        read_queue_r[read_tail_r] <= desc_rd.queue_id;
        read_index_r[read_tail_r] <= RING_INDEX_W'(desc_rd.addr >> DESC_SHIFT)
            - RING_INDEX_W'(queue_cfg[desc_rd.queue_id].desc_base >> DESC_SHIFT);
        read_tail_r <= (32'(read_tail_r) == READS_MAX - 1) ? '0 : read_tail_r + 1'b1;
      end
      if (desc_rsp_valid) begin
        beat_r <= beat_r + 1'b1;
        if (beat_last) begin
          beat_r <= '0;
          read_head_r <= (32'(read_head_r) == READS_MAX - 1) ? '0 : read_head_r + 1'b1;
        end
      end
      read_count_r <= read_count_r + READ_COUNT_W'(read_accept)
          - READ_COUNT_W'(desc_rsp_valid && beat_last);
    end
  end

  // Completions only for issued tags, in any order
  logic [  TAG_COUNT-1:0] issued_r;
  logic [TAG_INDEX_W-1:0] cpl_tag;

  assign cpl_tag = cpl_tag_seq[TAG_INDEX_W-1:0];

  always_comb begin
    if (rst_n) begin
      assume (!cpl_valid || ((32'(cpl_tag_seq) < TAG_COUNT) && issued_r[cpl_tag]));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued_r <= '0;
    end else begin
      if (cpl_valid) begin
        issued_r[cpl_tag] <= 1'b0;
      end
      if (job_valid && job_ready) begin
        issued_r[job.tag[TAG_INDEX_W-1:0]] <= 1'b1;
      end
    end
  end

  // One status response per accepted write, one claim response per claim
  logic [OPEN_W-1:0] stat_open_r;
  logic [OPEN_W-1:0] claim_open_r;

  always_comb begin
    if (rst_n) begin
      assume (!stat_rsp_valid || (stat_open_r != '0));
      assume (!ctx_claim_rsp_valid || (claim_open_r != '0));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat_open_r  <= '0;
      claim_open_r <= '0;
    end else begin
      stat_open_r <= stat_open_r + OPEN_W'(stat_wr_valid && stat_wr_ready)
          - OPEN_W'(stat_rsp_valid);
      claim_open_r <= claim_open_r + OPEN_W'(ctx_claim_valid && ctx_claim_ready)
          - OPEN_W'(ctx_claim_rsp_valid);
    end
  end

  // Invariants that make the order properties inductive and carry each ring index from the
  // read to its record
  localparam int unsigned ORDER_DEPTH = TAG_LIMIT;
  localparam int unsigned LIST_DEPTH = TAG_LIMIT;
  localparam int unsigned WRITE_PTR_W = $clog2(QUEUE_COUNT * WRITES_PER_QUEUE);

  function automatic logic [KEY_W-1:0] key_of(queue_t queue_id, logic [RING_INDEX_W-1:0] index);
    return {queue_id, index};
  endfunction

  for (genvar q = 0; q < QUEUE_COUNT; q++) begin : g_invariant
    qstate_e state;
    logic [RING_INDEX_W-1:0] cons;
    logic [RING_INDEX_W-1:0] fetch_index;
    logic [RING_INDEX_W-1:0] fetch_next;
    logic [RING_INDEX_W-1:0] retire_now;
    logic [1:0] slot_count;
    logic [1:0] ready;
    logic head_slot;
    logic fill_slot;
    logic [BEAT_W-1:0] beat;
    logic [2:0] filled;
    logic [2:0] reads_open;
    logic [2:0] order_count;
    logic pending;
    logic stat_pending;
    logic [2:0] flight;
    logic writing;
    logic [2:0] awaiting;
    logic running;
    logic [RING_INDEX_W-1:0] head_index;
    logic [RING_INDEX_W-1:0] slot_index;
    logic [1:0] list_rd;
    logic [1:0] list_count;

    assign state = u_dut.u_status.state_r[q];
    assign cons = u_dut.u_status.cons_r[q];
    assign fetch_index = u_dut.u_fetch.g_queue[q].fetch_index_r;
    assign slot_count = u_dut.u_fetch.g_queue[q].count_r;
    assign ready = u_dut.u_fetch.g_queue[q].ready_r;
    assign head_slot = u_dut.u_fetch.g_queue[q].head_slot_r;
    assign fill_slot = u_dut.u_fetch.g_queue[q].fill_slot_r;
    assign beat = u_dut.u_fetch.g_queue[q].beat_r;
    assign filled = 3'(ready[0]) + 3'(ready[1]);
    assign order_count = 3'(u_dut.u_status.g_order[q].u_order.count_r);
    assign pending = u_dut.u_fetch.req_valid_r && (u_dut.u_fetch.req_r.queue_id == queue_t'(q));
    assign stat_pending = u_dut.u_status.stat_valid_r
        && (u_dut.u_status.stat_r.queue_id == queue_t'(q));
    assign flight = 3'(u_dut.u_status.flight_r[q]);
    assign writing = (flight != '0);
    assign awaiting = flight - 3'(stat_pending);
    assign running = (state == QSTATE_RUNNING) || (state == QSTATE_ABORTING);
    assign fetch_next = u_props.g_queue[q].start ? cons : u_props.fetch_next_r[q];
    assign retire_now = u_props.retire_next_r[q] + RING_INDEX_W'(u_props.g_queue[q].drain_here);
    assign list_rd = u_dut.u_status.g_order[q].u_order.rd_ptr_r;
    assign list_count = u_dut.u_status.g_order[q].u_order.count_r;

    // The order list and the records in flight start at CONS, or past the failed record and
    // the drained ones
    assign head_index = (state == QSTATE_ERROR)
        ? RING_INDEX_W'(cons + 1'b1 + RING_INDEX_W'(u_dut.u_status.drain_count_r[q])) : cons;
    assign slot_index = RING_INDEX_W'(fetch_next - RING_INDEX_W'(reads_open) - RING_INDEX_W'(filled));

    always_comb begin
      reads_open = '0;
      for (int i = 0; i < READS_MAX; i++) begin
        if ((32'(i) < 32'(read_count_r))
            && (read_queue_r[(32'(read_head_r) + i) % READS_MAX] == queue_t'(q))) begin
          reads_open = reads_open + 1'b1;
        end
      end
    end

    always @(posedge clk) begin
      if (rst_n && u_props.active_r) begin
        // Nothing is held by a disabled queue
        assert ((state != QSTATE_DISABLED)
            || ((slot_count == '0) && (order_count == '0) && !writing && !pending));

        // Slots are reserved, in flight, or filled
        assert (32'(slot_count) == 32'(pending) + 32'(reads_open) + 32'(filled));
        assert (slot_count <= 2'd2);
        assert ((filled != 3'd0) || (head_slot == fill_slot));
        assert ((filled != 3'd1) || (ready[head_slot] && !ready[fill_slot]));
        assert ((filled != 3'd2) || (head_slot == fill_slot));
        assert ((read_count_r != '0) && (read_queue_r[read_head_r] == queue_t'(q))
            ? (beat == beat_r) : (beat == '0));

        // The fetch pointer runs ahead of the shadow by the pending request
        assert (!((state == QSTATE_RUNNING) || pending)
            || (fetch_index == RING_INDEX_W'(fetch_next + RING_INDEX_W'(pending))));
        assert (!pending || (u_dut.u_fetch.req_r.addr
            == queue_cfg[q].desc_base + (addr_t'(fetch_next) << DESC_SHIFT)));

        // Every fetched descriptor is held until its status write or drain
        assert (32'(u_props.g_queue[q].open_now) + 32'(pending) + 32'(awaiting)
            == 32'(slot_count) + 32'(order_count));
        assert (order_count <= 3'(ORDER_DEPTH));

        // The shadow retire pointer follows CONS
        assert (!running || u_props.g_queue[q].start
            || (u_props.retire_next_r[q] == RING_INDEX_W'(cons + RING_INDEX_W'(awaiting))));
        assert ((state != QSTATE_ERROR)
            || (retire_now == RING_INDEX_W'(head_index + RING_INDEX_W'(awaiting))));

        // Status writes in progress belong to the oldest records of a running or failed queue
        assert (32'(flight) <= WRITES_PER_QUEUE);
        assert (flight <= order_count);
        assert (!writing || running || (state == QSTATE_ERROR));
        assert (!stat_pending || (writing
            && (u_dut.u_status.stat_r.addr == queue_cfg[q].status_base
            + (addr_t'(RING_INDEX_W'(head_index + RING_INDEX_W'(awaiting))) << STATUS_SHIFT))
            && (stat_word1.desc_index == 16'(RING_INDEX_W'(head_index + RING_INDEX_W'(awaiting))))));
      end
    end

    always @(posedge clk) begin
      if (rst_n && u_props.active_r) begin
        // Filled slots follow the order list, a partly read slot follows them
        assert ((state == QSTATE_DISABLED)
            || (slot_index == RING_INDEX_W'(head_index + RING_INDEX_W'(list_count))));
        assert ((filled == 3'd0) || (u_dut.u_fetch.g_queue[q].slot_r[head_slot].word0.user_tag
            [KEY_W-1:0] == key_of(
            queue_t'(q), slot_index
        )));
        assert ((filled != 3'd2) || (u_dut.u_fetch.g_queue[q].slot_r[!head_slot].word0.user_tag
            [KEY_W-1:0] == key_of(
            queue_t'(q), RING_INDEX_W'(slot_index + 1'b1)
        )));
        assert ((u_dut.u_fetch.g_queue[q].beat_r == '0)
            || (u_dut.u_fetch.g_queue[q].slot_r[fill_slot].word0.user_tag[KEY_W-1:0]
            == key_of(
            queue_t'(q), RING_INDEX_W'(slot_index + RING_INDEX_W'(filled))
        )));

        // Tags in the order list carry their ring index, unless the read failed
        for (int i = 0; i < LIST_DEPTH; i++) begin
          if (32'(i) < 32'(list_count)) begin
            automatic
            tag_t
            entry = u_dut.u_status.g_order[q].u_order.mem_r[(32'(list_rd)+i)%LIST_DEPTH];
            assert ((u_dut.u_tags.user_tag_r[entry[TAG_INDEX_W-1:0]][KEY_W-1:0] == key_of(
                queue_t'(q), RING_INDEX_W'(head_index + RING_INDEX_W'(i))
            )) || (u_dut.u_check.desc_r.read_err && (3'(u_dut.u_check.state_r) == 3'd1) &&
                   (u_dut.u_check.tag_r == entry)) ||
                (u_dut.u_tags.done_r[entry[TAG_INDEX_W-1:0]] &&
                 (u_dut.u_tags.outcome_r[entry[TAG_INDEX_W-1:0]].result == RES_DESC_READ_ERR) &&
                 !u_dut.u_tags.issued_r[entry[TAG_INDEX_W-1:0]]));
          end
        end

        // The status write in progress carries the index behind those awaiting a response
        if (u_dut.u_status.stat_valid_r && (u_dut.u_status.stat_r.queue_id == queue_t'(q))) begin
          assert ((u_dut.u_status.stat_r.record[7:0] == RES_DESC_READ_ERR)
              || (u_dut.u_status.stat_r.record[16+:KEY_W] == key_of(
              queue_t'(q), RING_INDEX_W'(head_index + RING_INDEX_W'(awaiting)))));
        end
      end
    end
  end

  // Responses owed match the status writes accepted
  localparam int unsigned OPEN_DEPTH = QUEUE_COUNT * WRITES_PER_QUEUE;
  localparam int unsigned OPEN_PTR_W = $clog2(OPEN_DEPTH);

  logic [3:0] awaiting_count;
  logic [OPEN_PTR_W-1:0] open_head;
  logic [3:0] open_count;
  logic [WRITE_PTR_W-1:0] write_head;

  assign awaiting_count = 4'(g_invariant[0].awaiting) + 4'(g_invariant[1].awaiting);
  assign open_head = u_dut.u_status.u_open.rd_ptr_r;
  assign open_count = 4'(u_dut.u_status.u_open.count_r);
  assign write_head = u_props.write_head_r;

  function automatic queue_t open_entry(int unsigned i);
    return u_dut.u_status.u_open.mem_r[OPEN_PTR_W'(32'(open_head)+i)];
  endfunction

  // Index each outstanding write should carry, from its rank within its queue
  function automatic logic [RING_INDEX_W-1:0] open_index(int unsigned i);
    queue_t queue_id;
    int unsigned rank;
    queue_id = open_entry(i);
    rank = 0;
    for (int j = 0; j < OPEN_DEPTH; j++) begin
      if ((32'(j) < i) && (open_entry(j) == queue_id)) begin
        rank++;
      end
    end
    return (queue_id == '0) ? RING_INDEX_W'(g_invariant[0].head_index + RING_INDEX_W'(rank))
        : RING_INDEX_W'(g_invariant[1].head_index + RING_INDEX_W'(rank));
  endfunction

  function automatic int unsigned open_on(queue_t queue_id);
    int unsigned count;
    count = 0;
    for (int i = 0; i < OPEN_DEPTH; i++) begin
      if ((32'(i) < 32'(open_count)) && (open_entry(i) == queue_id)) begin
        count++;
      end
    end
    return count;
  endfunction

  always @(posedge clk) begin
    if (rst_n && u_props.active_r) begin
      assert (open_count == awaiting_count);
      assert (32'(u_props.write_count_r) == 32'(open_count));
      assert (32'(stat_open_r) == 32'(open_count));
      assert (32'(u_dut.u_status.u_open.wr_ptr_r)
          == (32'(open_head) + 32'(open_count)) % OPEN_DEPTH);
      assert (u_props.write_tail_r == WRITE_PTR_W'(write_head + WRITE_PTR_W'(open_count)));
      assert (open_on(2'd0) == 32'(g_invariant[0].awaiting));
      assert (open_on(2'd1) == 32'(g_invariant[1].awaiting));
      for (int i = 0; i < OPEN_DEPTH; i++) begin
        if (32'(i) < 32'(open_count)) begin
          assert (u_props.write_queue_r[WRITE_PTR_W'(write_head+WRITE_PTR_W'(i))] == open_entry(i));
          assert (u_props.write_index_r[WRITE_PTR_W'(write_head+WRITE_PTR_W'(i))] == open_index(i));
          assert (open_entry(i) < queue_t'(QUEUE_COUNT));
        end
      end
      assert (read_tail_r == READ_PTR_W'(32'(read_head_r) + 32'(read_count_r)));
      assert (read_count_r <= READ_COUNT_W'(READS_MAX));
      assert ((read_count_r != '0) || (beat_r == '0));
      for (int i = 0; i < READS_MAX; i++) begin
        if (32'(i) < 32'(read_count_r)) begin
          assert (read_queue_r[(32'(read_head_r)+i)%READS_MAX] < queue_t'(QUEUE_COUNT));
        end
      end
    end
  end

  // Invariants that make the tag properties inductive
  localparam int unsigned FIFO_DEPTH = TAG_LIMIT;

  logic [TAG_COUNT-1:0] tag_used;
  logic [TAG_COUNT-1:0] tag_issued;
  logic [TAG_COUNT-1:0] tag_done;
  logic stage_busy;
  logic [QUEUE_COUNT-1:0] aside_valid;
  tag_t stage_tag;
  queue_t stage_queue;

  assign tag_used = u_dut.u_tags.used_r;
  assign tag_issued = u_dut.u_tags.issued_r;
  assign tag_done = u_dut.u_tags.done_r;
  assign stage_busy = (3'(u_dut.u_check.state_r) != 3'd0);
  assign aside_valid = u_dut.u_check.retry_valid_r;
  assign stage_tag = u_dut.u_check.tag_r;
  assign stage_queue = u_dut.u_check.queue_r;

  // Tags held per queue, counted from the tag table and from the order lists
  function automatic int unsigned used_on(queue_t queue_id);
    int unsigned count;
    count = 0;
    for (int t = 0; t < TAG_COUNT; t++) begin
      if (tag_used[t] && (u_dut.u_tags.queue_r[t] == queue_id)) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic int unsigned issued_on(queue_t queue_id);
    int unsigned count;
    count = 0;
    for (int t = 0; t < TAG_COUNT; t++) begin
      if (tag_used[t] && tag_issued[t] && (u_dut.u_tags.queue_r[t] == queue_id)) begin
        count++;
      end
    end
    return count;
  endfunction

  // Tags of the claims set aside
  logic [TAG_COUNT-1:0] tag_aside;

  always_comb begin
    tag_aside = '0;
    for (int q = 0; q < QUEUE_COUNT; q++) begin
      if (aside_valid[q]) begin
        tag_aside[u_dut.u_check.retry_job_r[q].tag[TAG_INDEX_W-1:0]] = 1'b1;
      end
    end
  end

  logic [QUEUE_COUNT*FIFO_DEPTH-1:0] entry_valid;
  tag_t entry_tag[QUEUE_COUNT*FIFO_DEPTH];

  for (genvar q = 0; q < QUEUE_COUNT; q++) begin : g_tag_invariant
    logic [1:0] rd_ptr;
    logic [1:0] wr_ptr;
    logic [1:0] count;
    logic freeing_here;

    assign rd_ptr = u_dut.u_status.g_order[q].u_order.rd_ptr_r;
    assign wr_ptr = u_dut.u_status.g_order[q].u_order.wr_ptr_r;
    assign count  = u_dut.u_status.g_order[q].u_order.count_r;
    for (genvar i = 0; i < FIFO_DEPTH; i++) begin : g_entry
      assign entry_valid[q*FIFO_DEPTH+i] = (i < int'(count));
      assign entry_tag[q*FIFO_DEPTH+i] =
          u_dut.u_status.g_order[q].u_order.mem_r[(32'(rd_ptr) + i) % FIFO_DEPTH];
    end

    assign freeing_here = tag_free_valid && u_props.issued_r[tag_free[TAG_INDEX_W-1:0]]
        && (u_props.issued_queue_r[tag_free[TAG_INDEX_W-1:0]] == queue_t'(q));

    always @(posedge clk) begin
      if (rst_n && u_props.active_r) begin
        // Each order list holds the used tags of its queue, oldest first
        assert (32'(count) <= FIFO_DEPTH);
        assert (32'(rd_ptr) < FIFO_DEPTH && 32'(wr_ptr) < FIFO_DEPTH);
        assert (32'(wr_ptr) == (32'(rd_ptr) + 32'(count)) % FIFO_DEPTH);
        for (int i = 0; i < FIFO_DEPTH; i++) begin
          if (32'(i) < 32'(count)) begin
            assert (32'(u_dut.u_status.g_order[q].u_order.mem_r[(32'(rd_ptr) + i) % FIFO_DEPTH])
                < TAG_COUNT);
            assert (tag_used[u_dut.u_status.g_order[q].u_order.mem_r[(32'(rd_ptr) + i) % FIFO_DEPTH]
                [TAG_INDEX_W-1:0]]);
            assert (u_dut.u_tags.queue_r[u_dut.u_status.g_order[q].u_order.mem_r[(32'(rd_ptr) + i)
                % FIFO_DEPTH][TAG_INDEX_W-1:0]] == queue_t'(q));
          end
        end
        assert (used_on(queue_t'(q)) == 32'(count));

        // Status writes in progress are for finished records at the head
        for (int i = 0; i < FIFO_DEPTH; i++) begin
          if (32'(i) < 32'(u_dut.u_status.flight_r[q])) begin
            assert (tag_done[u_dut.u_status.g_order[q].u_order.mem_r[(32'(rd_ptr) + i)
                % FIFO_DEPTH][TAG_INDEX_W-1:0]]);
          end
        end

        // The unsent list is the order list without the records in flight
        assert (32'(u_dut.u_status.flight_r[q]) <= WRITES_PER_QUEUE);
        assert (32'(u_dut.u_status.g_order[q].u_send.count_r)
            == 32'(count) - 32'(u_dut.u_status.flight_r[q]));
        assert (u_dut.u_status.g_order[q].u_send.wr_ptr_r == wr_ptr);
        assert (32'(u_dut.u_status.g_order[q].u_send.rd_ptr_r)
            == (32'(rd_ptr) + 32'(u_dut.u_status.flight_r[q])) % FIFO_DEPTH);
        for (int i = 0; i < FIFO_DEPTH; i++) begin
          if (32'(i) < 32'(count)) begin
            assert (u_dut.u_status.g_order[q].u_send.mem_r[(32'(rd_ptr) + i) % FIFO_DEPTH]
                == u_dut.u_status.g_order[q].u_order.mem_r[(32'(rd_ptr) + i) % FIFO_DEPTH]);
          end
        end

        // The shadow count of issued tags matches the table
        assert (32'(u_props.issued_count_r[q]) == issued_on(queue_t'(q)) + 32'(freeing_here));
        assert (!freeing_here || (issued_on(queue_t'(q)) < TAG_LIMIT));
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && u_props.active_r) begin
      // Order list entries name distinct tags
      for (int a = 0; a < QUEUE_COUNT * FIFO_DEPTH; a++) begin
        for (int b = a + 1; b < QUEUE_COUNT * FIFO_DEPTH; b++) begin
          if (entry_valid[a] && entry_valid[b]) begin
            assert (entry_tag[a] != entry_tag[b]);
          end
        end
      end

      // Issued tags in the shadow are live in the table or being freed
      for (int t = 0; t < TAG_COUNT; t++) begin
        assert (!u_props.issued_r[t] || (tag_free_valid && (32'(tag_free) == t))
            || (tag_used[t] && tag_issued[t]
            && (u_props.issued_queue_r[t] == u_dut.u_tags.queue_r[t])));
        assert (!(tag_used[t] && tag_issued[t]) || (u_props.issued_r[t]
            && (u_props.issued_queue_r[t] == u_dut.u_tags.queue_r[t])));
        assert (!tag_used[t] || (u_dut.u_tags.queue_r[t] < queue_t'(QUEUE_COUNT)));
        assert (!(tag_used[t] && !tag_issued[t]) || tag_done[t] || tag_aside[t]
            || (stage_busy && (32'(stage_tag) == t)));
      end
      // Completions are owed exactly for issued, unfinished tags
      assert (issued_r == (tag_used & tag_issued & ~tag_done));
      assert (3'(u_dut.u_check.state_r) <= 3'd4);

      assert (!tag_free_valid || ((32'(tag_free) < TAG_COUNT)
          && !tag_used[tag_free[TAG_INDEX_W-1:0]]));

      // The staged descriptor owns a used, unissued tag of its queue
      assert (!stage_busy || ((32'(stage_tag) < TAG_COUNT) && tag_used[stage_tag[TAG_INDEX_W-1:0]]
          && !tag_issued[stage_tag[TAG_INDEX_W-1:0]] && !tag_done[stage_tag[TAG_INDEX_W-1:0]]
          && (u_dut.u_tags.queue_r[stage_tag[TAG_INDEX_W-1:0]] == stage_queue)));
      // A claim set aside owns a used, unissued tag of its queue, apart from the stage
      for (int q = 0; q < QUEUE_COUNT; q++) begin
        if (aside_valid[q]) begin
          automatic tag_t aside_tag = u_dut.u_check.retry_job_r[q].tag;
          assert ((32'(aside_tag) < TAG_COUNT) && tag_used[aside_tag[TAG_INDEX_W-1:0]]
              && !tag_issued[aside_tag[TAG_INDEX_W-1:0]] && !tag_done[aside_tag[TAG_INDEX_W-1:0]]
              && (u_dut.u_tags.queue_r[aside_tag[TAG_INDEX_W-1:0]] == queue_t'(q))
              && (u_dut.u_check.retry_job_r[q].queue_id == queue_t'(q)));
          assert (!stage_busy || (stage_queue != queue_t'(q)));
        end
      end
      // A claim once offered is the stage's own and is still being offered
      assert (u_dut.u_check.claim_offered_r == u_props.claim_wait_r);
      assert (!u_dut.u_check.claim_offered_r || (3'(u_dut.u_check.state_r) == 3'd2));
      // Stage states past STAGE_CHECK (claim, wait, issue) carry the built job
      assert (!(3'(u_dut.u_check.state_r) > 3'd1)
          || ((u_dut.u_check.job_r.tag == stage_tag)
          && (u_dut.u_check.job_r.queue_id == stage_queue)));
    end
  end

  // Reads in flight carry the index of their place in the ring
  always @(posedge clk) begin
    if (rst_n && u_props.active_r) begin
      for (int i = 0; i < READS_MAX; i++) begin
        if (32'(i) < 32'(read_count_r)) begin
          automatic int unsigned later = 0;
          automatic queue_t queue_id = read_queue_r[(32'(read_head_r)+i)%READS_MAX];
          for (int j = i + 1; j < READS_MAX; j++) begin
            if ((32'(j) < 32'(read_count_r))
                && (read_queue_r[(32'(read_head_r) + j) % READS_MAX] == queue_id)) begin
              later++;
            end
          end
          assert (read_index_r[(32'(read_head_r) + i) % READS_MAX] == RING_INDEX_W'(
              (queue_id == 2'd0 ? g_invariant[0].fetch_next
              : g_invariant[1].fetch_next) - RING_INDEX_W'(later) - 1'b1));
        end
      end
    end
  end

  // Interface rules the proof also checks
  always @(posedge clk) begin
    if (rst_n) begin
      assert (desc_rsp_ready);
      assert (cpl_ready);
    end
  end

  // Reachable situations
  logic stat_accept;
  logic [RING_INDEX_W-1:0] last_index_r[QUEUE_COUNT];
  logic [QUEUE_COUNT-1:0] wrapped_r;
  logic [QUEUE_COUNT-1:0] abort_write_r;
  logic [QUEUE_COUNT-1:0] error_seen_r;

  assign stat_accept = stat_wr_valid && stat_wr_ready;

  for (genvar q = 0; q < QUEUE_COUNT; q++) begin : g_cover
    logic accept_here;

    assign accept_here = stat_accept && (stat_wr.queue_id == queue_t'(q));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        last_index_r[q] <= '0;
        wrapped_r[q] <= 1'b0;
        abort_write_r[q] <= 1'b0;
        error_seen_r[q] <= 1'b0;
      end else begin
        if (accept_here) begin
          last_index_r[q] <= RING_INDEX_W'(stat_word1.desc_index);
          if ((last_index_r[q] == '1) && (stat_word1.desc_index == '0)) begin
            wrapped_r[q] <= 1'b1;
          end
        end
        if (evt_abort_done[q]) begin
          abort_write_r[q] <= 1'b0;
        end else if (accept_here && (queue_stat[q].state == QSTATE_ABORTING)) begin
          abort_write_r[q] <= 1'b1;
        end
        if (queue_stat[q].state == QSTATE_ERROR) begin
          error_seen_r[q] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // Ring wrap, index 3 then index 0 on one queue
      cover (wrapped_r[1]);
      // Records written on both queues at once
      cover (stat_open_r == 4'd2);
      // Queue 0 at its tag limit
      cover (u_props.issued_count_r[0] == 3'(TAG_LIMIT));
      // Drain after a status write error, then a restart
      cover (queue_stat[0].state == QSTATE_ERROR && queue_stat[0].drain_count == 16'd2);
      cover ((queue_stat[0].state == QSTATE_RUNNING) && error_seen_r[0]);
      // Abort with records written while aborting
      cover (evt_abort_done[1] && abort_write_r[1]);
      // Two records of one queue awaiting their responses, and one answered after a failure
      cover (stat_open_r == 4'd2 && u_dut.u_status.flight_r[0] == 2'd2);
      cover (u_props.check_late_r);
      // Records made by the unit itself
      cover (stat_accept && (stat_word0.result == RES_DESC_READ_ERR));
      cover (stat_accept && (stat_word0.result == RES_MALFORMED)
          && (stat_word0.detail == MAL_RESUME_MASK));
      // A queue 0 job issued while a claim of queue 1 is set aside
      cover (aside_valid[1] && job_valid && job_ready && (job.queue_id == 2'd0));
    end
  end

endmodule
