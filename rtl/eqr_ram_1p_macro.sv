// Single-port SRAM macro tiling

module eqr_ram_1p_macro #(
    parameter  int DEPTH  = 256,
    parameter  int WIDTH  = 64,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              en_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

  // Macro shape, 64 bits wide, smallest stock depth that holds DEPTH
  localparam int MACRO_W = 64;
  localparam int MACRO_DEPTH = (DEPTH <= 64) ? 64 : (DEPTH <= 256) ? 256 : (DEPTH <= 512) ? 512 :
      (DEPTH <= 1024) ? 1024 : 2048;
  localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int COLUMNS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam int PADDED_W = COLUMNS * MACRO_W;

  logic [MACRO_ADDR_W-1:0] macro_addr;
  logic [    PADDED_W-1:0] macro_wdata;

  // Padding bits above WIDTH are never read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [    PADDED_W-1:0] macro_rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  if (DEPTH > 2048) begin : g_too_deep
    $error("eqr_ram_1p_macro: no single-port macro is deeper than 2048 words");
  end

  // Widen address and data to the macro shape
  assign macro_addr  = MACRO_ADDR_W'(addr_i);
  assign macro_wdata = PADDED_W'(wdata_i);
  assign rdata_o     = macro_rdata[WIDTH-1:0];

  // Read only when not writing, so the output holds its last read during a write
  for (genvar column = 0; column < COLUMNS; column++) begin : g_column
    logic [MACRO_W-1:0] column_wdata;
    logic [MACRO_W-1:0] column_rdata;

    assign column_wdata = macro_wdata[column*MACRO_W+:MACRO_W];
    assign macro_rdata[column*MACRO_W+:MACRO_W] = column_rdata;

    if (MACRO_DEPTH == 64) begin : g_64
      RM_IHPSG13_1P_64x64_c2_bm_bist u_sram (
          .A_CLK      (clk),
          .A_MEN      (en_i),
          .A_WEN      (we_i),
          .A_REN      (!we_i),
          .A_ADDR     (macro_addr),
          .A_DIN      (column_wdata),
          .A_DLY      (1'b1),
          .A_DOUT     (column_rdata),
          .A_BM       ({MACRO_W{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0)
      );
    end else if (MACRO_DEPTH == 256) begin : g_256
      RM_IHPSG13_1P_256x64_c2_bm_bist u_sram (
          .A_CLK      (clk),
          .A_MEN      (en_i),
          .A_WEN      (we_i),
          .A_REN      (!we_i),
          .A_ADDR     (macro_addr),
          .A_DIN      (column_wdata),
          .A_DLY      (1'b1),
          .A_DOUT     (column_rdata),
          .A_BM       ({MACRO_W{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0)
      );
    end else if (MACRO_DEPTH == 512) begin : g_512
      RM_IHPSG13_1P_512x64_c2_bm_bist u_sram (
          .A_CLK      (clk),
          .A_MEN      (en_i),
          .A_WEN      (we_i),
          .A_REN      (!we_i),
          .A_ADDR     (macro_addr),
          .A_DIN      (column_wdata),
          .A_DLY      (1'b1),
          .A_DOUT     (column_rdata),
          .A_BM       ({MACRO_W{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0)
      );
    end else if (MACRO_DEPTH == 1024) begin : g_1024
      RM_IHPSG13_1P_1024x64_c2_bm_bist u_sram (
          .A_CLK      (clk),
          .A_MEN      (en_i),
          .A_WEN      (we_i),
          .A_REN      (!we_i),
          .A_ADDR     (macro_addr),
          .A_DIN      (column_wdata),
          .A_DLY      (1'b1),
          .A_DOUT     (column_rdata),
          .A_BM       ({MACRO_W{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0)
      );
    end else begin : g_2048
      RM_IHPSG13_1P_2048x64_c2_bm_bist u_sram (
          .A_CLK      (clk),
          .A_MEN      (en_i),
          .A_WEN      (we_i),
          .A_REN      (!we_i),
          .A_ADDR     (macro_addr),
          .A_DIN      (column_wdata),
          .A_DLY      (1'b1),
          .A_DOUT     (column_rdata),
          .A_BM       ({MACRO_W{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0)
      );
    end
  end

endmodule
