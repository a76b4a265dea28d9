// Soft path idle monitor

// Keep the monitor, its probe and their shared table in one file
/* verilator lint_off DECLFILENAME */
package tb_soft_idle_pkg;

  localparam int unsigned UNITS = 5;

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

  // Soft clock enable or any soft unit busy: 1, all low: 0, a unit not found or unknown: -1
  function automatic int activity();
    int result = 0;
    string path;
    if (top_scope == "") return -1;
    for (int unsigned unit = 0; unit < UNITS; unit++) begin
      path = {top_scope, ".", unit_name(unit)};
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

// With +SOFT_IDLE_CHECK, fail when the soft clock enable or a soft unit's busy is ever high
// out of reset. The units are found by instance name, so a bth_top without them fails the
// check instead of passing it.
module tb_soft_idle_mon (
    input logic i_clk,
    input logic i_rst_n
);
  import tb_soft_idle_pkg::UNITS;
  import tb_soft_idle_pkg::unit_name;

  string scope;
  string missing;
  string path;
  bit    reported[UNITS];

  // Check once that every soft unit exists, then watch them out of reset
  initial begin
    scope = tb_soft_idle_pkg::parent_of($sformatf("%m"));
    tb_soft_idle_pkg::top_scope = scope;
    missing = "";
    reported = '{default: 1'b0};
    if ($test$plusargs("SOFT_IDLE_CHECK")) begin
      $display("soft idle check: armed on %s", scope);
      do @(posedge i_clk); while (!i_rst_n);
      for (int unsigned unit = 0; unit < UNITS; unit++) begin
        if (!tb_soft_idle_pkg::level.exists({scope, ".", unit_name(unit)})) begin
          missing = {missing, " ", unit_name(unit)};
          reported[unit] = 1'b1;
        end
      end
      if (missing != "") begin
        $error("soft idle check cannot run, %s has no%s, so the soft engine is not wired in",
               scope, missing);
      end
      forever begin
        @(posedge i_clk);
        for (int unsigned unit = 0; unit < UNITS; unit++) begin
          path = {scope, ".", unit_name(unit)};
          if (i_rst_n && !reported[unit] && tb_soft_idle_pkg::level[path] !== 1'b0) begin
            reported[unit] = 1'b1;
            $error("soft idle check: %s %s is high", path, unit == 0 ? "i_enable" : "o_busy");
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
