// Same-cycle race checks

localparam int unsigned RACE_CLASS_DONE = 0;
localparam int unsigned RACE_CLASS_REWRITTEN = 4;

// W1C of IRQ_STATUS, seen through o_irq. The generator enables exactly the one bit under
// test, so o_irq shows that bit before and after the edge that takes the write. That edge
// is found inside bth_regs, as the cover point finds it, because the access may act at
// either of its two enable cycles.
logic        w1c_irq_before;
logic        w1c_irq_after;
logic        w1c_edge_r;
logic        w1c_before_seen;
int unsigned w1c_early = 0;
int unsigned w1c_same = 0;
int unsigned w1c_late = 0;

always @(posedge clk) begin
  w1c_edge_r <= 1'b0;
  if (rst_n && u_dut.u_regs.write_ok && u_dut.u_regs.reg_sel == u_dut.u_regs.SEL_IRQ_STATUS) begin
    w1c_irq_before <= irq;
    w1c_edge_r     <= 1'b1;
  end
  if (w1c_edge_r) w1c_irq_after <= irq;
end

// Profile copy and completion events, found by the same references as the cover points,
// because the copy cycle is not visible at the ports
logic        race_checking_r;
logic        race_copy_hit;
logic        race_complete_hit;
int unsigned race_copy_total;
int unsigned race_complete_total;
int unsigned race_copy_mark = 0;
int unsigned copy_hits = 0;
int unsigned copy_rewritten = 0;
int unsigned copy_kept = 0;

always @(posedge clk) begin
  race_checking_r <= rst_n && u_dut.u_cmdq.u_check.pick;
end

assign race_copy_hit = u_dut.u_regs.profile_write && race_checking_r &&
    !u_dut.u_cmdq.u_check.o_done_valid &&
    u_dut.u_regs.profile_index == u_dut.u_cmdq.u_check.desc_r.word0.profile;
assign race_complete_hit = u_dut.u_cmdq.u_tags.i_done_valid && u_dut.u_cmdq.u_tags.i_cpl_valid &&
    u_dut.u_cmdq.u_tags.queue_r[u_dut.u_cmdq.u_tags.i_done_tag] !=
    u_dut.u_cmdq.u_tags.queue_r[u_dut.u_cmdq.u_tags.i_cpl.tag];

always @(posedge clk) begin
  if (!rst_n) begin
    race_copy_total     <= 0;
    race_complete_total <= 0;
  end else begin
    if (race_copy_hit) begin
      race_copy_total <= race_copy_total + 1;
      $display("[%0d] profile %0d written in the cycle a job copies it", cycle,
               u_dut.u_regs.profile_index);
    end
    if (race_complete_hit) begin
      race_complete_total <= race_complete_total + 1;
      $display("[%0d] two queues complete in one cycle", cycle);
    end
  end
end

function automatic void race_clear();
  race_copy_mark = race_copy_total;
endfunction

// Write IRQ_STATUS and classify the write against the set of the bit
task automatic race_w1c_write(logic [11:0] addr, logic [31:0] data);
  apb_write(addr, data, 4'hF, 1'b0);

  // Let the edge after the write sample o_irq
  @(negedge clk);
  w1c_before_seen = w1c_irq_before;
  if (w1c_irq_before) begin
    w1c_late++;
    $display("[%0d] W1C after the bit was set", cycle);
  end else if (w1c_irq_after) begin
    w1c_same++;
    $display("[%0d] W1C in the cycle the bit was set", cycle);
  end else begin
    w1c_early++;
    $display("[%0d] W1C before the bit was set", cycle);
  end
  if (w1c_irq_before && w1c_irq_after) begin
    fail("o_irq still high after the W1C of the only enabled IRQ_STATUS bit");
  end
endtask

// A bit set before the write is cleared, and one set with it or after it stays set
task automatic race_w1c_check(logic [11:0] addr, logic [31:0] bits);
  logic [31:0] data;
  logic [31:0] expected;
  logic        error;
  apb_read(addr, data, error);
  expected = w1c_before_seen ? '0 : bits;
  if (error || (data & bits) != expected) begin
    fail($sformatf("IRQ_STATUS = %08h after the W1C race, expected %08h under mask %08h", data,
                   expected, bits));
  end
endtask

task automatic race_w1c_span();
  $display("[%0d] W1C sweep: %0d before the set, %0d in its cycle, %0d after it", cycle, w1c_early,
           w1c_same, w1c_late);
  if (w1c_same == 0 || w1c_late == 0) begin
    fail("the W1C sweep did not reach the cycle of the set and the cycles after it");
  end
endtask

// A profile write in the copy cycle leaves the job with the value from before the write,
// and the results of a sweep change from the new value to the old one exactly once
task automatic race_copy_check();
  if (race_copy_total != race_copy_mark) begin
    copy_hits++;
    if (last_class != RACE_CLASS_DONE) begin
      fail("job took the profile value written in the cycle of its copy");
    end
  end
  if (last_class == RACE_CLASS_REWRITTEN) begin
    copy_rewritten++;
    if (copy_kept != 0) fail("job took the rewritten profile after an earlier job kept the old one");
  end else begin
    copy_kept++;
  end
endtask

task automatic race_copy_span();
  $display("[%0d] profile sweep: %0d jobs with the rewritten value, %0d with the old one, %0d writes in the copy cycle",
           cycle, copy_rewritten, copy_kept, copy_hits);
  if (copy_hits == 0 || copy_rewritten == 0 || copy_kept == 0) begin
    fail("the profile sweep did not cross the copy cycle");
  end
endtask

task automatic race_complete_span(int unsigned minimum);
  $display("[%0d] completion sweep: two queues completed together in %0d cycles", cycle,
           race_complete_total);
  if (race_complete_total < minimum) begin
    fail($sformatf("the completion sweep met fewer than %0d same-cycle completions", minimum));
  end
endtask
