// Soft queue delivery proof harness

module soft_queue_props
  import bth_pkg::*;
#(
    parameter int unsigned ENGINES = 2
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic                      i_payload_write,
    input soft_req_t                 i_payload,
    input logic                      i_word_valid,
    input ws_slot_t                  i_word_slot,
    input logic                      i_res_valid,
    input soft_req_t                 i_res,
    input logic        [ENGINES-1:0] i_sort_ready,
    input logic        [ENGINES-1:0] i_resume_ready,
    input pass_count_t [ENGINES-1:0] i_passes
);

  localparam int unsigned DEPTH = WS_SLOTS;

  typedef logic [DEPTH-1:0] entry_mask_t;

  logic payload_free;
  logic word_ready;
  logic res_ready;
  logic [ENGINES-1:0] sort_valid;
  logic [ENGINES-1:0] resume_valid;
  soft_req_t [ENGINES-1:0] out;
  logic busy;

  bth_sort_queue #(
      .ENGINES(ENGINES)
  ) u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_payload_write(i_payload_write),
      .o_payload_free (payload_free),
      .i_payload      (i_payload),
      .i_word_valid   (i_word_valid),
      .o_word_ready   (word_ready),
      .i_word_slot    (i_word_slot),
      .i_res_valid    (i_res_valid),
      .o_res_ready    (res_ready),
      .i_res          (i_res),
      .o_sort_valid   (sort_valid),
      .i_sort_ready   (i_sort_ready),
      .o_resume_valid (resume_valid),
      .i_resume_ready (i_resume_ready),
      .o_out          (out),
      .i_passes       (i_passes),
      .o_busy         (busy)
  );

  function automatic logic pinned_to(ws_slot_t slot, int unsigned engine);
    return slot_pinned(slot) && ((32'(slot) - STREAM_SLOTS) % ENGINES == engine);
  endfunction

  // Start in reset
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  // Track the words pushed and not yet taken
  logic [ENGINES-1:0] taken;
  entry_mask_t push_mask;
  entry_mask_t taken_mask;
  entry_mask_t pending_r;

  always_comb begin
    push_mask  = '0;
    taken_mask = '0;
    if (i_word_valid && word_ready) begin
      push_mask[i_word_slot] = 1'b1;
    end
    if (i_res_valid && res_ready) begin
      push_mask[i_res.slot] = 1'b1;
    end
    for (int e = 0; e < int'(ENGINES); e++) begin
      taken[e] = (sort_valid[e] && i_sort_ready[e]) || (resume_valid[e] && i_resume_ready[e]);
      if (taken[e]) begin
        taken_mask[out[e].slot] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
    end else begin
      pending_r <= (pending_r & ~taken_mask) | push_mask;
    end
  end

  // Push only into a slot without a word, a RESUME only into a context slot, and write a payload
  // only into an idle slot while no RESUME arrives
  always_comb begin
    if (started_r && i_rst_n) begin
      assume (32'(i_word_slot) < DEPTH);
      assume (32'(i_payload.slot) < DEPTH);
      assume (32'(i_res.slot) < DEPTH);
      if (i_word_valid) begin
        assume (!pending_r[i_word_slot]);
      end
      if (i_res_valid) begin
        assume (!pending_r[i_res.slot] && slot_pinned(i_res.slot) && (i_res.hdr.op == OP_RESUME));
      end
      if (i_word_valid && i_res_valid) begin
        assume (i_word_slot != i_res.slot);
      end
      if (i_payload_write) begin
        assume (!i_res_valid && !pending_r[i_payload.slot] && (i_payload.hdr.op == OP_DECODE));
        assume (!(i_word_valid && (i_word_slot == i_payload.slot)));
      end
      for (int e = 0; e < int'(ENGINES); e++) begin
        assume (i_passes[e] <= pass_count_t'(WS_SLOTS));
      end
    end
  end

  // An engine takes only a word pushed and not yet taken, a pinned word only on its own engine,
  // and no two engines take one word
  always_comb begin
    if (started_r && i_rst_n) begin
      for (int e = 0; e < int'(ENGINES); e++) begin
        if (taken[e]) begin
          assert (pending_r[out[e].slot]);
          assert (!slot_pinned(out[e].slot) || pinned_to(out[e].slot, e));
          assert (!(sort_valid[e] && resume_valid[e]));
        end
        for (int other = e + 1; other < int'(ENGINES); other++) begin
          if (taken[e] && taken[other]) begin
            assert (out[e].slot != out[other].slot);
          end
        end
      end
    end
  end

  // Every pending word is in exactly one place, the array or one head register, so none is lost
  // or offered twice
  logic [ENGINES:0] place[DEPTH];

  always_comb begin
    for (int s = 0; s < int'(DEPTH); s++) begin
      place[s][ENGINES] = u_dut.valid_r[s];
      for (int e = 0; e < int'(ENGINES); e++) begin
        place[s][e] = u_dut.head_valid_r[e] && (u_dut.head_r[e].slot == ws_slot_t'(s));
      end
    end
    if (started_r && i_rst_n) begin
      for (int s = 0; s < int'(DEPTH); s++) begin
        if (pending_r[s]) begin
          assert ((place[s] != '0) && ((place[s] & (place[s] - 1'b1)) == '0));
        end else begin
          assert (place[s] == '0);
        end
      end
      for (int e = 0; e < int'(ENGINES); e++) begin
        if (u_dut.head_valid_r[e]) begin
          assert (32'(u_dut.head_r[e].slot) < DEPTH);
        end
        if (u_dut.head_valid_r[e] && slot_pinned(u_dut.head_r[e].slot)) begin
          assert (pinned_to(u_dut.head_r[e].slot, e));
        end
      end
    end
  end

  // Reach a take of each engine, a give-way and a stranded word
  always_comb begin
    if (started_r && i_rst_n) begin
      cover (taken[0] && slot_pinned(out[0].slot));
      cover (taken[1] && slot_pinned(out[1].slot));
      cover (taken[1] && !slot_pinned(out[1].slot));
      cover (taken[0] && taken[1]);
      cover (u_dut.give_way[0]);
      cover (u_dut.give_way[1]);
      cover (u_dut.strand[0]);
      cover (u_dut.strand[1]);
    end
  end

endmodule
