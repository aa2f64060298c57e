// Record FIFO

module eqr_stream_fifo
  import eqr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic              builder_fifo_valid_i,
    input logic [AXIS_W-1:0] builder_fifo_beat_i,

    output logic              fifo_arb_valid_o,
    output logic [AXIS_W-1:0] fifo_arb_beat_o,
    output logic              fifo_arb_last_o,
    input  logic              arb_fifo_ready_i
);

  localparam int ADDR_W = $clog2(RECFIFO_DEPTH);
  localparam int BUFFER_DEPTH = 2;
  localparam logic [1:0] BUFFER_ROOM = 2'(BUFFER_DEPTH);

  typedef struct packed {
    logic              valid;
    logic              last;
    logic [AXIS_W-1:0] beat;
  } buffer_entry_t;

  logic          [  ADDR_W:0] write_ptr_q;
  logic          [  ADDR_W:0] read_ptr_q;
  logic          [  ADDR_W:0] ram_count;
  logic                       ram_empty;
  logic                       ram_read;
  logic          [AXIS_W-1:0] ram_read_beat;
  logic                       read_pending_q;
  logic                       read_last_q;

  buffer_entry_t              buffer_q       [BUFFER_DEPTH];
  buffer_entry_t              arriving;
  logic                       buffer_pop;
  logic          [       1:0] buffer_claimed;

  // Storage
  eqr_ram_2p #(
      .DEPTH(RECFIFO_DEPTH),
      .WIDTH(AXIS_W)
  ) u_ram (
      .clk      (clk),
      .wr_en_i  (builder_fifo_valid_i),
      .wr_addr_i(write_ptr_q[ADDR_W-1:0]),
      .wr_data_i(builder_fifo_beat_i),
      .rd_en_i  (ram_read),
      .rd_addr_i(read_ptr_q[ADDR_W-1:0]),
      .rd_data_o(ram_read_beat)
  );

  // Count words in the RAM
  assign ram_count = write_ptr_q - read_ptr_q;
  assign ram_empty = (ram_count == '0);

  // Prefetch while the buffer has room for the word in flight and one more
  assign buffer_pop = arb_fifo_ready_i && buffer_q[0].valid;
  assign buffer_claimed = 2'(buffer_q[0].valid) + 2'(buffer_q[1].valid) + 2'(read_pending_q) - 2'(buffer_pop);
  assign ram_read = !ram_empty && (buffer_claimed < BUFFER_ROOM);

  // Advance pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
    end else begin
      if (builder_fifo_valid_i) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (ram_read) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
    end
  end

  // Track the read in flight; records start on even addresses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending_q <= 1'b0;
      read_last_q    <= 1'b0;
    end else begin
      read_pending_q <= ram_read;
      if (ram_read) begin
        read_last_q <= read_ptr_q[0];
      end
    end
  end

  assign arriving = '{valid: read_pending_q, last: read_last_q, beat: ram_read_beat};

  // Fill the output buffer in order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_q[0] <= '0;
      buffer_q[1] <= '0;
    end else begin
      if (buffer_pop) begin
        if (buffer_q[1].valid) begin
          buffer_q[0] <= buffer_q[1];
          buffer_q[1] <= arriving;
        end else begin
          buffer_q[0] <= arriving;
        end
      end else if (!buffer_q[0].valid) begin
        buffer_q[0] <= arriving;
      end else if (!buffer_q[1].valid) begin
        buffer_q[1] <= arriving;
      end
    end
  end

  assign fifo_arb_valid_o = buffer_q[0].valid;
  assign fifo_arb_beat_o  = buffer_q[0].beat;
  assign fifo_arb_last_o  = buffer_q[0].last;

endmodule
