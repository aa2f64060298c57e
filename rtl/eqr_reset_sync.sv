// Reset synchronizer

module eqr_reset_sync (
    input  logic clk,
    input  logic rst_n_i,
    output logic rst_n_o
);

  // The synchronizer output is itself a flop and drives the asynchronous resets downstream
  /* verilator lint_off SYNCASYNCNET */
  logic [1:0] sync_q;
  /* verilator lint_on SYNCASYNCNET */

  // Assert at once, release after two edges
  always_ff @(posedge clk or negedge rst_n_i) begin
    if (!rst_n_i) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  assign rst_n_o = sync_q[1];

endmodule
