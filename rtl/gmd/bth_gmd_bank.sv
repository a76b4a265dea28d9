// Body state bank

module bth_gmd_bank
  import bth_pkg::*;
  import bth_gmd_pkg::*;
(
    input  logic            i_clk,
    input  logic            i_rst_n,
    input  logic            i_begin,
    input  logic            i_load,
    input  ctx_t            i_ctx,
    input  body_row_t       i_last_row,
    input  logic            i_swap,
    input  logic            i_store,
    input  body_row_t       i_store_row,
    input  body_set_t [1:0] i_final,
    input  logic            i_clear,
    output logic            o_full,
    output logic            o_free,
    output body_set_t [1:0] o_next,
    output logic            o_busy
);

  localparam int unsigned SETS = 2;

  typedef enum logic [1:0] {
    SLOT_EMPTY,
    SLOT_LOADING,
    SLOT_FULL,
    SLOT_STORE
  } slot_e;

  // Shadow row, holding either the next row loaded or the last row to store
  slot_e                slot_r       [SETS];
  body_set_t [SETS-1:0] shadow_r;
  logic                 loading_r;
  body_row_t            load_row_r;
  body_row_t            store_row_r;
  logic                 read_valid_r;
  reg_set_e             read_set_r;

  // Give the port to the stores first, set A before set B, then to the next row's loads
  logic                 write_a;
  logic                 write_b;
  logic                 read_a;
  logic                 read_b;
  logic                 write;
  reg_set_e             access_set;

  assign write_a = slot_r[SET_A] == SLOT_STORE;
  assign write_b = !write_a && (slot_r[SET_B] == SLOT_STORE);
  assign write = write_a || write_b;
  assign read_a = loading_r && !write && (slot_r[SET_A] == SLOT_EMPTY);
  assign read_b = loading_r && !write && !read_a && (slot_r[SET_B] == SLOT_EMPTY);
  assign access_set = (write_a || read_a) ? SET_A : SET_B;

  // RAM of 16 contexts x 8 rows x 2 sets
  logic ram_enable;
  bank_addr_t ram_addr;
  body_set_t ram_wdata;
  body_set_t ram_rdata;

  assign ram_enable = write || read_a || read_b;
  assign ram_addr   = {i_ctx, write ? store_row_r : load_row_r, access_set};
  assign ram_wdata  = shadow_r[access_set];

  bth_ram_sp #(
      .DEPTH(BANK_DEPTH),
      .WIDTH($bits(body_set_t))
  ) u_ram (
      .i_clk   (i_clk),
      .i_enable(ram_enable),
      .i_write (write),
      .i_addr  (ram_addr),
      .i_wdata (ram_wdata),
      .o_rdata (ram_rdata)
  );

  // Track each half of the shadow row
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < int'(SETS); s++) begin
        slot_r[s] <= SLOT_EMPTY;
      end
      loading_r <= 1'b0;
      load_row_r <= '0;
      read_valid_r <= 1'b0;
      read_set_r <= SET_A;
    end else if (i_begin) begin
      for (int s = 0; s < int'(SETS); s++) begin
        slot_r[s] <= SLOT_EMPTY;
      end
      loading_r <= i_load;
      load_row_r <= '0;
      read_valid_r <= 1'b0;
    end else if (i_clear) begin
      for (int s = 0; s < int'(SETS); s++) begin
        slot_r[s] <= SLOT_EMPTY;
      end
      loading_r <= 1'b0;
      read_valid_r <= 1'b0;
    end else begin
      read_valid_r <= read_a || read_b;
      read_set_r   <= access_set;

      // Advance the port
      if (write) begin
        slot_r[access_set] <= SLOT_EMPTY;
      end
      if (read_a || read_b) begin
        slot_r[access_set] <= SLOT_LOADING;
      end
      if (read_b) begin
        load_row_r <= load_row_r + body_row_t'(1);
        loading_r  <= load_row_r != i_last_row;
      end
      if (read_valid_r) begin
        slot_r[read_set_r] <= SLOT_FULL;
      end

      // Hand the shadow row over, and take the last row to store when asked
      if (i_swap) begin
        for (int s = 0; s < int'(SETS); s++) begin
          slot_r[s] <= i_store ? SLOT_STORE : SLOT_EMPTY;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_swap && i_store) begin
      shadow_r <= i_final;
      store_row_r <= i_store_row;
    end else if (read_valid_r) begin
      shadow_r[read_set_r] <= ram_rdata;
    end
  end

  // Hand set B over straight from the RAM as it arrives, which saves a cycle a row
  logic landing_b;

  assign landing_b = read_valid_r && (read_set_r == SET_B);
  assign o_full = (slot_r[SET_A] == SLOT_FULL) && ((slot_r[SET_B] == SLOT_FULL) || landing_b);
  assign o_free = (slot_r[SET_A] != SLOT_STORE) && ((slot_r[SET_B] != SLOT_STORE) || write_b);
  assign o_next[SET_A] = shadow_r[SET_A];
  assign o_next[SET_B] = landing_b ? ram_rdata : shadow_r[SET_B];
  assign o_busy = ram_enable || read_valid_r;

`ifndef SYNTHESIS
  property p_begin_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_begin |-> !o_busy && !i_swap;
  endproperty
  a_begin_idle :
  assert property (p_begin_idle);

  // A swap meets no load in flight but the last, and no store not yet written
  property p_swap_settled;
    @(posedge i_clk) disable iff (!i_rst_n) i_swap |-> (!read_valid_r || o_full) && o_free;
  endproperty
  a_swap_settled :
  assert property (p_swap_settled);

  property p_take_full;
    @(posedge i_clk) disable iff (!i_rst_n) (i_swap && loading_r) |-> o_full;
  endproperty
  a_take_full :
  assert property (p_take_full);

  property p_read_tracked;
    @(posedge i_clk) disable iff (!i_rst_n)
    (read_valid_r && !i_clear && !i_begin) |-> (slot_r[read_set_r] == SLOT_LOADING);
  endproperty
  a_read_tracked :
  assert property (p_read_tracked);

  property p_rows_in_order;
    @(posedge i_clk) disable iff (!i_rst_n) loading_r |-> (load_row_r <= i_last_row);
  endproperty
  a_rows_in_order :
  assert property (p_rows_in_order);
`endif

endmodule
