// Soft latency probes

typedef struct {
  string           label;
  runner_addr_t    src_lo;
  runner_addr_t    src_hi;
  runner_addr_t    rel_lo;
  runner_addr_t    rel_hi;
  runner_addr_t    dst_lo;
  runner_addr_t    dst_hi;
  runner_addr_t    stat;
  longint unsigned last_read;
  longint unsigned first_write;
  longint unsigned posted;
} latency_probe_t;

typedef struct {
  tag_t            tag;
  longint unsigned at;
} tagged_cycle_t;

typedef struct {
  tag_t            tag;
  int unsigned     engine;
  longint unsigned at;
} engine_take_t;

latency_probe_t latency_probes[$];
tagged_cycle_t  syn_last_cycles[$];
tagged_cycle_t  decision_cycles[$];
engine_take_t   engine_takes[$];

function automatic bit overlaps(runner_addr_t lo, runner_addr_t hi, runner_addr_t range_lo,
                                runner_addr_t range_hi);
  return lo < range_hi && range_lo < hi;
endfunction

// Record the input and output edges of every timed word
function automatic void latency_read(runner_addr_t beat_lo);
  foreach (latency_probes[i]) begin
    if (overlaps(beat_lo, beat_lo + 8, latency_probes[i].src_lo, latency_probes[i].src_hi) ||
        overlaps(beat_lo, beat_lo + 8, latency_probes[i].rel_lo, latency_probes[i].rel_hi)) begin
      latency_probes[i].last_read = cycle;
    end
  end
endfunction

function automatic void latency_write(runner_addr_t lo, runner_addr_t hi);
  foreach (latency_probes[i]) begin
    if (latency_probes[i].first_write == 0 &&
        (overlaps(lo, hi, latency_probes[i].dst_lo, latency_probes[i].dst_hi) ||
         lo == latency_probes[i].stat)) begin
      latency_probes[i].first_write = cycle;
    end
  end
endfunction

