// Soft path idle monitor

// Keep the monitor, its probe and their shared table in one file
/* verilator lint_off DECLFILENAME */
package tb_soft_idle_pkg;

  localparam int unsigned UNITS = 5;
  localparam int unsigned ENGINES = bth_pkg::SOFT_ENGINES;
  localparam int unsigned PROBES = UNITS * ENGINES;

  // Levels by the hierarchical name of the instance that drives them
  logic level[string];

  // Hierarchical name of the bth_top that the monitor is bound to
  string top_scope = "";

  function automatic string parent_of(string path);
    for (int i = path.len() - 1; i > 0; i--) begin
      if (path[i] == ".") return path.substr(0, i - 1);
    end
    return "";
  endfunction

  function automatic string unit_name(int unsigned unit);
    case (unit)
      0: return "u_soft_gate";
      1: return "u_sort";
      2: return "u_newt";
      3: return "u_gmd";
      default: return "u_sel";
    endcase
  endfunction

  // Path below bth_top of one unit of one engine, probes numbered engine by engine
  function automatic string probe_name(int unsigned probe);
    return $sformatf("g_soft[%0d].u_soft.%s", probe / UNITS, unit_name(probe % UNITS));
  endfunction

  // Any engine's clock enable or soft unit busy: 1, all low: 0, a unit not found or unknown: -1
  function automatic int activity();
    int result = 0;
    string path;
    if (top_scope == "") return -1;
    for (int unsigned probe = 0; probe < PROBES; probe++) begin
      path = {top_scope, ".", probe_name(probe)};
      if (!level.exists(path) || $isunknown(level[path])) return -1;
      if (level[path]) result = 1;
    end
    return result;
  endfunction

endpackage

// Report one clock enable or busy flag to the monitor
module tb_soft_idle_probe (
    input logic i_level
);
  string owner;

  initial begin
    owner = tb_soft_idle_pkg::parent_of($sformatf("%m"));
    tb_soft_idle_pkg::level[owner] = i_level;
  end

  always @(i_level) begin
    if (owner != "") tb_soft_idle_pkg::level[owner] = i_level;
  end
endmodule

// With +SOFT_IDLE_CHECK, fail when the clock enable or a soft unit's busy of any engine is ever
// high out of reset. The units are found by instance name, so a bth_top without them fails the
// check instead of passing it.
module tb_soft_idle_mon (
    input logic i_clk,
    input logic i_rst_n
);
  import tb_soft_idle_pkg::UNITS;
  import tb_soft_idle_pkg::PROBES;
  import tb_soft_idle_pkg::probe_name;

  string scope;
  string missing;
  string path;
  bit    reported[PROBES];

  // Check once that every soft unit of every engine exists, then watch them out of reset
  initial begin
    scope = tb_soft_idle_pkg::parent_of($sformatf("%m"));
    tb_soft_idle_pkg::top_scope = scope;
    missing = "";
    reported = '{default: 1'b0};
    if ($test$plusargs("SOFT_IDLE_CHECK")) begin
      $display("soft idle check: armed on %s", scope);
      do @(posedge i_clk); while (!i_rst_n);
      for (int unsigned probe = 0; probe < PROBES; probe++) begin
        if (!tb_soft_idle_pkg::level.exists({scope, ".", probe_name(probe)})) begin
          missing = {missing, " ", probe_name(probe)};
          reported[probe] = 1'b1;
        end
      end
      if (missing != "") begin
        $error("soft idle check cannot run, %s has no%s, so the soft engines are not wired in",
               scope, missing);
      end
      forever begin
        @(posedge i_clk);
        for (int unsigned probe = 0; probe < PROBES; probe++) begin
          path = {scope, ".", probe_name(probe)};
          if (i_rst_n && !reported[probe] && tb_soft_idle_pkg::level[path] !== 1'b0) begin
            reported[probe] = 1'b1;
            $error("soft idle check: %s %s is high", path,
                   (probe % UNITS) == 0 ? "i_enable" : "o_busy");
          end
        end
      end
    end
  end

  // Publish the soft path activity for the scenario runner on the free-running clock
  always @(posedge i_clk) tb_top.soft_activity = tb_soft_idle_pkg::activity();
endmodule

bind bth_top tb_soft_idle_mon u_soft_idle_mon (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n)
);
bind bth_clock_gate tb_soft_idle_probe u_soft_idle_probe (.i_level(i_enable));
bind bth_sort tb_soft_idle_probe u_soft_idle_probe (.i_level(o_busy));
bind bth_newt tb_soft_idle_probe u_soft_idle_probe (.i_level(o_busy));
bind bth_gmd tb_soft_idle_probe u_soft_idle_probe (.i_level(o_busy));
bind bth_sel tb_soft_idle_probe u_soft_idle_probe (.i_level(o_busy));
