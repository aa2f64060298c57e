// Single-port RAM wrapper

module eqr_ram_1p #(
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

  // Map arrays over 4096 bits to SRAM macros, keep smaller ones in flops
`ifdef EQR_SRAM_MACROS
  localparam int FLOP_LIMIT_BITS = 4096;
  localparam bit USE_MACRO = (DEPTH * WIDTH) > FLOP_LIMIT_BITS;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
`ifdef EQR_SRAM_MACROS
    eqr_ram_1p_macro #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_macro (
        .clk    (clk),
        .en_i   (en_i),
        .we_i   (we_i),
        .addr_i (addr_i),
        .wdata_i(wdata_i),
        .rdata_o(rdata_o)
    );
`endif
  end else begin : g_flops

    logic [WIDTH-1:0] mem_q[DEPTH];

    // Read before write, data held until the next enabled read
    always_ff @(posedge clk) begin
      if (en_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_o <= mem_q[addr_i];
        end
      end
    end

  end

endmodule
