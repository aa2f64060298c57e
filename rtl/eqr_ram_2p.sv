// Two-port RAM wrapper

module eqr_ram_2p #(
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

  // Map arrays over 4096 bits to SRAM macros, keep smaller ones in flops
`ifdef EQR_SRAM_MACROS
  localparam int FLOP_LIMIT_BITS = 4096;
  localparam bit USE_MACRO = (DEPTH * WIDTH) > FLOP_LIMIT_BITS;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
`ifdef EQR_SRAM_MACROS

    // Macro shape, 32 bits wide, smallest stock depth that holds DEPTH
    localparam int MACRO_W = 32;
    localparam int MACRO_DEPTH = (DEPTH <= 64) ? 64 :
                                 (DEPTH <= 256) ? 256 :
                                 (DEPTH <= 512) ? 512 : 1024;
    localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int COLUMNS = (WIDTH + MACRO_W - 1) / MACRO_W;
    localparam int PADDED_W = COLUMNS * MACRO_W;

    logic [MACRO_ADDR_W-1:0] macro_wr_addr;
    logic [MACRO_ADDR_W-1:0] macro_rd_addr;
    logic [    PADDED_W-1:0] macro_wr_data;

    // Port A only writes, and padding bits above WIDTH are never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [    PADDED_W-1:0] macro_rd_data;
    logic [    PADDED_W-1:0] unused_a_dout;
    /* verilator lint_on UNUSEDSIGNAL */

    if (DEPTH > 1024) begin : g_too_deep
      $error("eqr_ram_2p: no two-port macro is deeper than 1024 words");
    end

    // Widen addresses and data to the macro shape
    assign macro_wr_addr = MACRO_ADDR_W'(wr_addr_i);
    assign macro_rd_addr = MACRO_ADDR_W'(rd_addr_i);
    assign macro_wr_data = PADDED_W'(wr_data_i);
    assign rd_data_o     = macro_rd_data[WIDTH-1:0];

    // Port A writes and port B reads. The macro has no collision logic, so a read of the
    // word being written in the same cycle returns undefined data, where the flop model
    // returns the old word. Callers must not read the address they write.
    for (genvar column = 0; column < COLUMNS; column++) begin : g_column
      if (MACRO_DEPTH == 64) begin : g_64
        RM_IHPSG13_2P_64x32_c2 u_sram (
            .A_CLK (clk),
            .A_MEN (wr_en_i),
            .A_WEN (1'b1),
            .A_REN (1'b0),
            .A_ADDR(macro_wr_addr),
            .A_DIN (macro_wr_data[column*MACRO_W+:MACRO_W]),
            .A_DLY (1'b1),
            .A_DOUT(unused_a_dout[column*MACRO_W+:MACRO_W]),
            .B_CLK (clk),
            .B_MEN (rd_en_i),
            .B_WEN (1'b0),
            .B_REN (1'b1),
            .B_ADDR(macro_rd_addr),
            .B_DIN ('0),
            .B_DLY (1'b1),
            .B_DOUT(macro_rd_data[column*MACRO_W+:MACRO_W])
        );
      end else if (MACRO_DEPTH == 256) begin : g_256
        RM_IHPSG13_2P_256x32_c2_bm_bist u_sram (
            .A_CLK      (clk),
            .A_MEN      (wr_en_i),
            .A_WEN      (1'b1),
            .A_REN      (1'b0),
            .A_ADDR     (macro_wr_addr),
            .A_DIN      (macro_wr_data[column*MACRO_W+:MACRO_W]),
            .A_DLY      (1'b1),
            .A_DOUT     (unused_a_dout[column*MACRO_W+:MACRO_W]),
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
            .B_DOUT     (macro_rd_data[column*MACRO_W+:MACRO_W]),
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
            .A_DIN      (macro_wr_data[column*MACRO_W+:MACRO_W]),
            .A_DLY      (1'b1),
            .A_DOUT     (unused_a_dout[column*MACRO_W+:MACRO_W]),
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
            .B_DOUT     (macro_rd_data[column*MACRO_W+:MACRO_W]),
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
            .A_DIN      (macro_wr_data[column*MACRO_W+:MACRO_W]),
            .A_DLY      (1'b1),
            .A_DOUT     (unused_a_dout[column*MACRO_W+:MACRO_W]),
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
            .B_DOUT     (macro_rd_data[column*MACRO_W+:MACRO_W]),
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

`endif
  end else begin : g_flops

    logic [WIDTH-1:0] mem_q[DEPTH];

    // Write port
    always_ff @(posedge clk) begin
      if (wr_en_i) begin
        mem_q[wr_addr_i] <= wr_data_i;
      end
    end

    // Read port, one cycle latency; a read of the address being written returns the old word
    always_ff @(posedge clk) begin
      if (rd_en_i) begin
        rd_data_o <= mem_q[rd_addr_i];
      end
    end

  end

endmodule
