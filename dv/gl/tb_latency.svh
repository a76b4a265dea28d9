// Soft latency probes, gate level

// The latency probes watch nets inside bth_top that the netlist no longer has, so every
// latency command fails here instead of passing unchecked
function automatic void gate_level_unsupported(string command);
  fail($sformatf("%s needs probes inside bth_top and cannot run on the netlist", command));
endfunction

function automatic void latency_arm();
  gate_level_unsupported("lat_arm");
endfunction

function automatic void latency_add(string label, runner_addr_t src_lo, runner_addr_t src_hi,
                                    runner_addr_t rel_lo, runner_addr_t rel_hi,
                                    runner_addr_t dst_lo, runner_addr_t dst_hi, runner_addr_t stat);
  gate_level_unsupported($sformatf("lat_add %s", label));
endfunction

function automatic void latency_check(longint unsigned target);
  gate_level_unsupported("lat_check");
endfunction

function automatic void latency_check_spread(longint unsigned target, longint unsigned other_target);
  gate_level_unsupported("lat_check_spread");
endfunction

function automatic void latency_check_io(longint unsigned target);
  gate_level_unsupported("lat_check_io");
endfunction

function automatic void latency_posted();
  gate_level_unsupported("lat_posted");
endfunction

function automatic void latency_check_posted(longint unsigned target);
  gate_level_unsupported("lat_check_posted");
endfunction

function automatic void soft_gaps(int unsigned expected);
  gate_level_unsupported("soft_gaps");
endfunction
