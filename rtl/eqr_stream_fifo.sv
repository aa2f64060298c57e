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

  typedef struct packed {
    logic              last;
    logic [AXIS_W-1:0] beat;
  } fifo_entry_t;

  logic        [  ADDR_W:0] write_ptr_q;
  logic        [  ADDR_W:0] read_ptr_q;
  logic        [  ADDR_W:0] ram_count;
  logic                     ram_empty;
  logic                     fetch_room;
  logic                     ram_read;
  logic        [AXIS_W-1:0] ram_read_beat;
  logic                     read_last_q;
  fifo_entry_t              arriving;
  fifo_entry_t              head;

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
  assign ram_read  = !ram_empty && fetch_room;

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

  // Mark the second beat of each record, which starts on an even address
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_last_q <= 1'b0;
    end else if (ram_read) begin
      read_last_q <= read_ptr_q[0];
    end
  end

  assign arriving = '{last: read_last_q, beat: ram_read_beat};

  // Prefetch ahead of the arbiter
  eqr_stream_prefetch #(
      .WIDTH($bits(fifo_entry_t))
  ) u_prefetch (
      .clk         (clk),
      .rst_n       (rst_n),
      .fetch_room_o(fetch_room),
      .fetch_i     (ram_read),
      .fetch_data_i(arriving),
      .head_valid_o(fifo_arb_valid_o),
      .head_data_o (head),
      .pop_i       (arb_fifo_ready_i)
  );

  assign fifo_arb_beat_o = head.beat;
  assign fifo_arb_last_o = head.last;

endmodule
