// Same-cycle race checks, gate level

// The race checks find their cycles inside bth_top, so every race command fails on the
// netlist instead of passing unchecked
function automatic void race_clear();
  gate_level_unsupported("race_clear");
endfunction

task automatic race_w1c_write(logic [11:0] addr, logic [31:0] data);
  gate_level_unsupported("w1c_race");
endtask

task automatic race_w1c_check(logic [11:0] addr, logic [31:0] bits);
  gate_level_unsupported("w1c_check");
endtask

task automatic race_w1c_span();
  gate_level_unsupported("w1c_span");
endtask

task automatic race_copy_check();
  gate_level_unsupported("copy_check");
endtask

task automatic race_copy_span();
  gate_level_unsupported("copy_span");
endtask

task automatic race_complete_span(int unsigned minimum);
  gate_level_unsupported("complete_span");
endtask
