// Bethel-RS top-level testbench

module tb_top;
  import bth_pkg::*;

  localparam realtime CLOCK_HALF = 7.8125ns;

  logic                             clk;
  logic                             rst_n;
  longint unsigned                  cycle;

  // APB
  logic                             psel;
  logic                             penable;
  logic                             pwrite;
  logic            [APB_ADDR_W-1:0] paddr;
  logic            [APB_DATA_W-1:0] pwdata;
  logic            [           3:0] pstrb;
  logic            [           2:0] pprot;
  logic                             pready;
  logic            [APB_DATA_W-1:0] prdata;
  logic                             pslverr;

  // AXI
  `include "bth_axi_signals.svh"

  // Interrupt and Q-Channel
  logic                             irq;
  logic                             qreqn;
  logic                             qacceptn;
  logic                             qdeny;
  logic                             qactive;

  // Clock and cycle count
  initial begin
    clk = 1'b0;
    forever #(CLOCK_HALF) clk = ~clk;
  end

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Count edges since QREQn last changed, with slack over the 8 that settle a handshake
  localparam int unsigned QCH_SETTLE_EDGES = 10;
  logic        qreqn_last;
  int unsigned qreqn_edges;
  logic        qreqn_steady;
  initial begin
    qreqn_last  = 1'b1;
    qreqn_edges = QCH_SETTLE_EDGES + 1;
  end
  always @(posedge clk) begin
    qreqn_last <= qreqn;
    if (qreqn != qreqn_last) qreqn_edges <= 0;
    else if (qreqn_edges <= QCH_SETTLE_EDGES) qreqn_edges <= qreqn_edges + 1;
  end
  assign qreqn_steady = qreqn && qreqn_last && qreqn_edges > QCH_SETTLE_EDGES;

  // Count reset edges, because a synchronous reset acts only from its first edge
  int unsigned reset_edges;
  initial reset_edges = 0;
  always @(posedge clk) reset_edges <= rst_n ? 0 : reset_edges + 1;

  initial qreqn = 1'b1;

  bth_top u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_test_mode(1'b0),
      `include "bth_apb_ports.svh"
      `include "bth_axi_ports.svh"
      .o_irq      (irq),
      .i_qreqn    (qreqn),
      .o_qacceptn (qacceptn),
      .o_qdeny    (qdeny),
      .o_qactive  (qactive)
  );

  bth_axi_mem #(
      .ADDR_W   (AXI_ADDR_W),
      .DATA_W   (AXI_DATA_W),
      .ID_W     (AXI_ID_W),
      .READS_MAX(AXI_READS_MAX),
      .BURST_MAX(AXI_BURST_MAX)
  ) u_mem (.*);

  bth_apb_bfm #(
      .ADDR_W(APB_ADDR_W),
      .DATA_W(APB_DATA_W)
  ) u_apb (.*);

  tb_engine_mon u_engine_mon (
      .i_clk  (clk),
      .i_rst_n(rst_n)
  );

  `include "tb_scenario.svh"
  `include "tb_latency.svh"
  `include "tb_race.svh"
  `include "tb_status_latency.svh"

`ifndef SYNTHESIS
  // Q-Channel stays in its run state while no request is made
  // Q-Channel handshake, judged on the request level of the edge that made each change
  a_qaccept_fall :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(qacceptn) |-> !$past(qreqn) && !qdeny)
  else fail("QACCEPTn fell without a request or with QDENY high");
  a_qaccept_rise :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(qacceptn) |-> $past(qreqn))
  else fail("QACCEPTn rose while QREQn was low");
  a_qdeny_rise :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(qdeny) |-> !$past(qreqn) && qacceptn)
  else fail("QDENY rose without a request or with QACCEPTn low");
  a_qdeny_fall :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(qdeny) |-> $past(qreqn))
  else fail("QDENY fell while QREQn was low");
  a_qchannel_idle :
  assert property (@(posedge clk) disable iff (!rst_n) qreqn_steady |-> qacceptn && !qdeny)
  else fail("Q-Channel left its run state without a request");

  // Outputs are quiet once reset has been seen by one edge
  a_reset_outputs :
  assert property (@(posedge clk) !rst_n && reset_edges != 0 |->
      !irq && qacceptn && !qdeny && !rready && !bready && !awvalid && !wvalid && !arvalid)
  else fail("an output is active during reset");
`endif

endmodule
