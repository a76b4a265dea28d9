// APB4 requester bus-functional model

module bth_apb_bfm #(
    parameter int unsigned ADDR_W  = 12,
    parameter int unsigned DATA_W  = 32,
    parameter int unsigned TIMEOUT = 1000
) (
    input  logic                clk,
    input  logic                rst_n,
    output logic                psel,
    output logic                penable,
    output logic                pwrite,
    output logic [  ADDR_W-1:0] paddr,
    output logic [  DATA_W-1:0] pwdata,
    output logic [DATA_W/8-1:0] pstrb,
    output logic [         2:0] pprot,
    input  logic                pready,
    input  logic [  DATA_W-1:0] prdata,
    input  logic                pslverr
);

  logic                     pready_sampled;
  logic        [DATA_W-1:0] prdata_sampled;
  logic                     pslverr_sampled;
  logic        [       2:0] prot_value;
  int unsigned              violations;

  initial begin
    psel       = 1'b0;
    penable    = 1'b0;
    pwrite     = 1'b0;
    paddr      = '0;
    pwdata     = '0;
    pstrb      = '0;
    pprot      = '0;
    prot_value = '0;
    violations = 0;
  end

  // Sample the completer at the clock edge so that the tasks, which run on the
  // falling edge, never race the design
  always @(posedge clk) begin
    pready_sampled  <= pready;
    prdata_sampled  <= prdata;
    pslverr_sampled <= pslverr;
  end

  function automatic void set_prot(logic [2:0] value);
    prot_value = value;
  endfunction

  // One transfer; call on a falling edge, returns on a falling edge
  task automatic transfer(input logic write, input logic [ADDR_W-1:0] addr,
                          input logic [DATA_W-1:0] data, input logic [DATA_W/8-1:0] strb,
                          output logic [DATA_W-1:0] read_data, output logic error, output bit done,
                          output int unsigned waited);

    // Setup phase
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = write ? data : '0;
    pstrb   = write ? strb : '0;
    pprot   = prot_value;
    @(negedge clk);

    // Access phase until PREADY
    penable = 1'b1;
    done    = 1'b1;
    waited  = 0;
    forever begin
      @(negedge clk);
      if (pready_sampled) break;
      waited++;
      if (waited >= TIMEOUT) begin
        done = 1'b0;
        break;
      end
    end
    read_data = prdata_sampled;
    error     = pslverr_sampled;
    psel      = 1'b0;
    penable   = 1'b0;
    pwrite    = 1'b0;
    pstrb     = '0;
  endtask

  task automatic write(input logic [ADDR_W-1:0] addr, input logic [DATA_W-1:0] data,
                       input logic [DATA_W/8-1:0] strb, output logic error, output bit done,
                       output int unsigned waited);
    logic [DATA_W-1:0] unused;
    transfer(1'b1, addr, data, strb, unused, error, done, waited);
  endtask

  task automatic read(input logic [ADDR_W-1:0] addr, output logic [DATA_W-1:0] data,
                      output logic error, output bit done, output int unsigned waited);
    transfer(1'b0, addr, '0, '0, data, error, done, waited);
  endtask

`ifndef SYNTHESIS
  // Completer is not ready from the second edge of reset
  int unsigned reset_edges;
  initial reset_edges = 0;
  always @(posedge clk) reset_edges <= rst_n ? 0 : reset_edges + 1;

  a_pready_reset :
  assert property (@(posedge clk) !rst_n && reset_edges != 0 |-> !pready)
  else begin
    violations++;
    $display("ERROR bth_apb_bfm: PREADY high during reset");
  end
`endif

endmodule
