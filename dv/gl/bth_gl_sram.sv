// SRAM macro model

`timescale 1ns / 1ps

module bth_gl_sram #(
    parameter int ADDR_W = 10,
    parameter int WIDTH  = 32
) (
    input  logic              i_a_clk,
    input  logic              i_a_enable,
    input  logic              i_a_write,
    input  logic              i_a_read,
    input  logic [ADDR_W-1:0] i_a_addr,
    input  logic [ WIDTH-1:0] i_a_data,
    input  logic [ WIDTH-1:0] i_a_mask,
    input  logic              i_a_delay,
    input  logic              i_a_bist,
    output logic [ WIDTH-1:0] o_a_data,
    input  logic              i_b_clk,
    input  logic              i_b_enable,
    input  logic              i_b_write,
    input  logic              i_b_read,
    input  logic [ADDR_W-1:0] i_b_addr,
    input  logic [ WIDTH-1:0] i_b_data,
    input  logic [ WIDTH-1:0] i_b_mask,
    input  logic              i_b_delay,
    input  logic              i_b_bist,
    output logic [ WIDTH-1:0] o_b_data
);

  localparam int DEPTH = 2 ** ADDR_W;
  localparam int CONFLICT_REPORTS = 10;

  logic    [ WIDTH-1:0] mem_r     [DEPTH];
  logic    [ WIDTH-1:0] data_r    [    2];

  // Last edge of each port, for the conflict check
  realtime              seen_time [    2];
  logic                 seen_write[    2];
  logic                 seen_read [    2];
  logic    [ADDR_W-1:0] seen_addr [    2];
  int                   conflicts;

  initial begin
    seen_time[0] = 0;
    seen_time[1] = 0;
    seen_write[0] = 1'b0;
    seen_write[1] = 1'b0;
    seen_read[0] = 1'b0;
    seen_read[1] = 1'b0;
    conflicts = 0;
  end

  // One port at its clock edge. An unknown enable, write or address is taken as a possible
  // access, and whatever that access could change becomes unknown.
  task automatic port_edge(input bit port, input logic enable, input logic write, input logic read,
                           input logic [ADDR_W-1:0] addr, input logic [WIDTH-1:0] data,
                           input logic [WIDTH-1:0] mask, input logic delay, input logic bist);
    bit               other;
    logic [WIDTH-1:0] merged;
    logic             may_write;
    logic             may_read;
    logic             same_row;
    other = !port;

    // Check the static pins
    if (delay !== 1'b1)
      $error("%m: port %0d delay select is %b, it must be tied high", port, delay);
    if (bist !== 1'b0)
      $error("%m: port %0d BIST enable is %b, BIST mode is not modeled", port, bist);

    // Write, masked by bit
    may_write = enable !== 1'b0 && write !== 1'b0;
    may_read  = enable !== 1'b0 && read !== 1'b0;
    merged    = (mem_r[addr] & ~mask) | (data & mask);
    if (enable === 1'b1 && write === 1'b1 && !$isunknown(addr)) begin
      mem_r[addr] <= merged;
    end else if (may_write && !$isunknown(addr)) begin
      mem_r[addr] <= 'x;
    end else if (may_write) begin
      for (int row = 0; row < DEPTH; row++) mem_r[row] <= 'x;
    end

    // Read, or write-through when both enables are high
    if (enable === 1'b1 && read === 1'b1 && write === 1'b1) begin
      data_r[port] <= merged;
    end else if (enable === 1'b1 && read === 1'b1 && write === 1'b0) begin
      data_r[port] <= mem_r[addr];
    end else if (may_read) begin
      data_r[port] <= 'x;
    end

    // Resolve a conflict with the other port on the same edge. The macro has no conflict
    // handling, so a read of a word being written and a double write are undefined.
    same_row = addr === seen_addr[other] || $isunknown(addr) || $isunknown(seen_addr[other]);
    if (seen_time[other] == $realtime && same_row && (may_write || seen_write[other]) &&
        (may_read || may_write) && (seen_read[other] || seen_write[other])) begin
      if (may_read && seen_write[other]) data_r[port] <= 'x;
      if (may_write && seen_read[other]) data_r[other] <= 'x;
      if (may_write && seen_write[other]) mem_r[addr] <= 'x;
      conflicts++;
      if (conflicts <= CONFLICT_REPORTS) begin
        $display("%m: ports conflict on address %h at %0.3f ns, the data is undefined", addr,
                 $realtime);
      end
    end

    seen_time[port]  = $realtime;
    seen_write[port] = may_write;
    seen_read[port]  = may_read;
    seen_addr[port]  = addr;
  endtask

  always @(posedge i_a_clk) begin
    port_edge(1'b0, i_a_enable, i_a_write, i_a_read, i_a_addr, i_a_data, i_a_mask, i_a_delay,
              i_a_bist);
  end

  always @(posedge i_b_clk) begin
    port_edge(1'b1, i_b_enable, i_b_write, i_b_read, i_b_addr, i_b_data, i_b_mask, i_b_delay,
              i_b_bist);
  end

  assign o_a_data = data_r[0];
  assign o_b_data = data_r[1];

endmodule
