// Doorbell-to-status probes

typedef struct {
  string           label;
  runner_addr_t    stat;
  longint unsigned posted;
  longint unsigned status_write;
} status_probe_t;

status_probe_t status_probes[$];

// Note the first AWVALID of every timed status record
function automatic void status_latency_write(runner_addr_t addr);
  foreach (status_probes[i]) begin
    if (status_probes[i].posted != 0 && status_probes[i].status_write == 0 &&
        addr == status_probes[i].stat) begin
      status_probes[i].status_write = cycle;
    end
  end
endfunction

always @(posedge clk) begin
  if (rst_n && awvalid) status_latency_write(runner_addr_t'(awaddr));
end

function automatic void status_latency_add(string label, runner_addr_t stat);
  status_probe_t probe;
  probe.label        = label;
  probe.stat         = stat;
  probe.posted       = 0;
  probe.status_write = 0;
  status_probes.push_back(probe);
endfunction

// Take the current cycle as the doorbell of every timed record that has none yet
function automatic void status_latency_posted();
  foreach (status_probes[i]) begin
    if (status_probes[i].posted == 0) status_probes[i].posted = cycle;
  end
endfunction

// Every timed record must reach AWVALID within the bound of its doorbell, then the probes clear
function automatic void status_latency_check(longint unsigned bound);
  if (status_probes.size() == 0) fail("status latency check with no record timed");
  foreach (status_probes[i]) begin
    status_probe_t   probe = status_probes[i];
    longint unsigned taken;
    if (probe.posted == 0 || probe.status_write <= probe.posted) begin
      fail($sformatf("status latency %s: no doorbell or no status write seen", probe.label));
      continue;
    end
    taken = probe.status_write - probe.posted;
    $display(
        "[%0d] status latency %s: %0d cycles from the doorbell to the status AWVALID, bound %0d",
        cycle, probe.label, taken, bound);
    if (taken > bound) begin
      fail($sformatf("status latency %s above its bound of %0d cycles", probe.label, bound));
    end
  end
  status_probes.delete();
endfunction
