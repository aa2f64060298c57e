// RAM read prefetch buffer

module eqr_stream_prefetch #(
    parameter int WIDTH = 64
) (
    input logic clk,
    input logic rst_n,

    // RAM reads, data one cycle after the read
    output logic             fetch_room_o,
    input  logic             fetch_i,
    input  logic [WIDTH-1:0] fetch_data_i,

    // Head of the buffer
    output logic             head_valid_o,
    output logic [WIDTH-1:0] head_data_o,
    input  logic             pop_i
);

  localparam int DEPTH = 3;
  localparam int PTR_W = 2;
  localparam int COUNT_W = 2;
  localparam logic [PTR_W-1:0] LAST_ENTRY = PTR_W'(DEPTH - 1);
  localparam logic [COUNT_W:0] ROOM = (COUNT_W + 1)'(DEPTH);

  logic [  WIDTH-1:0] entry_q     [DEPTH];
  logic [  PTR_W-1:0] write_ptr_q;
  logic [  PTR_W-1:0] read_ptr_q;
  logic [COUNT_W-1:0] count_q;
  logic               pending_q;
  logic               pop_taken;

  // Grant a read from registered state only, so that the sink's ready never reaches the RAM
  // enables. The pop of this cycle is not counted, and the third entry keeps one beat per cycle.
  assign fetch_room_o = ({1'b0, count_q} + (COUNT_W + 1)'(pending_q)) < ROOM;
  assign head_valid_o = (count_q != '0);
  assign pop_taken = pop_i && head_valid_o;

  // Mark the read in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
    end else begin
      pending_q <= fetch_i;
    end
  end

  // Store arriving data
  always_ff @(posedge clk) begin
    if (pending_q) begin
      entry_q[write_ptr_q] <= fetch_data_i;
    end
  end

  // Advance pointers and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      if (pending_q) begin
        write_ptr_q <= (write_ptr_q == LAST_ENTRY) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop_taken) begin
        read_ptr_q <= (read_ptr_q == LAST_ENTRY) ? '0 : read_ptr_q + 1'b1;
      end
      if (pending_q != pop_taken) begin
        count_q <= pending_q ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

  assign head_data_o = entry_q[read_ptr_q];

endmodule
