// Two-port RAM macro tiling

module bth_ram_tp_macro #(
    parameter int unsigned DEPTH = 1024,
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

  localparam int unsigned SHAPE = bth_ram_macro_pkg::best_shape(
      bth_ram_macro_pkg::RAM_TWO_PORT, DEPTH, WIDTH
  );
  localparam bth_ram_macro_pkg::shape_t MACRO = bth_ram_macro_pkg::tp_shape(SHAPE);
  localparam int unsigned MACRO_DEPTH = MACRO.depth;
  localparam int unsigned MACRO_WIDTH = MACRO.width;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned BANK_W = (BANKS > 1) ? ADDR_W - MACRO_ADDR_W : 1;
  localparam int unsigned ROW_W = COLUMNS * MACRO_WIDTH;

  logic [MACRO_ADDR_W-1:0] wr_macro_addr;
  logic [MACRO_ADDR_W-1:0] rd_macro_addr;
  logic [BANK_W-1:0] wr_bank;
  logic [BANK_W-1:0] rd_bank;
  logic [BANK_W-1:0] read_bank;
  logic [ROW_W-1:0] wr_data_row;
  /* verilator lint_off UNUSEDSIGNAL */
  // Columns past WIDTH in the last macro are left unread
  logic [BANKS-1:0][ROW_W-1:0] rd_data_row;
  /* verilator lint_on UNUSEDSIGNAL */

  assign wr_macro_addr = MACRO_ADDR_W'(i_wr_addr);
  assign rd_macro_addr = MACRO_ADDR_W'(i_rd_addr);
  assign wr_data_row = ROW_W'(i_wr_data);

  // Select the banks and remember the read bank for its data
  if (BANKS > 1) begin : g_banks
    logic [BANK_W-1:0] read_bank_r;

    assign wr_bank = i_wr_addr[ADDR_W-1:MACRO_ADDR_W];
    assign rd_bank = i_rd_addr[ADDR_W-1:MACRO_ADDR_W];

    always_ff @(posedge i_clk) begin
      if (i_rd_enable) begin
        read_bank_r <= rd_bank;
      end
    end

    assign read_bank = read_bank_r;
  end else begin : g_one_bank
    assign wr_bank = '0;
    assign rd_bank = '0;
    assign read_bank = '0;
  end

  assign o_rd_data = rd_data_row[read_bank][WIDTH-1:0];

  // Port A writes and port B reads, with BIST ports idle and the delay selects tied high
  `define BTH_RAM_TP_PORTS \
      .A_CLK (i_clk), \
      .A_MEN (wr_macro_enable), \
      .A_WEN (1'b1), \
      .A_REN (1'b0), \
      .A_ADDR(wr_macro_addr), \
      .A_DIN (macro_din), \
      .A_DLY (1'b1), \
      .A_DOUT(write_port_dout), \
      .B_CLK (i_clk), \
      .B_MEN (rd_macro_enable), \
      .B_WEN (1'b0), \
      .B_REN (1'b1), \
      .B_ADDR(rd_macro_addr), \
      .B_DIN (MACRO_WIDTH'(0)), \
      .B_DLY (1'b1), \
      .B_DOUT(macro_dout)

  `define BTH_RAM_TP_BIST_PORTS \
      .A_BM       ({MACRO_WIDTH{1'b1}}), \
      .A_BIST_CLK (1'b0), \
      .A_BIST_EN  (1'b0), \
      .A_BIST_MEN (1'b0), \
      .A_BIST_WEN (1'b0), \
      .A_BIST_REN (1'b0), \
      .A_BIST_ADDR(MACRO_ADDR_W'(0)), \
      .A_BIST_DIN (MACRO_WIDTH'(0)), \
      .A_BIST_BM  (MACRO_WIDTH'(0)), \
      .B_BM       (MACRO_WIDTH'(0)), \
      .B_BIST_CLK (1'b0), \
      .B_BIST_EN  (1'b0), \
      .B_BIST_MEN (1'b0), \
      .B_BIST_WEN (1'b0), \
      .B_BIST_REN (1'b0), \
      .B_BIST_ADDR(MACRO_ADDR_W'(0)), \
      .B_BIST_DIN (MACRO_WIDTH'(0)), \
      .B_BIST_BM  (MACRO_WIDTH'(0))

  for (genvar bank_index = 0; bank_index < BANKS; bank_index++) begin : g_bank
    for (genvar column = 0; column < COLUMNS; column++) begin : g_column
      logic wr_macro_enable;
      logic rd_macro_enable;
      logic [MACRO_WIDTH-1:0] macro_din;
      logic [MACRO_WIDTH-1:0] macro_dout;
      /* verilator lint_off UNUSEDSIGNAL */
      // Port A only writes, so its read data is left open
      logic [MACRO_WIDTH-1:0] write_port_dout;
      /* verilator lint_on UNUSEDSIGNAL */

      assign wr_macro_enable = i_wr_enable && (wr_bank == BANK_W'(bank_index));
      assign rd_macro_enable = i_rd_enable && (rd_bank == BANK_W'(bank_index));
      assign macro_din = wr_data_row[column*MACRO_WIDTH+:MACRO_WIDTH];
      assign rd_data_row[bank_index][column*MACRO_WIDTH+:MACRO_WIDTH] = macro_dout;

      case (SHAPE)
        0: begin : g_64x22
          RM_IHPSG13_2P_64x22_c2 u_macro (`BTH_RAM_TP_PORTS);
        end
        1: begin : g_64x32
          RM_IHPSG13_2P_64x32_c2 u_macro (`BTH_RAM_TP_PORTS);
        end
        2: begin : g_256x8
          RM_IHPSG13_2P_256x8_c2_bm_bist u_macro (
              `BTH_RAM_TP_PORTS,
              `BTH_RAM_TP_BIST_PORTS
          );
        end
        3: begin : g_256x16
          RM_IHPSG13_2P_256x16_c2_bm_bist u_macro (
              `BTH_RAM_TP_PORTS,
              `BTH_RAM_TP_BIST_PORTS
          );
        end
        4: begin : g_256x32
          RM_IHPSG13_2P_256x32_c2_bm_bist u_macro (
              `BTH_RAM_TP_PORTS,
              `BTH_RAM_TP_BIST_PORTS
          );
        end
        5: begin : g_512x8
          RM_IHPSG13_2P_512x8_c2_bm_bist u_macro (
              `BTH_RAM_TP_PORTS,
              `BTH_RAM_TP_BIST_PORTS
          );
        end
        6: begin : g_512x16
          RM_IHPSG13_2P_512x16_c2_bm_bist u_macro (
              `BTH_RAM_TP_PORTS,
              `BTH_RAM_TP_BIST_PORTS
          );
        end
        7: begin : g_512x32
          RM_IHPSG13_2P_512x32_c2_bm_bist u_macro (
              `BTH_RAM_TP_PORTS,
              `BTH_RAM_TP_BIST_PORTS
          );
        end
        8: begin : g_1024x16
          RM_IHPSG13_2P_1024x16_c2_bm_bist u_macro (
              `BTH_RAM_TP_PORTS,
              `BTH_RAM_TP_BIST_PORTS
          );
        end
        9: begin : g_1024x32
          RM_IHPSG13_2P_1024x32_c2_bm_bist u_macro (
              `BTH_RAM_TP_PORTS,
              `BTH_RAM_TP_BIST_PORTS
          );
        end
      endcase
    end
  end

  `undef BTH_RAM_TP_PORTS
  `undef BTH_RAM_TP_BIST_PORTS

`ifndef SYNTHESIS
  // The macros define no result for a read and a write of one address in one cycle
  property p_no_collision;
    @(posedge i_clk) !(i_wr_enable && i_rd_enable && (i_wr_addr == i_rd_addr));
  endproperty
  a_no_collision :
  assert property (p_no_collision);
`endif

endmodule
