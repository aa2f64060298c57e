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
    eqr_ram_2p_macro #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_macro (
        .clk      (clk),
        .wr_en_i  (wr_en_i),
        .wr_addr_i(wr_addr_i),
        .wr_data_i(wr_data_i),
        .rd_en_i  (rd_en_i),
        .rd_addr_i(rd_addr_i),
        .rd_data_o(rd_data_o)
    );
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
