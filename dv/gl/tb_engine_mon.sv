// Soft engine monitor, gate level

// The engine monitor follows requests, takes and output jobs inside bth_top, which the netlist
// no longer has. Every engine command that needs them fails here instead of passing unchecked,
// and the rest of its line is skipped so that the scenario reads on.
module tb_engine_mon (
    input logic i_clk,
    input logic i_rst_n
);

  task automatic run_command(string command, output bit handled);
    string rest;
    handled = 1'b0;

    // Fail every engine command
    if (command.len() < 4 || command.substr(0, 3) != "eng_") return;
    handled = 1'b1;
    void'($fgets(rest, tb_top.scenario_fd));
    tb_top.gate_level_unsupported(command);
  endtask

endmodule
