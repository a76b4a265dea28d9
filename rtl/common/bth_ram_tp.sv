// Two-port RAM wrapper, one write port and one read port

module bth_ram_tp #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_wr_enable,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    input  logic              i_rd_enable,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data
);

  localparam int unsigned BITS = DEPTH * WIDTH;

`ifdef BTH_SRAM_MACROS
  if (BITS > 4096) begin : g_macro
    bth_ram_tp_macro #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_macro (
        .i_clk      (i_clk),
        .i_wr_enable(i_wr_enable),
        .i_wr_addr  (i_wr_addr),
        .i_wr_data  (i_wr_data),
        .i_rd_enable(i_rd_enable),
        .i_rd_addr  (i_rd_addr),
        .o_rd_data  (o_rd_data)
    );
  end else begin : g_flops
`else
  begin : g_flops
`endif
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rd_data_r;

    // Write port
    always_ff @(posedge i_clk) begin
      if (i_wr_enable) begin
        mem_r[i_wr_addr] <= i_wr_data;
      end
    end

    // Read port, old data on a same-address collision
    always_ff @(posedge i_clk) begin
      if (i_rd_enable) begin
        rd_data_r <= mem_r[i_rd_addr];
      end
    end

    assign o_rd_data = rd_data_r;
  end

`ifndef SYNTHESIS
  property p_wr_addr_in_range;
    @(posedge i_clk) i_wr_enable |-> (32'(i_wr_addr) < DEPTH);
  endproperty
  a_wr_addr_in_range :
  assert property (p_wr_addr_in_range);

  property p_rd_addr_in_range;
    @(posedge i_clk) i_rd_enable |-> (32'(i_rd_addr) < DEPTH);
  endproperty
  a_rd_addr_in_range :
  assert property (p_rd_addr_in_range);
`endif

endmodule
