// Cover points of the test plan

module tb_cover
  import bth_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  // Hard path
  cov_hard_early_exit_erased :
  cover property (@(posedge clk) disable iff (!rst_n)
      tb_top.u_dut.u_hdd.u_bm.accept && tb_top.u_dut.u_hdd.u_bm.early_result == RES_OK &&
      tb_top.u_dut.u_hdd.u_bm.i_rec.zero && !tb_top.u_dut.u_hdd.u_bm.soft_always &&
      tb_top.u_dut.u_hdd.u_bm.i_rec.erasures >
      len_t'(mask_count(tb_top.u_dut.u_hdd.u_bm.i_rec.hdr.profile.punct)));

  cov_hard_fail_s_eq_check :
  cover property (@(posedge clk) disable iff (!rst_n)
      tb_top.u_dut.u_hdd.u_bm.accept && !tb_top.u_dut.u_hdd.u_bm.i_rec.in_err &&
      !tb_top.u_dut.u_hdd.u_bm.soft_always && !tb_top.u_dut.u_hdd.u_bm.all_held &&
      !tb_top.u_dut.u_hdd.u_bm.i_rec.zero &&
      tb_top.u_dut.u_hdd.u_bm.i_rec.erasures ==
      len_t'(tb_top.u_dut.u_hdd.u_bm.i_rec.hdr.profile.check));

  cov_hard_fail_bm_length :
  cover property (@(posedge clk) disable iff (!rst_n)
      tb_top.u_dut.u_hdd.u_chien.o_fix_valid && tb_top.u_dut.u_hdd.u_chien.i_fix_ready &&
      tb_top.u_dut.u_hdd.u_chien.decode_r &&
      tb_top.u_dut.u_hdd.u_chien.roots_r == tb_top.u_dut.u_hdd.u_chien.degree_r &&
      tb_top.u_dut.u_hdd.u_chien.roots_r != tb_top.u_dut.u_hdd.u_chien.length_r);

  cov_hard_zero_value_erased :
  cover property (@(posedge clk) disable iff (!rst_n)
      |(tb_top.u_dut.u_hdd.u_chien.value_root_r & tb_top.u_dut.u_hdd.u_chien.value_erased_r &
        zero_values(tb_top.u_dut.u_hdd.u_chien.value_r)));

  cov_hard_all_held :
  cover property (@(posedge clk) disable iff (!rst_n)
      tb_top.u_dut.u_hdd.u_bm.accept && tb_top.u_dut.u_hdd.u_bm.all_held &&
      !tb_top.u_dut.u_hdd.u_bm.i_rec.in_err && !tb_top.u_dut.u_hdd.u_bm.soft_always);

  // Extension symbol
  cov_ext_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      tb_top.u_dut.u_hdd.u_chien.o_fix_valid && tb_top.u_dut.u_hdd.u_chien.i_fix_ready &&
      tb_top.u_dut.u_hdd.u_chien.decode_r && tb_top.u_dut.u_hdd.u_chien.ext_err_r &&
      !tb_top.u_dut.u_hdd.u_chien.fail);

  cov_ext_erased :
  cover property (@(posedge clk) disable iff (!rst_n)
      tb_top.u_dut.u_syn.fire && !tb_top.u_dut.u_syn.cyclic && !tb_top.u_dut.u_syn.held &&
      tb_top.u_dut.u_syn.erased);

  cov_ext_held :
  cover property (@(posedge clk) disable iff (!rst_n)
      tb_top.u_dut.u_syn.fire && !tb_top.u_dut.u_syn.cyclic && tb_top.u_dut.u_syn.held);

  // Soft engines, every cover point summed over the engines
  logic [SOFT_ENGINES-1:0] sel_in_pass;
  logic [SOFT_ENGINES-1:0] sel_abort_now;
  logic [SOFT_ENGINES-1:0] gmd_abort;
  logic [SOFT_ENGINES-1:0] gmd_running;

  for (genvar e = 0; e < int'(SOFT_ENGINES); e++) begin : g_engine
    // Soft decision, taken in the rank stage. Candidate 0 is the attempt with d-1 erasures.
    logic ranking;

    assign ranking = tb_top.u_dut.g_soft[e].u_soft.u_sel.state_r ==
        tb_top.u_dut.g_soft[e].u_soft.u_sel.ST_RANK;

    cov_soft_d1_accept :
    cover property (@(posedge clk) disable iff (!rst_n)
        ranking && tb_top.u_dut.g_soft[e].u_soft.u_sel.u_choose.valid_r[0] &&
        tb_top.u_dut.g_soft[e].u_soft.u_sel.u_choose.accepted_r[0] &&
        !tb_top.u_dut.g_soft[e].u_soft.u_sel.u_choose.always_r);

    cov_soft_d1_reject :
    cover property (@(posedge clk) disable iff (!rst_n)
        ranking && tb_top.u_dut.g_soft[e].u_soft.u_sel.u_choose.valid_r[0] &&
        !tb_top.u_dut.g_soft[e].u_soft.u_sel.u_choose.accepted_r[0]);

    cov_soft_gd_tie :
    cover property (@(posedge clk) disable iff (!rst_n)
        ranking && distance_tie(tb_top.u_dut.g_soft[e].u_soft.u_sel.u_choose.accepted_r,
                                tb_top.u_dut.g_soft[e].u_soft.u_sel.u_choose.dist_r));

    // Arm on a failed syndrome check, fire when the next candidate goes to the check
    logic retry_armed_r;

    always_ff @(posedge clk) begin
      if (!rst_n || tb_top.u_dut.g_soft[e].u_soft.u_sel.take_hdr) begin
        retry_armed_r <= 1'b0;
      end else if (tb_top.u_dut.g_soft[e].u_soft.u_sel.state_r ==
                   tb_top.u_dut.g_soft[e].u_soft.u_sel.ST_FIX &&
                   tb_top.u_dut.g_soft[e].u_soft.u_sel.fix_done &&
                   !tb_top.u_dut.g_soft[e].u_soft.u_sel.fix_pass) begin
        retry_armed_r <= 1'b1;
      end
    end

    cov_soft_retry :
    cover property (@(posedge clk) disable iff (!rst_n)
        retry_armed_r && tb_top.u_dut.g_soft[e].u_soft.u_sel.fix_start);

    // Open lanes of the low set ahead of its first nonzero discrepancy
    int zero_run;

    always_comb begin
      zero_run = (tb_top.u_dut.g_soft[e].u_soft.u_gmd.u_tail.u_ctrl.found ?
          int'(tb_top.u_dut.g_soft[e].u_soft.u_gmd.u_tail.u_ctrl.first_index) :
          int'(tb_top.u_dut.g_soft[e].u_soft.u_gmd.u_tail.u_ctrl.limit_r)) -
          int'(tb_top.u_dut.g_soft[e].u_soft.u_gmd.u_tail.u_ctrl.high_point_r);
    end

    cov_soft_zero_disc_run :
    cover property (@(posedge clk) disable iff (!rst_n)
        tb_top.u_dut.g_soft[e].u_soft.u_gmd.u_tail.u_ctrl.running_r &&
        tb_top.u_dut.g_soft[e].u_soft.u_gmd.u_tail.u_ctrl.step &&
        zero_run >= 8);

    cov_soft_odd_attempt :
    cover property (@(posedge clk) disable iff (!rst_n)
        tb_top.u_dut.g_soft[e].u_soft.u_sel.state_r == tb_top.u_dut.g_soft[e].u_soft.u_sel.ST_FIX &&
        tb_top.u_dut.g_soft[e].u_soft.u_sel.fix_done &&
        tb_top.u_dut.g_soft[e].u_soft.u_sel.fix_pass &&
        tb_top.u_dut.g_soft[e].u_soft.u_sel.hdr_r.hdr.profile.check[0]);

    // Reliability bins seen on each side of the tail boundary during the second sort pass
    logic [REL_MAX:0] head_bins_r;
    logic [REL_MAX:0] tail_bins_r;

    always_ff @(posedge clk) begin
      if (tb_top.u_dut.g_soft[e].u_soft.u_sort.state_r ==
          tb_top.u_dut.g_soft[e].u_soft.u_sort.ST_SETUP) begin
        head_bins_r <= '0;
        tail_bins_r <= '0;
      end else if (tb_top.u_dut.g_soft[e].u_soft.u_sort.s0_valid_r &&
                   tb_top.u_dut.g_soft[e].u_soft.u_sort.s0_second_r) begin
        for (int lane = 0; lane < WS_ROW_SYMS; lane++) begin
          if (tb_top.u_dut.g_soft[e].u_soft.u_sort.s0_received_r[lane]) begin
            if (tb_top.u_dut.g_soft[e].u_soft.u_sort.lane_tail[lane]) begin
              tail_bins_r[tb_top.u_dut.g_soft[e].u_soft.u_sort.s0_rel_r[lane]] <= 1'b1;
            end else begin
              head_bins_r[tb_top.u_dut.g_soft[e].u_soft.u_sort.s0_rel_r[lane]] <= 1'b1;
            end
          end
        end
      end
    end

    cov_rel_tie_tail :
    cover property (@(posedge clk) disable iff (!rst_n)
        tb_top.u_dut.g_soft[e].u_soft.u_sort.o_tail_valid &&
        tb_top.u_dut.g_soft[e].u_soft.u_sort.i_tail_ready &&
        |(head_bins_r & tail_bins_r));

    // Aborts and reset in a pass
    assign sel_in_pass[e] = tb_top.u_dut.g_soft[e].u_soft.u_sel.state_r !=
        tb_top.u_dut.g_soft[e].u_soft.u_sel.ST_IDLE &&
        tb_top.u_dut.g_soft[e].u_soft.u_sel.state_r != tb_top.u_dut.g_soft[e].u_soft.u_sel.ST_DRAIN;
    assign sel_abort_now[e] = tb_top.u_dut.g_soft[e].u_soft.u_sel.abort_now;
    assign gmd_abort[e] = tb_top.u_dut.g_soft[e].u_soft.u_gmd.abort_r;
    assign gmd_running[e] = tb_top.u_dut.g_soft[e].u_soft.u_gmd.state_r !=
        tb_top.u_dut.g_soft[e].u_soft.u_gmd.ST_IDLE;
  end

  // Tags and prefetch
  logic [NUM_QUEUES-1:0] queue_full;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      int unsigned count;
      count = 0;
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (tb_top.u_dut.u_cmdq.u_tags.used_r[t] &&
            tb_top.u_dut.u_cmdq.u_tags.queue_r[t] == queue_t'(q)) begin
          count++;
        end
      end
      queue_full[q] = count == 13;
    end
  end

  cov_tags_queue_max :
  cover property (@(posedge clk) disable iff (!rst_n) |queue_full);

  cov_tags_all :
  cover property (@(posedge clk) disable iff (!rst_n) &tb_top.u_dut.u_cmdq.u_tags.used_r);

  logic [NUM_QUEUES-1:0] prefetch_full;

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_prefetch
    assign prefetch_full[q] = &tb_top.u_dut.u_cmdq.u_fetch.g_queue[q].ready_r;
  end

  cov_prefetch_full :
  cover property (@(posedge clk) disable iff (!rst_n) |prefetch_full);

  // AXI reads in flight, counted on the bus
  int reads_open_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_open_r <= 0;
    end else begin
      reads_open_r <= reads_open_r + int'(tb_top.arvalid && tb_top.arready) -
          int'(tb_top.rvalid && tb_top.rready && tb_top.rlast);
    end
  end

  cov_reads_max :
  cover property (@(posedge clk) disable iff (!rst_n) reads_open_r == AXI_READS_MAX);

  // A read burst cut short by the page end of a transfer that goes on past it
  logic [1:0] read_split;

  for (genvar s = 0; s < 2; s++) begin : g_split
    assign read_split[s] = tb_top.u_dut.u_dma.u_rd.stream_issue[s] &&
        tb_top.u_dut.u_dma.u_rd.g_plan[s].page_beats < tb_top.u_dut.u_dma.u_rd.g_plan[s].need_beats &&
        int'(tb_top.u_dut.u_dma.u_rd.g_plan[s].page_beats) < AXI_BURST_MAX;
  end

  // A write burst that ends on a page boundary short of full length, followed by one at that boundary
  localparam int unsigned PAGE_BYTES = 4096;
  localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8;

  logic [AXI_ADDR_W-1:0] write_end;
  logic [AXI_ADDR_W-1:0] write_split_addr_r;
  logic                  write_split_armed_r;
  logic                  write_split;

  assign write_end = tb_top.awaddr + AXI_ADDR_W'((int'(tb_top.awlen) + 1) * BEAT_BYTES);
  assign write_split = tb_top.awvalid && tb_top.awready && write_split_armed_r &&
      tb_top.awaddr == write_split_addr_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_split_armed_r <= 1'b0;
    end else if (tb_top.awvalid && tb_top.awready && write_end % PAGE_BYTES == 0 &&
                 int'(tb_top.awlen) + 1 < AXI_BURST_MAX) begin
      write_split_armed_r <= 1'b1;
      write_split_addr_r  <= write_end;
    end
  end

  cov_burst_4k_split :
  cover property (@(posedge clk) disable iff (!rst_n) |read_split || write_split);

  cov_ws_full_stall :
  cover property (@(posedge clk) disable iff (!rst_n)
      tb_top.u_dut.u_syn.o_alloc_valid && !tb_top.u_dut.u_syn.i_alloc_ready);

  // Aborts and queue errors
  cov_abort_in_soft :
  cover property (@(posedge clk) disable iff (!rst_n)
      ((sel_in_pass & sel_abort_now) != '0) || (gmd_abort != '0));

  logic [NUM_TAGS-1:0] tags_done;
  logic [NUM_TAGS-1:0] abort_tags_r;

  always_comb begin
    for (int t = 0; t < NUM_TAGS; t++) begin
      tags_done[t] = (tb_top.u_dut.u_cmdq.u_tags.i_done_valid &&
                      tb_top.u_dut.u_cmdq.u_tags.i_done_tag == tag_t'(t)) ||
          (tb_top.u_dut.u_cmdq.u_tags.i_cpl_valid &&
           tb_top.u_dut.u_cmdq.u_tags.i_cpl.tag == tag_t'(t));
    end
  end

  always_ff @(posedge clk) begin
    abort_tags_r <= rst_n ? tb_top.u_dut.u_cmdq.u_tags.o_abort_tags : '0;
  end

  cov_abort_complete_same_cycle :
  cover property (@(posedge clk) disable iff (!rst_n)
      |(tags_done & tb_top.u_dut.u_cmdq.u_tags.o_abort_tags & ~abort_tags_r));

  cov_status_err_drain :
  cover property (@(posedge clk) disable iff (!rst_n)
      tb_top.u_dut.u_cmdq.u_status.drain &&
      tb_top.u_dut.u_cmdq.u_status.state_r[tb_top.u_dut.u_cmdq.u_status.drain_queue] ==
      QSTATE_ERROR);

  cov_status_err_during_abort :
  cover property (@(posedge clk) disable iff (!rst_n)
      tb_top.u_dut.u_cmdq.u_status.rsp_err &&
      tb_top.u_dut.u_cmdq.u_status.state_r[tb_top.u_dut.u_cmdq.u_status.rsp_queue] ==
      QSTATE_ABORTING);

  // Context events of one context in one cycle
  logic [NUM_CTX-1:0] resume_hit;

  assign resume_hit = tb_top.u_dut.u_ctx.u_table.claim_hit &
      {NUM_CTX{tb_top.u_dut.u_ctx.u_table.claim_resume}};

  cov_claim_held :
  cover property (@(posedge clk) disable iff (!rst_n)
      |tb_top.u_dut.u_cmdq.u_check.retry_valid_r);

  cov_resume_expiry_same_cycle :
  cover property (@(posedge clk) disable iff (!rst_n)
      |(resume_hit & tb_top.u_dut.u_ctx.u_table.expire));

  cov_resume_release_same_cycle :
  cover property (@(posedge clk) disable iff (!rst_n)
      |(resume_hit & tb_top.u_dut.u_ctx.u_table.release_hit));

  cov_release_expiry_same_cycle :
  cover property (@(posedge clk) disable iff (!rst_n)
      |(tb_top.u_dut.u_ctx.u_table.release_hit & tb_top.u_dut.u_ctx.u_table.expire));

  // Register races
  logic register_write;
  logic profile_copy;
  logic descriptor_read_open;

  assign register_write = tb_top.u_dut.u_regs.write_ok;
  logic checking_r;

  // Follow the check stage by its pick, because its states sit in a parameterized module
  always_ff @(posedge clk) begin
    checking_r <= rst_n && tb_top.u_dut.u_cmdq.u_check.pick;
  end

  assign profile_copy = checking_r && !tb_top.u_dut.u_cmdq.u_check.o_done_valid;
  assign descriptor_read_open = tb_top.u_dut.u_cmdq.u_fetch.req_valid_r ||
      tb_top.u_dut.u_dma.u_rd.desc_reserved_r != '0;

  cov_w1c_set_same_cycle :
  cover property (@(posedge clk) disable iff (!rst_n)
      register_write && tb_top.u_dut.u_regs.reg_sel == tb_top.u_dut.u_regs.SEL_IRQ_STATUS &&
      |(tb_top.u_dut.u_regs.irq_clear & tb_top.u_dut.u_regs.irq_set));

  cov_profile_write_at_copy :
  cover property (@(posedge clk) disable iff (!rst_n)
      tb_top.u_dut.u_regs.profile_write && profile_copy &&
      tb_top.u_dut.u_regs.profile_index == tb_top.u_dut.u_cmdq.u_check.desc_r.word0.profile);

  cov_prod_write_during_fetch :
  cover property (@(posedge clk) disable iff (!rst_n)
      register_write && tb_top.u_dut.u_regs.reg_sel == tb_top.u_dut.u_regs.SEL_PROD &&
      descriptor_read_open);

  // Jobs end in the tag table from the check stage and from the datapath
  cov_queues_complete_same_cycle :
  cover property (@(posedge clk) disable iff (!rst_n)
      tb_top.u_dut.u_cmdq.u_tags.i_done_valid && tb_top.u_dut.u_cmdq.u_tags.i_cpl_valid &&
      tb_top.u_dut.u_cmdq.u_tags.queue_r[tb_top.u_dut.u_cmdq.u_tags.i_done_tag] !=
      tb_top.u_dut.u_cmdq.u_tags.queue_r[tb_top.u_dut.u_cmdq.u_tags.i_cpl.tag]);

  // Q-Channel
  cov_qch_accept :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(tb_top.qacceptn));

  cov_qch_deny :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(tb_top.qdeny));

  cov_qch_wake :
  cover property (@(posedge clk) disable iff (!rst_n) !tb_top.qacceptn && $rose(tb_top.qactive));

  // Reset
  // Count only resets after the first release, because the power-on reset meets a random
  // engine state
  logic reset_released;
  initial reset_released = 1'b0;
  always @(posedge clk) if (rst_n) reset_released <= 1'b1;

  cov_reset_soft_pass :
  cover property (@(posedge clk)
      reset_released && $fell(rst_n) && ((gmd_running != '0) || (sel_in_pass != '0)));

  cov_apb_after_reset :
  cover property (@(posedge clk) $rose(rst_n) && tb_top.psel);

  // Helpers
  function automatic logic [3:0] zero_values(sym_t [3:0] values);
    logic [3:0] zero;
    for (int p = 0; p < 4; p++) begin
      zero[p] = values[p] == '0;
    end
    return zero;
  endfunction

  function automatic logic distance_tie(logic [bth_sel_pkg::CAND_MAX-1:0] accepted,
                                        bth_sel_pkg::dist_t [bth_sel_pkg::CAND_MAX-1:0] distance);
    logic tie;
    tie = 1'b0;
    for (int a = 0; a < bth_sel_pkg::CAND_MAX; a++) begin
      for (int b = a + 1; b < bth_sel_pkg::CAND_MAX; b++) begin
        if (accepted[a] && accepted[b] && distance[a] == distance[b]) begin
          tie = 1'b1;
        end
      end
    end
    return tie;
  endfunction

endmodule

bind tb_top tb_cover u_cover (
    .clk  (clk),
    .rst_n(rst_n)
);
