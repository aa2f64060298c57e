// Two-port SRAM macro tiling

module eqr_ram_2p_macro #(
    parameter  int DEPTH  = 256,
    parameter  int WIDTH  = 64,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              wr_en_i,
    input  logic [ADDR_W-1:0] wr_addr_i,
    input  logic [ WIDTH-1:0] wr_data_i,
    input  logic              rd_en_i,
    input  logic [ADDR_W-1:0] rd_addr_i,
    output logic [ WIDTH-1:0] rd_data_o
);

  // Macro shape, 32 bits wide, smallest stock depth that holds DEPTH
  localparam int MACRO_W = 32;
  localparam int MACRO_DEPTH = (DEPTH <= 64) ? 64 : (DEPTH <= 256) ? 256 : (DEPTH <= 512) ? 512 : 1024;
  localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int COLUMNS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam int PADDED_W = COLUMNS * MACRO_W;

  logic [MACRO_ADDR_W-1:0] macro_wr_addr;
  logic [MACRO_ADDR_W-1:0] macro_rd_addr;
  logic [    PADDED_W-1:0] macro_wr_data;

  // Padding bits above WIDTH are never read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [    PADDED_W-1:0] macro_rd_data;
  /* verilator lint_on UNUSEDSIGNAL */

  if (DEPTH > 1024) begin : g_too_deep
    $error("eqr_ram_2p_macro: no two-port macro is deeper than 1024 words");
  end

  // Widen addresses and data to the macro shape
  assign macro_wr_addr = MACRO_ADDR_W'(wr_addr_i);
  assign macro_rd_addr = MACRO_ADDR_W'(rd_addr_i);
  assign macro_wr_data = PADDED_W'(wr_data_i);
  assign rd_data_o     = macro_rd_data[WIDTH-1:0];

  // Port A writes and port B reads. The macro has no collision logic, so a read of the word
  // being written in the same cycle returns undefined data. Callers must not read the address
  // they write.
  for (genvar column = 0; column < COLUMNS; column++) begin : g_column
    logic [MACRO_W-1:0] column_wr_data;
    logic [MACRO_W-1:0] column_rd_data;

    // Port A only writes
    /* verilator lint_off UNUSEDSIGNAL */
    logic [MACRO_W-1:0] column_a_dout;
    /* verilator lint_on UNUSEDSIGNAL */

    assign column_wr_data = macro_wr_data[column*MACRO_W+:MACRO_W];
    assign macro_rd_data[column*MACRO_W+:MACRO_W] = column_rd_data;

    if (MACRO_DEPTH == 64) begin : g_64
      RM_IHPSG13_2P_64x32_c2 u_sram (
          .A_CLK (clk),
          .A_MEN (wr_en_i),
          .A_WEN (1'b1),
          .A_REN (1'b0),
          .A_ADDR(macro_wr_addr),
          .A_DIN (column_wr_data),
          .A_DLY (1'b1),
          .A_DOUT(column_a_dout),
          .B_CLK (clk),
          .B_MEN (rd_en_i),
          .B_WEN (1'b0),
          .B_REN (1'b1),
          .B_ADDR(macro_rd_addr),
          .B_DIN ('0),
          .B_DLY (1'b1),
          .B_DOUT(column_rd_data)
      );
    end else if (MACRO_DEPTH == 256) begin : g_256
      RM_IHPSG13_2P_256x32_c2_bm_bist u_sram (
          .A_CLK      (clk),
          .A_MEN      (wr_en_i),
          .A_WEN      (1'b1),
          .A_REN      (1'b0),
          .A_ADDR     (macro_wr_addr),
          .A_DIN      (column_wr_data),
          .A_DLY      (1'b1),
          .A_DOUT     (column_a_dout),
          .A_BM       ({MACRO_W{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0),
          .B_CLK      (clk),
          .B_MEN      (rd_en_i),
          .B_WEN      (1'b0),
          .B_REN      (1'b1),
          .B_ADDR     (macro_rd_addr),
          .B_DIN      ('0),
          .B_DLY      (1'b1),
          .B_DOUT     (column_rd_data),
          .B_BM       ('0),
          .B_BIST_CLK (1'b0),
          .B_BIST_EN  (1'b0),
          .B_BIST_MEN (1'b0),
          .B_BIST_WEN (1'b0),
          .B_BIST_REN (1'b0),
          .B_BIST_ADDR('0),
          .B_BIST_DIN ('0),
          .B_BIST_BM  ('0)
      );
    end else if (MACRO_DEPTH == 512) begin : g_512
      RM_IHPSG13_2P_512x32_c2_bm_bist u_sram (
          .A_CLK      (clk),
          .A_MEN      (wr_en_i),
          .A_WEN      (1'b1),
          .A_REN      (1'b0),
          .A_ADDR     (macro_wr_addr),
          .A_DIN      (column_wr_data),
          .A_DLY      (1'b1),
          .A_DOUT     (column_a_dout),
          .A_BM       ({MACRO_W{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0),
          .B_CLK      (clk),
          .B_MEN      (rd_en_i),
          .B_WEN      (1'b0),
          .B_REN      (1'b1),
          .B_ADDR     (macro_rd_addr),
          .B_DIN      ('0),
          .B_DLY      (1'b1),
          .B_DOUT     (column_rd_data),
          .B_BM       ('0),
          .B_BIST_CLK (1'b0),
          .B_BIST_EN  (1'b0),
          .B_BIST_MEN (1'b0),
          .B_BIST_WEN (1'b0),
          .B_BIST_REN (1'b0),
          .B_BIST_ADDR('0),
          .B_BIST_DIN ('0),
          .B_BIST_BM  ('0)
      );
    end else begin : g_1024
      RM_IHPSG13_2P_1024x32_c2_bm_bist u_sram (
          .A_CLK      (clk),
          .A_MEN      (wr_en_i),
          .A_WEN      (1'b1),
          .A_REN      (1'b0),
          .A_ADDR     (macro_wr_addr),
          .A_DIN      (column_wr_data),
          .A_DLY      (1'b1),
          .A_DOUT     (column_a_dout),
          .A_BM       ({MACRO_W{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0),
          .B_CLK      (clk),
          .B_MEN      (rd_en_i),
          .B_WEN      (1'b0),
          .B_REN      (1'b1),
          .B_ADDR     (macro_rd_addr),
          .B_DIN      ('0),
          .B_DLY      (1'b1),
          .B_DOUT     (column_rd_data),
          .B_BM       ('0),
          .B_BIST_CLK (1'b0),
          .B_BIST_EN  (1'b0),
          .B_BIST_MEN (1'b0),
          .B_BIST_WEN (1'b0),
          .B_BIST_REN (1'b0),
          .B_BIST_ADDR('0),
          .B_BIST_DIN ('0),
          .B_BIST_BM  ('0)
      );
    end
  end

endmodule
