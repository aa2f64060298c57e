// Small register queue

module eqr_stream_queue #(
    parameter int DEPTH = 8,
    parameter int WIDTH = 32,
    localparam int PTR_W = $clog2(DEPTH),
    localparam int COUNT_W = $clog2(DEPTH + 1),
    localparam logic [COUNT_W-1:0] FULL_COUNT = DEPTH[COUNT_W-1:0]
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             push_i,
    input  logic [WIDTH-1:0] push_data_i,
    input  logic             pop_i,
    output logic             head_valid_o,
    output logic [WIDTH-1:0] head_data_o,
    output logic             full_o
);

  logic [  WIDTH-1:0] entry_q     [DEPTH];
  logic [  PTR_W-1:0] write_ptr_q;
  logic [  PTR_W-1:0] read_ptr_q;
  logic [COUNT_W-1:0] count_q;
  logic               push_taken;
  logic               pop_taken;

  // Qualify requests
  assign head_valid_o = (count_q != '0);
  assign full_o = (count_q == FULL_COUNT);
  assign push_taken = push_i && !full_o;
  assign pop_taken = pop_i && head_valid_o;

  // Store entries
  always_ff @(posedge clk) begin
    if (push_taken) begin
      entry_q[write_ptr_q] <= push_data_i;
    end
  end

  // Advance pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      if (push_taken) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (pop_taken) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      if (push_taken != pop_taken) begin
        count_q <= push_taken ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

  assign head_data_o = entry_q[read_ptr_q];

endmodule
