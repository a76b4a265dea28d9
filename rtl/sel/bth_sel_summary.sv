// Head part summary of a context

module bth_sel_summary
  import bth_pkg::*;
  import bth_gmd_pkg::*;
  import bth_sel_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_take,
    input  cp_count_t  i_base_cps,
    input  ctx_t       i_ctx,
    input  logic       i_store,
    input  logic       i_abort,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the head parts of the old candidates are kept
    input  score_vec_t i_score,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       o_load_pending,
    output logic       o_load_valid,
    output cand_idx_t  o_load_cand,
    output head_part_t o_load_head,
    output logic       o_store_busy
);

  // Load the old candidates of a RESUME, one a cycle
  logic      load_busy_r;
  cand_idx_t load_cand_r;
  cand_idx_t load_last_r;
  logic      load_valid_r;
  cand_idx_t load_valid_cand_r;
  logic      summary_read;

  assign summary_read = load_busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_busy_r  <= 1'b0;
      load_valid_r <= 1'b0;
    end else begin
      if (i_take) begin
        load_busy_r <= i_base_cps > cp_count_t'(1);
      end else if (load_cand_r == load_last_r) begin
        load_busy_r <= 1'b0;
      end
      load_valid_r <= summary_read;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_take) begin
      load_cand_r <= cand_idx_t'(1);
      load_last_r <= cand_idx_t'(i_base_cps - cp_count_t'(1));
    end else if (summary_read) begin
      load_cand_r <= load_cand_r + cand_idx_t'(1);
    end
    if (summary_read) begin
      load_valid_cand_r <= load_cand_r;
    end
  end

  // Store four candidates a word behind the end of the pass
  logic                               store_busy_r;
  logic          [SUMMARY_WORD_W-1:0] store_word_r;
  logic          [SUMMARY_WORD_W-1:0] load_word;
  logic          [ SUMMARY_WAY_W-1:0] load_way;
  summary_addr_t                      summary_addr;
  summary_word_t                      summary_wr_word;
  summary_word_t                      summary_rd_word;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      store_busy_r <= 1'b0;
    end else if (i_store) begin
      store_busy_r <= 1'b1;
    end else if (i_abort || (store_word_r == '1)) begin
      store_busy_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_store) begin
      store_word_r <= '0;
    end else if (store_busy_r) begin
      store_word_r <= store_word_r + SUMMARY_WORD_W'(1);
    end
  end

  always_comb begin
    for (int w = 0; w < int'(SUMMARY_WAYS); w++) begin
      summary_wr_word[w] = '{
          over: i_score[{store_word_r, SUMMARY_WAY_W'(w)}+1].over,
          head_roots: i_score[{store_word_r, SUMMARY_WAY_W'(w)}+1].head_roots,
          head_sum: i_score[{store_word_r, SUMMARY_WAY_W'(w)}+1].head_sum
      };
    end
  end

  assign load_word = SUMMARY_WORD_W'(OLD_CAND_W'(load_cand_r - cand_idx_t'(1)) >> SUMMARY_WAY_W);
  assign load_way = SUMMARY_WAY_W'(load_valid_cand_r - cand_idx_t'(1));
  assign summary_addr = store_busy_r ? summary_addr_t'({i_ctx, store_word_r}) :
      summary_addr_t'({i_ctx, load_word});

  bth_ram_sp #(
      .DEPTH(SUMMARY_DEPTH),
      .WIDTH($bits(summary_word_t))
  ) u_summary (
      .i_clk   (i_clk),
      .i_enable(store_busy_r || summary_read),
      .i_write (store_busy_r),
      .i_addr  (summary_addr),
      .i_wdata (summary_wr_word),
      .o_rdata (summary_rd_word)
  );

  assign o_load_pending = load_busy_r || load_valid_r;
  assign o_load_valid = load_valid_r;
  assign o_load_cand = load_valid_cand_r;
  assign o_load_head = summary_rd_word[load_way];
  assign o_store_busy = store_busy_r;

`ifndef SYNTHESIS
  property p_summary_one_access;
    @(posedge i_clk) disable iff (!i_rst_n) !(store_busy_r && summary_read);
  endproperty
  a_summary_one_access :
  assert property (p_summary_one_access);
`endif

endmodule
