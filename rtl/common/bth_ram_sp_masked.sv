// Single-port RAM wrapper with a bit write mask

module bth_ram_sp_masked #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_enable,
    input  logic              i_write,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic [ WIDTH-1:0] i_wmask,
    output logic [ WIDTH-1:0] o_rdata
);

  localparam int unsigned BITS = DEPTH * WIDTH;

`ifdef BTH_SRAM_MACROS
  if (BITS > 4096) begin : g_macro
    bth_ram_sp_macro #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_macro (
        .i_clk   (i_clk),
        .i_enable(i_enable),
        .i_write (i_write),
        .i_addr  (i_addr),
        .i_wdata (i_wdata),
        .i_wmask (i_wmask),
        .o_rdata (o_rdata)
    );
  end else begin : g_flops
`else
  begin : g_flops
`endif
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    // Read first, one cycle latency, and write only the masked bits
    always_ff @(posedge i_clk) begin
      if (i_enable) begin
        if (i_write) begin
          mem_r[i_addr] <= (mem_r[i_addr] & ~i_wmask) | (i_wdata & i_wmask);
        end else begin
          rdata_r <= mem_r[i_addr];
        end
      end
    end

    assign o_rdata = rdata_r;
  end

`ifndef SYNTHESIS
  // The largest one-port macro has no bit mask
  localparam int unsigned SHAPE = bth_ram_macro_pkg::best_shape(
      bth_ram_macro_pkg::RAM_SINGLE_PORT, DEPTH, WIDTH
  );

  initial begin
    assert (DEPTH >= 2)
    else $fatal(1, "bth_ram_sp_masked: DEPTH must be at least 2");
    assert ((BITS <= 4096) || (SHAPE != bth_ram_macro_pkg::SP_SHAPES - 1))
    else $fatal(1, "bth_ram_sp_masked: the chosen macro has no bit mask");
  end

  property p_addr_in_range;
    @(posedge i_clk) i_enable |-> (32'(i_addr) < DEPTH);
  endproperty
  a_addr_in_range :
  assert property (p_addr_in_range);
`endif

endmodule
