// Program memory with free contents for the sequencer proof

module eqr_ram_1p #(
    parameter  int DEPTH  = 256,
    parameter  int WIDTH  = 64,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              en_i,
    input  logic              we_i,
    // Any word may be read at any address, so the address and write data are not used.
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

  logic [WIDTH-1:0] any_word;

  assign any_word = WIDTH'(eqr_sequencer_formal.program_word_i);

  // Take a fresh word on every read and hold it between reads, as the macro does
  always_ff @(posedge clk) begin
    if (en_i && !we_i) begin
      rdata_o <= any_word;
    end
  end

endmodule
