// Link netlist testbench

`timescale 1ns / 1ps

module eqr_link_netlist_tb;
  import eqr_pkg::*;

  localparam int RESET_CYCLES = 4;
  localparam int KNOWN_CYCLES = 32;
  localparam int TX_FRAMES = 40;
  localparam int LAST_PORT = PEER_PORTS - 1;
  localparam int MAX_DELAY = 7;

  // New timebase of the jump test, close enough to the wrap that the first ports floor at 0
  localparam logic [TS_W-1:0] JUMP_TS = {TS_W{1'b1}} - TS_W'(8);
  localparam int JUMP_CYCLES = 2 * MAX_DELAY;

  logic                                      clk;
  logic                                      rst_n;
  logic        [      TS_W-1:0]              ts;
  logic        [PEER_PORTS-1:0]              peer_enable;
  peer_delay_t [PEER_PORTS-1:0]              peer_delay;
  logic                                      timebase_jump;
  link_send_t                                send;
  peer_frame_t [PEER_PORTS-1:0]              head;
  logic        [PEER_PORTS-1:0]              pop;
  err_inc_t                                  errors;
  logic                                      tx_valid;
  logic        [   FRAME_W-1:0]              tx_data;
  logic        [PEER_PORTS-1:0]              rx_valid;
  logic        [PEER_PORTS-1:0][FRAME_W-1:0] rx_data;

  int                                        failures;
  int                                        checks;
  int                                        stimulus_failures;
  int                                        stimulus_checks;
  int                                        crc_count;
  int                                        lost_count;
  int                                        overflow_count;
  int                                        counting;
  bit                                        ts_load;
  logic        [      TS_W-1:0]              ts_load_value;

  // Expected transmit frames
  logic        [   FRAME_W-1:0]              tx_expected       [TX_FRAMES];
  int                                        tx_sent;
  int                                        tx_seen;

  // Port names as in the netlist, where structs are flat vectors
  eqr_link u_link (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ts_i                  (ts),
      .host_link_peer_en_i   (peer_enable),
      .host_link_peer_delay_i(peer_delay),
      .acq_link_tb_jump_i    (timebase_jump),
      .seq_link_send_i       (send),
      .link_seq_head_o       (head),
      .seq_link_pop_i        (pop),
      .link_err_o            (errors),
      .link_tx_valid_o       (tx_valid),
      .link_tx_data_o        (tx_data),
      .link_rx_valid_i       (rx_valid),
      .link_rx_data_i        (rx_data)
  );

  initial begin
    clk = 1'b0;
    forever #6.25 clk = !clk;
  end

  // CRC-8, polynomial 0x2F, MSB first, initial value 0xFF, no final XOR
  function automatic logic [7:0] frame_crc(input logic [7:0] data);
    logic [7:0] crc;
    logic       feedback;
    crc = 8'hFF;
    for (int bit_index = 7; bit_index >= 0; bit_index--) begin
      feedback = crc[7] ^ data[bit_index];
      crc = {crc[6:0], 1'b0};
      if (feedback) crc = crc ^ 8'h2F;
    end
    return crc;
  endfunction

  function automatic logic [FRAME_W-1:0] make_frame(input int seq, input int state,
                                                    input bit flagged);
    logic [7:0] upper;
    upper = {4'(seq), 2'(state), flagged, 1'b0};
    return {upper, frame_crc(upper)};
  endfunction

  task automatic idle_send();
    send.valid   = 1'b0;
    send.state   = 2'bxx;
    send.flagged = 1'bx;
  endtask

  task automatic check(input bit condition, input string what);
    checks++;
    if (!condition) begin
      failures++;
      $display("netlist: eqr_link FAIL at %0t: %s", $time, what);
    end
  endtask

  // Count a check of the stimulus apart from the design checks
  task automatic check_stimulus(input bit condition, input string what);
    stimulus_checks++;
    if (!condition) begin
      stimulus_failures++;
      $display("netlist: eqr_link STIMULUS FAIL at %0t: %s", $time, what);
    end
  endtask

  // Sum error increments
  always @(posedge clk) begin
    if (counting) begin
      crc_count      <= crc_count + int'(errors.crc);
      lost_count     <= lost_count + int'(errors.lost_frames);
      overflow_count <= overflow_count + int'(errors.queue_overflow);
    end
  end

  // Compare transmitted frames in order
  always @(posedge clk) begin
    if (counting && tx_valid === 1'b1) begin
      if (tx_seen >= tx_sent) begin
        check(1'b0, "a frame left without a SEND");
      end else begin
        check(tx_data === tx_expected[tx_seen], $sformatf(
              "transmit frame %0d is %h, expected %h", tx_seen, tx_data, tx_expected[tx_seen]));
      end
      tx_seen <= tx_seen + 1;
    end
  end

  // Port cycle timestamp minus the port's delay, or 0 below the delay
  function automatic logic [TS_W-1:0] arrival_time(input logic [TS_W-1:0] stamp,
                                                   input peer_delay_t delay);
    return (stamp < TS_W'(delay)) ? '0 : stamp - TS_W'(delay);
  endfunction

  // Put one frame on a receive port for one cycle
  task automatic receive(input int port, input logic [FRAME_W-1:0] frame,
                         output logic [TS_W-1:0] arrival);
    @(negedge clk);
    rx_valid[port] = 1'b1;
    rx_data[port]  = frame;
    arrival        = arrival_time(ts, peer_delay[port]);
    @(negedge clk);
    rx_valid[port] = 1'b0;
    rx_data[port]  = 'x;
  endtask

  // Wait at most two cycles for the queue head, compare it, then pop it
  task automatic expect_head(input int port, input int seq, input int state, input bit flagged,
                             input bit loss, input bit crc_mark, input logic [TS_W-1:0] arrival);
    int waited;
    waited = 0;
    while (head[port].valid !== 1'b1 && waited < 2) begin
      @(negedge clk);
      waited++;
    end
    check(head[port].valid === 1'b1, $sformatf(
          "port %0d frame %0d never reached the queue head", port, seq));
    if (head[port].valid === 1'b1) begin
      check(head[port].seq === 4'(seq), $sformatf(
            "port %0d head sequence %0d, expected %0d", port, head[port].seq, seq));
      check(head[port].state === 2'(state) && head[port].flagged === flagged, $sformatf(
            "port %0d frame %0d state or flagged bit wrong", port, seq));
      check(head[port].loss === loss && head[port].crc_mark === crc_mark, $sformatf(
            "port %0d frame %0d marks loss %b crc %b, expected %b %b",
            port,
            seq,
            head[port].loss,
            head[port].crc_mark,
            loss,
            crc_mark
            ));
      check(head[port].arrival === arrival, $sformatf(
            "port %0d frame %0d arrival %0d, expected %0d", port, seq, head[port].arrival, arrival
            ));
      pop[port] = 1'b1;
      @(negedge clk);
      pop[port] = 1'b0;
    end
  endtask

  // Change a port's delay while the port is disabled, as the host allows
  task automatic set_delay(input int port, input int delay);
    @(negedge clk);
    peer_enable[port] = 1'b0;
    repeat (2) @(negedge clk);
    peer_delay[port] = PEER_DELAY_W'(delay);
    @(negedge clk);
    peer_enable[port] = 1'b1;
    repeat (2) @(negedge clk);
  endtask

  task automatic expect_empty(input int port, input string when);
    check(head[port].valid === 1'b0, $sformatf("port %0d queue not empty %s", port, when));
  endtask

  // Check every control output for unknown bits
  task automatic check_known(input string when);
    check(!$isunknown(tx_valid), {"link_tx_valid_o unknown ", when});
    check(!$isunknown(errors), {"link_err_o unknown ", when});
    for (int port = 0; port < PEER_PORTS; port++) begin
      peer_frame_t frame;
      frame = head[port];
      check(!$isunknown(frame.valid), $sformatf("head %0d valid unknown %s", port, when));
    end
  endtask

  initial begin
    logic [TS_W-1:0] arrival;
    logic [TS_W-1:0] arrival_last;
    logic [TS_W-1:0] arrival_base [PEER_PORTS];
    logic [TS_W-1:0] arrival_next [PEER_PORTS];
    int              crc_before;
    int              lost_before;
    int              floored;

    failures = 0;
    checks = 0;
    stimulus_failures = 0;
    stimulus_checks = 0;
    crc_count = 0;
    lost_count = 0;
    overflow_count = 0;
    counting = 0;
    tx_sent = 0;
    tx_seen = 0;
    ts_load = 1'b0;
    floored = 0;

    // Hold reset with data inputs unknown and every register at X
    $display("netlist: eqr_link reset from X, %0d peer ports", PEER_PORTS);
    rst_n = 1'b0;
    ts = 'x;
    peer_enable = '0;
    for (int port = 0; port < PEER_PORTS; port++) begin
      peer_delay[port] = PEER_DELAY_W'(MAX_DELAY - port % MAX_DELAY);
    end
    timebase_jump = 1'b0;
    idle_send();
    pop = '0;
    rx_valid = '0;
    rx_data = 'x;
    repeat (RESET_CYCLES) @(negedge clk);
    check_known("in reset");

    // Leave reset and watch the control outputs
    rst_n = 1'b1;
    for (int cycle = 0; cycle < KNOWN_CYCLES; cycle++) begin
      @(negedge clk);
      check_known($sformatf("in cycle %0d after reset", cycle));
    end
    $display("netlist: eqr_link control outputs checked for %0d cycles after reset, %0d failures",
             KNOWN_CYCLES, failures);

    // Run the timestamp from here on, with a load for the jump test
    ts = '0;
    fork
      forever begin
        @(posedge clk);
        #1;
        if (ts_load) begin
          ts = ts_load_value;
          ts_load = 1'b0;
        end else begin
          ts = ts + 1'b1;
        end
      end
    join_none
    counting = 1;

    // Send frames, some back to back
    $display("netlist: eqr_link sending %0d frames", TX_FRAMES);
    for (int frame = 0; frame < TX_FRAMES; frame++) begin
      @(negedge clk);
      send.valid = 1'b1;
      send.state = 2'($urandom_range(3));
      send.flagged = 1'($urandom_range(1));
      tx_expected[frame] = make_frame(frame % 16, send.state, send.flagged);
      tx_sent = frame + 1;
      if (frame % 3 == 2) begin
        @(negedge clk);
        idle_send();
      end
    end
    @(negedge clk);
    idle_send();
    repeat (4) @(negedge clk);
    check(tx_seen == TX_FRAMES, $sformatf("%0d of %0d frames transmitted", tx_seen, TX_FRAMES));

    // Receive on the first and last port
    $display("netlist: eqr_link receiving on ports 0 and %0d", LAST_PORT);
    peer_enable = '1;
    repeat (2) @(negedge clk);
    for (int port = 0; port <= LAST_PORT; port += (LAST_PORT > 0) ? LAST_PORT : 1) begin
      // First frame sets the base
      receive(port, make_frame(9, 1, 0), arrival);
      expect_head(port, 9, 1, 0, 0, 0, arrival);

      // In sequence
      receive(port, make_frame(10, 2, 1), arrival);
      expect_head(port, 10, 2, 1, 0, 0, arrival);

      // Bad CRC drops frame 11; frame 12 counts it lost and carries both marks
      receive(port, make_frame(11, 0, 0) ^ 16'h0001, arrival);
      receive(port, make_frame(12, 3, 0), arrival);
      expect_head(port, 12, 3, 0, 1, 1, arrival);

      // Gap of two frames, with the sequence wrapping
      receive(port, make_frame(15, 0, 0), arrival_last);
      receive(port, make_frame(0, 1, 1), arrival);
      expect_head(port, 15, 0, 0, 1, 0, arrival_last);
      expect_head(port, 0, 1, 1, 0, 0, arrival);
    end

    // Fill the queue of port 0 and overflow it once
    $display("netlist: eqr_link filling the port 0 queue");
    for (int frame = 1; frame <= RXQ_DEPTH + 1; frame++) begin
      receive(0, make_frame(frame, 0, 0), arrival);
      if (frame == 1) arrival_last = arrival;
    end

    // Let the last frame reach the full queue before the first pop
    repeat (2) @(negedge clk);
    expect_head(0, 1, 0, 0, 0, 0, arrival_last);
    for (int frame = 2; frame <= RXQ_DEPTH; frame++) begin
      pop[0] = 1'b1;
      @(negedge clk);
      pop[0] = 1'b0;
    end

    // The dropped frame set the sequence, so the next one counts nothing lost but is marked
    receive(0, make_frame(RXQ_DEPTH + 2, 2, 0), arrival);
    expect_head(0, RXQ_DEPTH + 2, 2, 0, 1, 0, arrival);
    repeat (4) @(negedge clk);

    // Error counts from both ports
    check(crc_count == ((LAST_PORT > 0) ? 2 : 1), $sformatf("%0d CRC errors counted", crc_count));
    check(lost_count == ((LAST_PORT > 0) ? 6 : 3), $sformatf("%0d lost frames counted", lost_count
          ));
    check(overflow_count == 1, $sformatf("%0d queue overflows counted", overflow_count));

    // Move port 0 to a short delay and back
    $display("netlist: eqr_link changing the port 0 delay");
    set_delay(0, 2);
    receive(0, make_frame(4, 1, 0), arrival);
    expect_head(0, 4, 1, 0, 0, 0, arrival);
    set_delay(0, MAX_DELAY);
    receive(0, make_frame(4, 2, 1), arrival);
    expect_head(0, 4, 2, 1, 0, 0, arrival);
    expect_empty(0, "after the delay change");

    // Jump cycle J takes the new timebase, and the jump reaches the link in J + 2
    $display("netlist: eqr_link timebase jump with delays %0d down to %0d", peer_delay[0],
             peer_delay[LAST_PORT]);
    crc_before  = crc_count;
    lost_before = lost_count;
    @(negedge clk);
    ts_load_value = JUMP_TS;
    ts_load = 1'b1;
    for (int cycle = 0; cycle <= JUMP_CYCLES; cycle++) begin
      @(negedge clk);
      timebase_jump = cycle == 2;
      rx_valid = '0;
      rx_data = 'x;

      // Port 0 before the jump is checked against the old base and emptied
      if (cycle == 0) begin
        rx_valid[0] = 1'b1;
        rx_data[0]  = make_frame(7, 3, 0);
      end
      if (cycle == 1) begin
        rx_valid[0] = 1'b1;
        rx_data[0]  = make_frame(8, 3, 0) ^ 16'h0080;
      end

      // Last ignored cycles of each port, then the frames that set the new base
      for (int port = 0; port < PEER_PORTS; port++) begin
        int last_ignored;
        last_ignored = 4 + int'(peer_delay[port]);
        if (cycle == last_ignored - 1) begin
          rx_valid[port] = 1'b1;
          rx_data[port]  = make_frame(9, 1, 0);
        end else if (cycle == last_ignored) begin
          rx_valid[port] = 1'b1;
          rx_data[port]  = make_frame(10, 1, 0) ^ 16'h0001;
        end else if (cycle == last_ignored + 1) begin
          rx_valid[port] = 1'b1;
          rx_data[port] = make_frame(12, 2, 0);
          arrival_base[port] = arrival_time(ts, peer_delay[port]);
          floored += int'(ts < TS_W'(peer_delay[port]));
        end else if (cycle == last_ignored + 2) begin
          rx_valid[port] = 1'b1;
          rx_data[port] = make_frame(13, 0, 1);
          arrival_next[port] = arrival_time(ts, peer_delay[port]);
        end
      end
    end
    @(negedge clk);
    timebase_jump = 1'b0;
    rx_valid = '0;
    rx_data = 'x;
    check_stimulus(floored > 0, "no frame of the jump test arrived below its port's delay");

    // Only the two frames after the ignored cycles are queued, neither marked
    repeat (2) @(negedge clk);
    for (int port = 0; port < PEER_PORTS; port++) begin
      expect_head(port, 12, 2, 0, 0, 0, arrival_base[port]);
      expect_head(port, 13, 0, 1, 0, 0, arrival_next[port]);
      expect_empty(port, "after the jump test");
    end
    repeat (2) @(negedge clk);
    check(crc_count == crc_before, $sformatf(
          "%0d CRC errors counted in the ignored cycles", crc_count - crc_before));
    check(lost_count == lost_before + 2, $sformatf(
          "%0d frames counted lost across the jump, expected 2 before it", lost_count - lost_before
          ));
    check(overflow_count == 1, $sformatf("%0d queue overflows counted", overflow_count));
    counting = 0;

    if (failures == 0 && stimulus_failures == 0) begin
      $display("netlist: eqr_link PASSED, %0d design checks, %0d stimulus checks", checks,
               stimulus_checks);
    end else begin
      $display("netlist: eqr_link FAILED, %0d of %0d design checks, %0d of %0d stimulus checks",
               failures, checks, stimulus_failures, stimulus_checks);
    end
    $finish;
  end

  // Watchdog
  initial begin
    #1ms;
    $display("netlist: eqr_link FAILED, watchdog expired");
    $finish;
  end

endmodule
