// Raw capture buffer and packetizer

module eqr_stream_capture
  import eqr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Capture tap from the front
    input cap_tap_t acq_stream_tap_s4_i,

    // Packet beats to the output arbiter
    output logic              capture_arb_valid_o,
    output logic [AXIS_W-1:0] capture_arb_beat_o,
    output logic              capture_arb_last_o,
    output logic              capture_arb_end_o,
    input  logic              arb_capture_ready_i,
    input  logic              arb_capture_done_i,

    // Dropped captures
    output logic capture_drop_o
);

  localparam int SAMPLE_W = $bits(raw_sample_t);
  localparam int HALF_W = AXIS_W / 2;
  localparam int ROW_FIELD_W = 9;
  localparam int BEATS_FIELD_W = 6;
  localparam int PACKET_ROWS_W = 4;
  localparam logic [PACKET_ROWS_W-1:0] PACKET_LAST_ROW = '1;
  localparam logic [LANES-1:0] FIRST_HALF_COLUMNS = 4'b0011;
  localparam logic [LANES-1:0] SECOND_HALF_COLUMNS = 4'b1100;

  typedef enum logic [1:0] {
    BUFFER_FREE  = 2'd0,
    BUFFER_WRITE = 2'd1,
    BUFFER_SEND  = 2'd2
  } buffer_state_e;

  typedef struct packed {
    logic              last;
    logic              window_end;
    logic [AXIS_W-1:0] beat;
  } beat_entry_t;

  // Map columns to lanes
  function automatic logic [1:0] group_lane(input logic [1:0] column, input logic [1:0] offset);
    return column + offset;
  endfunction

  function automatic logic lo_holds(input logic [1:0] lane, input logic [1:0] offset);
    return (offset == 2'd0) || (lane < offset);
  endfunction

  function automatic logic hi_holds(input logic [1:0] lane, input logic [1:0] offset);
    return (offset != 2'd0) && (lane >= offset);
  endfunction

  function automatic logic [HALF_W-1:0] half_beat(input raw_sample_t sample);
    return HALF_W'(sample);
  endfunction

  cap_group_t                        lo;
  cap_group_t                        hi;
  buffer_state_e                     state_q;
  logic                              buffer_free;
  logic                              lo_opens;
  logic                              hi_opens;
  logic                              lo_claim;
  logic                              hi_claim;
  logic                              lo_write;
  logic                              hi_write;
  logic                              writing_after_lo;
  logic                              free_after_lo;
  logic                              window_ends;
  logic                              send_start;
  logic          [       KIDX_W-1:0] end_row;
  logic          [       SHOT_W-1:0] shot_q;
  logic          [       KIDX_W-1:0] last_row_q;

  logic          [        LANES-1:0] column_write;
  logic          [       KIDX_W-1:0] column_row           [LANES];
  raw_sample_t                       column_sample        [LANES];
  logic          [        LANES-1:0] ram_write_s5;
  logic          [       KIDX_W-1:0] ram_row_s5           [LANES];
  raw_sample_t                       ram_sample_s5        [LANES];

  logic                              issue_active_q;
  logic                              issue_header_q;
  logic                              issue_half_q;
  logic          [       KIDX_W-1:0] issue_row_q;
  logic                              issue;
  logic                              issue_packet_end;
  logic                              issue_window_end;
  logic                              issue_final_packet;
  logic          [PACKET_ROWS_W-1:0] issue_rows_minus_one;
  logic          [       AXIS_W-1:0] issue_header;
  logic          [        LANES-1:0] ram_read;
  raw_sample_t                       ram_read_sample      [LANES];

  logic                              fetch_room;
  logic                              pending_header_q;
  logic                              pending_half_q;
  logic                              pending_last_q;
  logic                              pending_end_q;
  logic          [       AXIS_W-1:0] pending_beat_q;
  beat_entry_t                       arriving;
  beat_entry_t                       head;

  assign lo = acq_stream_tap_s4_i.lo;
  assign hi = acq_stream_tap_s4_i.hi;

  // Claim the buffer for a window that opens while it is free. The lo lanes come first in
  // sample time, so a window that ends there frees nothing for a window opening in the hi lanes.
  assign buffer_free = (state_q == BUFFER_FREE) || arb_capture_done_i;
  assign lo_opens = lo.valid && lo.first && lo.capture;
  assign hi_opens = hi.valid && hi.first && hi.capture;
  assign lo_claim = lo_opens && buffer_free;
  assign free_after_lo = buffer_free && !lo_claim;
  assign hi_claim = hi_opens && free_after_lo;

  // Write rows of the claimed window only
  assign lo_write = lo.valid && lo.capture && (lo_claim || (state_q == BUFFER_WRITE && !lo.first));
  assign writing_after_lo = lo_claim ? !lo.last : (state_q == BUFFER_WRITE && !(lo_write && lo.last));
  assign hi_write = hi.valid && hi.capture && (hi_claim || (writing_after_lo && !hi.first));
  assign window_ends = (lo_write && lo.last) || (hi_write && hi.last);
  assign end_row = (hi_write && hi.last) ? hi.row : lo.row;
  assign send_start = window_ends && (lo_claim || hi_claim || state_q == BUFFER_WRITE);

  // Count a window dropped whole
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_drop_o <= 1'b0;
    end else begin
      capture_drop_o <= (lo_opens && !lo_claim) || (hi_opens && !hi_claim);
    end
  end

  // Buffer ownership
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q    <= BUFFER_FREE;
      shot_q     <= '0;
      last_row_q <= '0;
    end else begin
      if (lo_claim) begin
        shot_q <= lo.shot;
      end else if (hi_claim) begin
        shot_q <= hi.shot;
      end

      if (window_ends) begin
        last_row_q <= end_row;
      end

      if (lo_claim || hi_claim) begin
        state_q <= window_ends ? BUFFER_SEND : BUFFER_WRITE;
      end else if (state_q == BUFFER_WRITE && window_ends) begin
        state_q <= BUFFER_SEND;
      end else if (state_q == BUFFER_SEND && arb_capture_done_i) begin
        state_q <= BUFFER_FREE;
      end
    end
  end

  // Route lanes to columns
  always_comb begin
    for (int column = 0; column < LANES; column++) begin
      logic [1:0] lo_lane;
      logic [1:0] hi_lane;
      logic       from_lo;
      logic       from_hi;
      lo_lane = group_lane(2'(column), lo.column);
      hi_lane = group_lane(2'(column), hi.column);
      from_lo = lo_write && lo_holds(lo_lane, lo.column);
      from_hi = hi_write && hi_holds(hi_lane, hi.column);
      column_write[column] = from_lo || from_hi;
      column_row[column] = from_lo ? lo.row : hi.row;
      column_sample[column] = from_lo ? acq_stream_tap_s4_i.sample[lo_lane]
          : acq_stream_tap_s4_i.sample[hi_lane];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_write_s5 <= '0;
      for (int column = 0; column < LANES; column++) begin
        ram_row_s5[column]    <= '0;
        ram_sample_s5[column] <= '0;
      end
    end else begin
      ram_write_s5 <= column_write;
      for (int column = 0; column < LANES; column++) begin
        if (column_write[column]) begin
          ram_row_s5[column]    <= column_row[column];
          ram_sample_s5[column] <= column_sample[column];
        end
      end
    end
  end

  // One RAM per column
  for (genvar column = 0; column < LANES; column++) begin : g_column
    eqr_ram_2p #(
        .DEPTH(MAX_WINDOW),
        .WIDTH(SAMPLE_W)
    ) u_ram (
        .clk      (clk),
        .wr_en_i  (ram_write_s5[column]),
        .wr_addr_i(ram_row_s5[column]),
        .wr_data_i(ram_sample_s5[column]),
        .rd_en_i  (ram_read[column]),
        .rd_addr_i(issue_row_q),
        .rd_data_o(ram_read_sample[column])
    );
  end

  // Issue one beat per cycle while the prefetch buffer has room
  assign issue = issue_active_q && fetch_room;

  assign issue_window_end = issue_half_q && (issue_row_q == last_row_q);
  assign issue_packet_end = issue_half_q
      && (issue_window_end || issue_row_q[PACKET_ROWS_W-1:0] == PACKET_LAST_ROW);
  assign ram_read = (issue && !issue_header_q)
      ? (issue_half_q ? SECOND_HALF_COLUMNS : FIRST_HALF_COLUMNS) : '0;

  // Build the packet header
  assign issue_final_packet = issue_row_q[KIDX_W-1:PACKET_ROWS_W]
      == last_row_q[KIDX_W-1:PACKET_ROWS_W];
  assign issue_rows_minus_one = issue_final_packet ? last_row_q[PACKET_ROWS_W-1:0]
      : PACKET_LAST_ROW;

  always_comb begin
    issue_header        = '0;
    issue_header[3:0]   = BEAT_CAPTURE;
    issue_header[7]     = issue_final_packet;
    issue_header[23:8]  = shot_q;
    issue_header[32:24] = ROW_FIELD_W'(issue_row_q);
    issue_header[38:33] = BEATS_FIELD_W'({issue_rows_minus_one, 1'b1});
  end

  // Walk rows and halves
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_active_q <= 1'b0;
      issue_header_q <= 1'b0;
      issue_half_q   <= 1'b0;
      issue_row_q    <= '0;
    end else if (send_start) begin
      issue_active_q <= 1'b1;
      issue_header_q <= 1'b1;
      issue_half_q   <= 1'b0;
      issue_row_q    <= '0;
    end else if (issue) begin
      if (issue_header_q) begin
        issue_header_q <= 1'b0;
      end else if (!issue_half_q) begin
        issue_half_q <= 1'b1;
      end else begin
        issue_half_q <= 1'b0;
        if (issue_window_end) begin
          issue_active_q <= 1'b0;
        end else begin
          issue_row_q    <= issue_row_q + KIDX_W'(1'b1);
          issue_header_q <= issue_packet_end;
        end
      end
    end
  end

  // Hold the beat in flight through the RAM read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_header_q <= 1'b0;
      pending_half_q   <= 1'b0;
      pending_last_q   <= 1'b0;
      pending_end_q    <= 1'b0;
      pending_beat_q   <= '0;
    end else begin
      if (issue) begin
        pending_header_q <= issue_header_q;
        pending_half_q   <= issue_half_q;
        pending_last_q   <= !issue_header_q && issue_packet_end;
        pending_end_q    <= !issue_header_q && issue_window_end;
      end
      if (issue && issue_header_q) begin
        pending_beat_q <= issue_header;
      end
    end
  end

  // Pair two columns of one row into a data beat
  always_comb begin
    arriving.last       = pending_last_q;
    arriving.window_end = pending_end_q;
    if (pending_header_q) begin
      arriving.beat = pending_beat_q;
    end else if (pending_half_q) begin
      arriving.beat = {half_beat(ram_read_sample[3]), half_beat(ram_read_sample[2])};
    end else begin
      arriving.beat = {half_beat(ram_read_sample[1]), half_beat(ram_read_sample[0])};
    end
  end

  // Prefetch ahead of the arbiter
  eqr_stream_prefetch #(
      .WIDTH($bits(beat_entry_t))
  ) u_prefetch (
      .clk         (clk),
      .rst_n       (rst_n),
      .fetch_room_o(fetch_room),
      .fetch_i     (issue),
      .fetch_data_i(arriving),
      .head_valid_o(capture_arb_valid_o),
      .head_data_o (head),
      .pop_i       (arb_capture_ready_i)
  );

  assign capture_arb_beat_o = head.beat;
  assign capture_arb_last_o = head.last;
  assign capture_arb_end_o  = head.window_end;

endmodule
