// Bethel-RS subsystem top

module bth_top
  import bth_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_test_mode,

    // APB4 completer
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    input  logic [           3:0] i_pstrb,
    input  logic [           2:0] i_pprot,
    output logic                  o_pready,
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pslverr,

    // AXI4 manager, write address
    output logic                  o_awvalid,
    input  logic                  i_awready,
    output logic [  AXI_ID_W-1:0] o_awid,
    output logic [AXI_ADDR_W-1:0] o_awaddr,
    output logic [ AXI_LEN_W-1:0] o_awlen,
    output logic [           2:0] o_awsize,
    output logic [           1:0] o_awburst,
    output logic                  o_awlock,
    output logic [           3:0] o_awcache,
    output logic [           2:0] o_awprot,
    output logic [           3:0] o_awqos,

    // AXI4 manager, write data
    output logic                  o_wvalid,
    input  logic                  i_wready,
    output logic [AXI_DATA_W-1:0] o_wdata,
    output logic [AXI_STRB_W-1:0] o_wstrb,
    output logic                  o_wlast,

    // AXI4 manager, write response
    input  logic                  i_bvalid,
    output logic                  o_bready,
    input  logic [  AXI_ID_W-1:0] i_bid,
    input  logic [           1:0] i_bresp,

    // AXI4 manager, read address
    output logic                  o_arvalid,
    input  logic                  i_arready,
    output logic [  AXI_ID_W-1:0] o_arid,
    output logic [AXI_ADDR_W-1:0] o_araddr,
    output logic [ AXI_LEN_W-1:0] o_arlen,
    output logic [           2:0] o_arsize,
    output logic [           1:0] o_arburst,
    output logic                  o_arlock,
    output logic [           3:0] o_arcache,
    output logic [           2:0] o_arprot,
    output logic [           3:0] o_arqos,

    // AXI4 manager, read data
    input  logic                  i_rvalid,
    output logic                  o_rready,
    input  logic [  AXI_ID_W-1:0] i_rid,
    input  logic [AXI_DATA_W-1:0] i_rdata,
    input  logic [           1:0] i_rresp,
    input  logic                  i_rlast,

    // Interrupt
    output logic                  o_irq,

    // AMBA Q-Channel
    input  logic                  i_qreqn,
    output logic                  o_qacceptn,
    output logic                  o_qdeny,
    output logic                  o_qactive
);

endmodule