tag_t syn_tag;
always @(posedge clk) begin
  if (rst_n) begin
    if (rvalid && rready) latency_read(u_mem.rbeat_addr);
    if (awvalid) latency_write(awaddr, awaddr + runner_addr_t'((int'(awlen) + 1) * 8));

    // Tag the last symbol of each word into bth_syn with its header's tag
    if (u_dut.dec_in_valid && u_dut.dec_in_ready) begin
      if (u_dut.dec_in.is_hdr) syn_tag <= beat_hdr(u_dut.dec_in.payload).tag;
      else if (u_dut.dec_in.last) syn_last_cycles.push_back('{tag: syn_tag, at: cycle});
    end
  end
end

// A decision is the first beat that bth_sel offers for a job. Valid drops between the beats of
// one job, so a job opens at the first beat after reset or after the outcome beat of the job ahead.
logic sel_job_open;
always @(posedge clk) begin
  if (!rst_n) begin
    sel_job_open <= 1'b0;
  end else if (u_dut.sel_out_valid) begin
    if (!sel_job_open) decision_cycles.push_back('{tag: u_dut.sel_out.tag, at: cycle});
    sel_job_open <= !(u_dut.sel_out_ready && u_dut.sel_out.is_outcome);
  end
end

// Record the engine that takes each word from its head register of the soft queue
initial $display("soft engines: %0d", SOFT_ENGINES);

for (genvar e = 0; e < SOFT_ENGINES; e++) begin : g_engine_take
  always @(posedge clk) begin
    if (rst_n && ((u_dut.sort_req_valid[e] && u_dut.sort_req_ready[e]) ||
                  (u_dut.resume_req_valid[e] && u_dut.resume_req_ready[e]))) begin
      engine_takes.push_back('{tag: u_dut.queue_head[e].hdr.tag, engine: e, at: cycle});
    end
  end
end

// Find the engine that took a tag inside a window of cycles, or return -1
function automatic int find_engine(tag_t tag, longint unsigned opened, longint unsigned closed);
  foreach (engine_takes[i]) begin
    if (engine_takes[i].tag == tag && engine_takes[i].at > opened && engine_takes[i].at <= closed) begin
      return int'(engine_takes[i].engine);
    end
  end
  return -1;
endfunction

// Find the first decision with a tag from a given entry on and after a given cycle, or return -1
function automatic int find_decision(tag_t tag, int first, longint unsigned after);
  for (int i = first; i < decision_cycles.size(); i++) begin
    if (decision_cycles[i].tag == tag && decision_cycles[i].at > after) return i;
  end
  return -1;
endfunction

function automatic void latency_arm();
  latency_probes.delete();
  syn_last_cycles.delete();
  decision_cycles.delete();
  engine_takes.delete();
endfunction

function automatic void latency_add(string label, runner_addr_t src_lo, runner_addr_t src_hi,
                                    runner_addr_t rel_lo, runner_addr_t rel_hi,
                                    runner_addr_t dst_lo, runner_addr_t dst_hi,
                                    runner_addr_t stat);
  latency_probe_t probe;
  probe.label       = label;
  probe.src_lo      = src_lo;
  probe.src_hi      = src_hi;
  probe.rel_lo      = rel_lo;
  probe.rel_hi      = rel_hi;
  probe.dst_lo      = dst_lo;
  probe.dst_hi      = dst_hi;
  probe.stat        = stat;
  probe.last_read   = 0;
  probe.first_write = 0;
  probe.posted      = 0;
  latency_probes.push_back(probe);
endfunction

// Take the current cycle as the doorbell of every timed word that has none yet
function automatic void latency_posted();
  foreach (latency_probes[i]) begin
    if (latency_probes[i].posted == 0) latency_probes[i].posted = cycle;
  end
endfunction

// Every timed word must reach its first AWVALID within the target of its own doorbell
function automatic void latency_check_posted(longint unsigned target);
  foreach (latency_probes[i]) begin
    latency_probe_t  probe = latency_probes[i];
    longint unsigned taken;
    if (probe.posted == 0 || probe.first_write <= probe.posted) begin
      fail($sformatf("posted latency %s: no doorbell or no output write seen", probe.label));
      continue;
    end
    taken = probe.first_write - probe.posted;
    $display("[%0d] posted latency %s: %0d cycles from the doorbell to the first AWVALID, target %0d",
             cycle, probe.label, taken, target);
    if (taken > target) fail($sformatf("posted latency %s above its target of %0d cycles", probe.label,
                                       target));
  end
  if (latency_probes.size() == 0) fail("latency check with no word timed");
endfunction

// Time word i of a group from its last read beat to its first AWVALID (outer) and from its last
// symbol into bth_syn to its decision (inner). The words enter bth_syn in the order they were
// posted. Each is matched by its tag to a decision after the one of the word ahead, because the
// soft queue of one engine keeps that order. Return -1 when a figure is missing.
function automatic int latency_measure(int i, string kind, int first_decision,
                                       output longint unsigned inner, output longint unsigned outer);
  latency_probe_t probe = latency_probes[i];
  int             decision;
  if (probe.last_read == 0 || probe.first_write <= probe.last_read) begin
    fail($sformatf("%s %s: no input read or no output write seen", kind, probe.label));
    return -1;
  end
  outer = probe.first_write - probe.last_read;
  if (i >= syn_last_cycles.size()) begin
    fail($sformatf("%s %s: the word never entered bth_syn", kind, probe.label));
    return -1;
  end
  decision = find_decision(syn_last_cycles[i].tag, first_decision, syn_last_cycles[i].at);
  if (decision < 0) begin
    fail($sformatf("%s %s: bth_sel offered no first beat with tag %0d", kind, probe.label,
                   syn_last_cycles[i].tag));
    return -1;
  end
  inner = decision_cycles[decision].at - syn_last_cycles[i].at;
  return decision;
endfunction

function automatic void latency_report(int i, string kind, longint unsigned inner, longint unsigned outer,
                                       longint unsigned limit);
  $display("[%0d] %s %s: %0d cycles from the last symbol into bth_syn to the decision (tag %0d), target %0d",
           cycle, kind, latency_probes[i].label, inner, syn_last_cycles[i].tag, limit);
  $display("[%0d] %s %s: %0d cycles from the last read beat to the first AWVALID, target %0d",
           cycle, kind, latency_probes[i].label, outer, limit);
  if (inner > limit || outer > limit) begin
    fail($sformatf("%s %s above its target of %0d cycles", kind, latency_probes[i].label, limit));
  end
endfunction

// Word i of a group has i words queued ahead of it and gets (i+1) times the target
function automatic void latency_check(longint unsigned target);
  int next_decision = 0;
  foreach (latency_probes[i]) begin
    longint unsigned limit = target * longint'(i) + target;
    longint unsigned outer;
    longint unsigned inner;
    int              decision;
    string           kind = (i == 0) ? "soft latency" : $sformatf("queued soft latency (%0d ahead)", i);
    decision = latency_measure(i, kind, next_decision, inner, outer);
    if (decision < 0) continue;
    next_decision = decision + 1;
    latency_report(i, kind, inner, outer, limit);
  end
  if (latency_probes.size() == 0) fail("latency check with no word timed");
endfunction

// With two or more engines, the second word of a back-to-back pair must run on another engine than
// the first and meet its own tighter target. One engine keeps the targets of latency_check. Each
// word is matched to the first decision with its tag after its last symbol, because two engines
// may decide out of order.
function automatic void latency_check_spread(longint unsigned target, longint unsigned other_target);
  int first_engine = -1;
  if (SOFT_ENGINES < 2) begin
    $display("[%0d] soft latency pair: one soft engine, so the second word waits for the first", cycle);
    latency_check(target);
    return;
  end
  if (latency_probes.size() != 2) begin
    fail($sformatf("soft latency pair: %0d words timed, expected 2", latency_probes.size()));
    return;
  end
  foreach (latency_probes[i]) begin
    longint unsigned limit = (i == 0) ? target : other_target;
    longint unsigned outer;
    longint unsigned inner;
    int              decision;
    int              engine;
    longint          decided;
    string           kind = (i == 0) ? "soft latency pair, first" : "soft latency pair, second";
    decision = latency_measure(i, kind, 0, inner, outer);
    if (decision < 0) continue;
    engine = find_engine(syn_last_cycles[i].tag, syn_last_cycles[i].at, decision_cycles[decision].at);
    decided = longint'(decision_cycles[decision].at) - longint'(latency_probes[i].last_read);
    $display("[%0d] %s %s: taken by engine %0d of %0d, decided %0d cycles after its last read beat, target %0d",
             cycle, kind, latency_probes[i].label, engine, SOFT_ENGINES, decided, limit);
    latency_report(i, kind, inner, outer, limit);
    if (decided > longint'(limit)) begin
      fail($sformatf("%s %s decided above its target of %0d cycles from its last read beat", kind,
                     latency_probes[i].label, limit));
    end
    if (engine < 0) begin
      fail($sformatf("%s %s: no engine took tag %0d before its decision", kind, latency_probes[i].label,
                     syn_last_cycles[i].tag));
    end else if (i == 0) begin
      first_engine = engine;
    end else if (engine == first_engine) begin
      fail($sformatf("%s %s: ran on engine %0d, the engine of the first word", kind, latency_probes[i].label,
                     engine));
    end
  end
endfunction

// A RESUME bypasses bth_syn, so only the figure from the last read beat to the first AWVALID is held
// to the target. The cycles to the decision are printed beside it, taking the decisions in order
// because no tag is seen on the way in.
function automatic void latency_check_io(longint unsigned target);
  foreach (latency_probes[i]) begin
    latency_probe_t  probe = latency_probes[i];
    longint unsigned limit = target * longint'(i) + target;
    longint unsigned outer;
    string           kind = (i == 0) ? "resume latency" : $sformatf("queued resume latency (%0d ahead)", i);
    if (probe.last_read == 0 || probe.first_write <= probe.last_read) begin
      fail($sformatf("%s %s: no input read or no output write seen", kind, probe.label));
      continue;
    end
    outer = probe.first_write - probe.last_read;
    if (i < decision_cycles.size() && decision_cycles[i].at > probe.last_read) begin
      $display("[%0d] %s %s: %0d cycles from the last read beat to the decision", cycle, kind,
               probe.label, decision_cycles[i].at - probe.last_read);
    end
    $display("[%0d] %s %s: %0d cycles from the last read beat to the first AWVALID, target %0d",
             cycle, kind, probe.label, outer, limit);
    if (outer > limit) begin
      fail($sformatf("%s %s above its target of %0d cycles", kind, probe.label, limit));
    end
  end
  if (latency_probes.size() == 0) fail("latency check with no word timed");
endfunction

// A soft word leaves bth_sel with its outcome beat
longint unsigned soft_outcome_cycles[$];
always @(posedge clk) begin
  if (rst_n && u_dut.sel_out_valid && u_dut.sel_out_ready && u_dut.sel_out.is_outcome) begin
    soft_outcome_cycles.push_back(cycle);
  end
end

// Gaps between the outcome beats of the soft words in the throughput window. With one engine, while
// the soft queue holds a word, a gap is the time the engine spends on one word. With more engines the
// outcomes of their passes interleave.
function automatic void soft_gaps(int unsigned expected);
  longint unsigned first = 0;
  longint unsigned last = 0;
  longint unsigned widest = 0;
  longint unsigned mean_tenths;
  int unsigned     count = 0;
  if (!u_mem.perf_seen_read || u_mem.perf_last_write <= u_mem.perf_first_read) begin
    fail("soft gaps: the throughput window saw no descriptor read or no status write");
    return;
  end

  // Take the outcome beats inside the window
  foreach (soft_outcome_cycles[i]) begin
    longint unsigned at = soft_outcome_cycles[i];
    if (at < u_mem.perf_first_read || at > u_mem.perf_last_write) continue;
    if (count != 0 && at - last > widest) widest = at - last;
    if (count == 0) first = at;
    last = at;
    count++;
  end
  if (count != expected || count < 2) begin
    fail($sformatf("soft gaps: %0d soft outcomes in the throughput window, expected %0d", count, expected));
    return;
  end

  // Print the figures, which have no target
  mean_tenths = (last - first) * 10 / (longint'(count) - 1);
  $display("[%0d] soft gaps: %0d soft outcomes, the first %0d cycles after the first descriptor read", cycle,
           count, first - u_mem.perf_first_read);
  $display("[%0d] soft gaps: %0d.%0d cycles per word on average, %0d at most (no target)", cycle,
           mean_tenths / 10, mean_tenths % 10, widest);
endfunction
