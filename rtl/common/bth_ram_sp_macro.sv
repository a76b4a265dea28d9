// Single-port RAM macro tiling

module bth_ram_sp_macro #(
    parameter int unsigned DEPTH = 1024,
    parameter int unsigned WIDTH = 64,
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

  localparam int unsigned SHAPE = bth_ram_macro_pkg::best_shape(
      bth_ram_macro_pkg::RAM_SINGLE_PORT, DEPTH, WIDTH
  );
  localparam bth_ram_macro_pkg::shape_t MACRO = bth_ram_macro_pkg::sp_shape(SHAPE);
  localparam int unsigned MACRO_DEPTH = MACRO.depth;
  localparam int unsigned MACRO_WIDTH = MACRO.width;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned BANK_W = (BANKS > 1) ? ADDR_W - MACRO_ADDR_W : 1;
  localparam int unsigned ROW_W = COLUMNS * MACRO_WIDTH;

  logic [MACRO_ADDR_W-1:0] macro_addr;
  logic [BANK_W-1:0] bank;
  logic [BANK_W-1:0] read_bank;
  logic [ROW_W-1:0] wdata_row;
  logic [ROW_W-1:0] wmask_row;
  /* verilator lint_off UNUSEDSIGNAL */
  // Columns past WIDTH in the last macro are left unread
  logic [BANKS-1:0][ROW_W-1:0] rdata_row;
  /* verilator lint_on UNUSEDSIGNAL */

  assign macro_addr = MACRO_ADDR_W'(i_addr);
  assign wdata_row = ROW_W'(i_wdata);
  assign wmask_row = ROW_W'(i_wmask);

  // Select the bank and remember it for the read data
  if (BANKS > 1) begin : g_banks
    logic [BANK_W-1:0] read_bank_r;

    assign bank = i_addr[ADDR_W-1:MACRO_ADDR_W];

    always_ff @(posedge i_clk) begin
      if (i_enable && !i_write) begin
        read_bank_r <= bank;
      end
    end

    assign read_bank = read_bank_r;
  end else begin : g_one_bank
    assign bank = '0;
    assign read_bank = '0;
  end

  assign o_rdata = rdata_row[read_bank][WIDTH-1:0];

  // Macro port hookups, with BIST ports idle and the delay select tied high
  `define BTH_RAM_SP_PORTS \
      .A_CLK (i_clk), \
      .A_MEN (macro_enable), \
      .A_WEN (i_write), \
      .A_REN (!i_write), \
      .A_ADDR(macro_addr), \
      .A_DIN (macro_din), \
      .A_DLY (1'b1), \
      .A_DOUT(macro_dout)

  `define BTH_RAM_SP_BIST_PORTS \
      .A_BM       (macro_mask), \
      .A_BIST_CLK (1'b0), \
      .A_BIST_EN  (1'b0), \
      .A_BIST_MEN (1'b0), \
      .A_BIST_WEN (1'b0), \
      .A_BIST_REN (1'b0), \
      .A_BIST_ADDR(MACRO_ADDR_W'(0)), \
      .A_BIST_DIN (MACRO_WIDTH'(0)), \
      .A_BIST_BM  (MACRO_WIDTH'(0))

  for (genvar bank_index = 0; bank_index < BANKS; bank_index++) begin : g_bank
    for (genvar column = 0; column < COLUMNS; column++) begin : g_column
      logic macro_enable;
      logic [MACRO_WIDTH-1:0] macro_din;
      logic [MACRO_WIDTH-1:0] macro_mask;
      logic [MACRO_WIDTH-1:0] macro_dout;

      assign macro_enable = i_enable && (bank == BANK_W'(bank_index));
      assign macro_din = wdata_row[column*MACRO_WIDTH+:MACRO_WIDTH];
      assign macro_mask = wmask_row[column*MACRO_WIDTH+:MACRO_WIDTH];
      assign rdata_row[bank_index][column*MACRO_WIDTH+:MACRO_WIDTH] = macro_dout;

      case (SHAPE)
        0: begin : g_64x64
          RM_IHPSG13_1P_64x64_c2_bm_bist u_macro (
              `BTH_RAM_SP_PORTS,
              `BTH_RAM_SP_BIST_PORTS
          );
        end
        1: begin : g_256x8
          RM_IHPSG13_1P_256x8_c3_bm_bist u_macro (
              `BTH_RAM_SP_PORTS,
              `BTH_RAM_SP_BIST_PORTS
          );
        end
        2: begin : g_256x16
          RM_IHPSG13_1P_256x16_c2_bm_bist u_macro (
              `BTH_RAM_SP_PORTS,
              `BTH_RAM_SP_BIST_PORTS
          );
        end
        3: begin : g_256x32
          RM_IHPSG13_1P_256x32_c2_bm_bist u_macro (
              `BTH_RAM_SP_PORTS,
              `BTH_RAM_SP_BIST_PORTS
          );
        end
        4: begin : g_256x48
          RM_IHPSG13_1P_256x48_c2_bm_bist u_macro (
              `BTH_RAM_SP_PORTS,
              `BTH_RAM_SP_BIST_PORTS
          );
        end
        5: begin : g_256x64
          RM_IHPSG13_1P_256x64_c2_bm_bist u_macro (
              `BTH_RAM_SP_PORTS,
              `BTH_RAM_SP_BIST_PORTS
          );
        end
        6: begin : g_512x8
          RM_IHPSG13_1P_512x8_c3_bm_bist u_macro (
              `BTH_RAM_SP_PORTS,
              `BTH_RAM_SP_BIST_PORTS
          );
        end
        7: begin : g_512x16
          RM_IHPSG13_1P_512x16_c2_bm_bist u_macro (
              `BTH_RAM_SP_PORTS,
              `BTH_RAM_SP_BIST_PORTS
          );
        end
        8: begin : g_512x32
          RM_IHPSG13_1P_512x32_c2_bm_bist u_macro (
              `BTH_RAM_SP_PORTS,
              `BTH_RAM_SP_BIST_PORTS
          );
        end
        9: begin : g_512x64
          RM_IHPSG13_1P_512x64_c2_bm_bist u_macro (
              `BTH_RAM_SP_PORTS,
              `BTH_RAM_SP_BIST_PORTS
          );
        end
        10: begin : g_1024x8
          RM_IHPSG13_1P_1024x8_c2_bm_bist u_macro (
              `BTH_RAM_SP_PORTS,
              `BTH_RAM_SP_BIST_PORTS
          );
        end
        11: begin : g_1024x16
          RM_IHPSG13_1P_1024x16_c2_bm_bist u_macro (
              `BTH_RAM_SP_PORTS,
              `BTH_RAM_SP_BIST_PORTS
          );
        end
        12: begin : g_1024x32
          RM_IHPSG13_1P_1024x32_c2_bm_bist u_macro (
              `BTH_RAM_SP_PORTS,
              `BTH_RAM_SP_BIST_PORTS
          );
        end
        13: begin : g_1024x64
          RM_IHPSG13_1P_1024x64_c2_bm_bist u_macro (
              `BTH_RAM_SP_PORTS,
              `BTH_RAM_SP_BIST_PORTS
          );
        end
        14: begin : g_2048x64
          RM_IHPSG13_1P_2048x64_c2_bm_bist u_macro (
              `BTH_RAM_SP_PORTS,
              `BTH_RAM_SP_BIST_PORTS
          );
        end
        15: begin : g_4096x8
          RM_IHPSG13_1P_4096x8_c3_bm_bist u_macro (
              `BTH_RAM_SP_PORTS,
              `BTH_RAM_SP_BIST_PORTS
          );
        end
        16: begin : g_4096x16
          RM_IHPSG13_1P_4096x16_c3_bm_bist u_macro (
              `BTH_RAM_SP_PORTS,
              `BTH_RAM_SP_BIST_PORTS
          );
        end
        17: begin : g_8192x32
          RM_IHPSG13_1P_8192x32_c4 u_macro (`BTH_RAM_SP_PORTS);
        end
      endcase
    end
  end

  `undef BTH_RAM_SP_PORTS
  `undef BTH_RAM_SP_BIST_PORTS

endmodule
