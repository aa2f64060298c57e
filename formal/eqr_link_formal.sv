// Link receive queue proof harness

module eqr_link_formal
  import eqr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                      host_link_peer_en_i,
    input peer_delay_t               host_link_peer_delay_i,
    input logic                      acq_link_tb_jump_i,
    input link_send_t                seq_link_send_i,
    input logic                      seq_link_pop_i,
    input logic                      link_rx_valid_i,
    input logic        [FRAME_W-1:0] link_rx_data_i,
    input logic                      watch_pick_i
);

  localparam int POS_W = $clog2(RXQ_DEPTH);
  localparam int COUNT_W = $clog2(RXQ_DEPTH + 1);
  localparam logic [COUNT_W-1:0] QUEUE_FULL = RXQ_DEPTH[COUNT_W-1:0];
  localparam int IGNORE_CYCLES = 4;
  localparam int DELAY_MAX = 2 ** PEER_DELAY_W - 1;

  logic        [   TS_W-1:0] ts_q;
  peer_frame_t               head;
  err_inc_t                  link_err;
  logic                      tx_valid;
  logic        [FRAME_W-1:0] tx_data;

  eqr_link u_link (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ts_i                  (ts_q),
      .host_link_peer_en_i   (host_link_peer_en_i),
      .host_link_peer_delay_i(host_link_peer_delay_i),
      .acq_link_tb_jump_i    (acq_link_tb_jump_i),
      .seq_link_send_i       (seq_link_send_i),
      .link_seq_head_o       (head),
      .seq_link_pop_i        (seq_link_pop_i),
      .link_err_o            (link_err),
      .link_tx_valid_o       (tx_valid),
      .link_tx_data_o        (tx_data),
      .link_rx_valid_i       (link_rx_valid_i),
      .link_rx_data_i        (link_rx_data_i)
  );

  // CRC-8, byte folded into the register first
  function automatic logic [7:0] frame_crc(input logic [7:0] data);
    logic [7:0] value;
    value = 8'hFF ^ data;
    for (int step = 0; step < 8; step++) begin
      value = value[7] ? ({value[6:0], 1'b0} ^ 8'h2F) : {value[6:0], 1'b0};
    end
    return value;
  endfunction

  // Start in reset
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_n);
    end
  end

  // Advance the timestamp by one every cycle from any start value
  always_ff @(posedge clk) begin
    ts_q <= ts_q + 1'b1;
  end

  // Register the port as the spec times it
  logic                      port_valid_q;
  logic        [FRAME_W-1:0] port_frame_q;
  logic        [   TS_W-1:0] port_time_q;
  peer_delay_t               port_delay_q;
  logic        [   TS_W-1:0] port_arrival;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_valid_q <= 1'b0;
      port_frame_q <= '0;
      port_time_q  <= '0;
      port_delay_q <= '0;
    end else begin
      port_valid_q <= link_rx_valid_i && host_link_peer_en_i;
      port_frame_q <= link_rx_data_i;
      port_time_q  <= ts_q;
      port_delay_q <= host_link_peer_delay_i;
    end
  end

  // Take the delay off the port time, down to 0
  assign port_arrival = (port_time_q < TS_W'(port_delay_q)) ? '0 : port_time_q - TS_W'(port_delay_q);

  // Mark jumps as the link sees them, two cycles after the jump cycle
  // The last release cycle counts as a jump cycle, so its mark falls in the second cycle after
  // reset.
  logic live_q;
  logic settled_q;
  logic release_jump;
  logic jump_mark;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q    <= 1'b0;
      settled_q <= 1'b0;
    end else begin
      live_q    <= 1'b1;
      settled_q <= live_q;
    end
  end

  assign release_jump = live_q && !settled_q;
  assign jump_mark = acq_link_tb_jump_i || release_jump;

  // Keep the marks of the cycles that the longest delay can still ignore
  // Bit i holds the mark of i + 1 cycles ago. The frame being checked was on the port k cycles
  // after the jump cycle of a mark k - 1 cycles ago, and is ignored when k is at most 4 + D.
  localparam int JUMP_HISTORY = IGNORE_CYCLES - 1 + DELAY_MAX;

  logic [JUMP_HISTORY-1:0] jump_history_q;
  logic [JUMP_HISTORY-1:0] ignore_reach;
  logic                    history_ignore;
  logic                    ignored;
  logic                    jump_window;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jump_history_q <= '0;
    end else begin
      jump_history_q <= {jump_history_q[JUMP_HISTORY-2:0], jump_mark};
    end
  end

  always_comb begin
    for (int i = 0; i < JUMP_HISTORY; i++) begin
      ignore_reach[i] = (i + 2 <= IGNORE_CYCLES + 32'(port_delay_q));
    end
  end

  assign history_ignore = (jump_history_q & ignore_reach) != '0;
  assign ignored = jump_mark || history_ignore;

  // Mark the first four check cycles, which every delay ignores
  assign jump_window = jump_mark || (jump_history_q[IGNORE_CYCLES-2:0] != '0);

  // Classify the frame
  logic                 taken;
  logic                 good;
  logic                 crc_bad;
  logic [LINKSEQ_W-1:0] frame_seq;
  logic                 flush;
  logic                 pop;
  logic                 room;
  logic                 push;
  logic                 mark_loss;
  logic                 mark_crc;

  logic                 base_q;
  logic [LINKSEQ_W-1:0] last_seq_q;
  logic                 crc_pending_q;
  logic                 loss_pending_q;
  logic [  COUNT_W-1:0] count_q;

  assign taken = port_valid_q && host_link_peer_en_i && !ignored;
  assign good = taken && (frame_crc(port_frame_q[15:8]) == port_frame_q[7:0]);
  assign crc_bad = taken && !good;
  assign frame_seq = port_frame_q[15:12];
  assign flush = acq_link_tb_jump_i || !host_link_peer_en_i;
  assign pop = seq_link_pop_i && (count_q != '0) && !flush;
  assign room = flush || pop || (count_q != QUEUE_FULL);
  assign push = good && room;
  assign mark_loss = base_q && (loss_pending_q || (frame_seq != last_seq_q + 1'b1));
  assign mark_crc = crc_pending_q;

  // Follow the base, pending marks and occupancy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_q         <= 1'b0;
      last_seq_q     <= '0;
      crc_pending_q  <= 1'b0;
      loss_pending_q <= 1'b0;
      count_q        <= '0;
    end else begin
      if (flush) begin
        base_q         <= 1'b0;
        crc_pending_q  <= 1'b0;
        loss_pending_q <= 1'b0;
      end else if (good) begin
        base_q     <= 1'b1;
        last_seq_q <= frame_seq;
        if (push) begin
          crc_pending_q  <= 1'b0;
          loss_pending_q <= 1'b0;
        end else begin
          crc_pending_q  <= mark_crc;
          loss_pending_q <= 1'b1;
        end
      end else if (crc_bad) begin
        crc_pending_q <= 1'b1;
      end

      if (flush) begin
        count_q <= COUNT_W'(push);
      end else begin
        count_q <= count_q + COUNT_W'(push) - COUNT_W'(pop);
      end
    end
  end

  // Follow the watched frame through the queue
  logic                 watch_in_q;
  logic [    POS_W-1:0] watch_pos_q;
  logic [     TS_W-1:0] watch_time_q;
  logic [LINKSEQ_W-1:0] watch_seq_q;
  logic [          2:0] watch_payload_q;
  logic                 watch_loss_q;
  logic                 watch_crc_q;
  logic                 watch_push;

  assign watch_push = push && watch_pick_i && !watch_in_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_in_q      <= 1'b0;
      watch_pos_q     <= '0;
      watch_time_q    <= '0;
      watch_seq_q     <= '0;
      watch_payload_q <= '0;
      watch_loss_q    <= 1'b0;
      watch_crc_q     <= 1'b0;
    end else if (watch_push) begin
      watch_in_q      <= 1'b1;
      watch_pos_q     <= flush ? '0 : POS_W'(count_q - COUNT_W'(pop));
      watch_time_q    <= port_arrival;
      watch_seq_q     <= frame_seq;
      watch_payload_q <= port_frame_q[11:9];
      watch_loss_q    <= mark_loss;
      watch_crc_q     <= mark_crc;
    end else if (flush) begin
      watch_in_q <= 1'b0;
    end else if (pop && watch_in_q) begin
      if (watch_pos_q == '0) begin
        watch_in_q <= 1'b0;
      end else begin
        watch_pos_q <= watch_pos_q - 1'b1;
      end
    end
  end

  // Note a frame that enters an empty queue
  logic into_empty;
  logic into_empty_q;
  logic [TS_W-1:0] into_empty_time_q;

  assign into_empty = push && (flush || (count_q == COUNT_W'(pop)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      into_empty_q      <= 1'b0;
      into_empty_time_q <= '0;
    end else begin
      into_empty_q      <= into_empty;
      into_empty_time_q <= port_arrival;
    end
  end

  // Count the reference's link errors a cycle later, as the link does
  logic [LINKSEQ_W-1:0] lost;
  logic                 crc_error_q;
  logic [LINKSEQ_W-1:0] lost_q;
  logic                 overflow_q;

  assign lost = (good && base_q) ? frame_seq - last_seq_q - 1'b1 : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_error_q <= 1'b0;
      lost_q      <= '0;
      overflow_q  <= 1'b0;
    end else begin
      crc_error_q <= crc_bad;
      lost_q      <= lost;
      overflow_q  <= good && !room;
    end
  end

  // Note a check cycle inside the jump window
  logic jump_window_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jump_window_q <= 1'b0;
    end else begin
      jump_window_q <= jump_window;
    end
  end

  // Check the head against the reference queue
  always_comb begin
    if (rst_n) begin
      head_valid_as_occupancy : assert (head.valid == (count_q != '0));
      frame_at_head_in_arrival_order :
      assert (!(watch_in_q && (watch_pos_q == '0))
          || (head.valid && (head.arrival == watch_time_q) && (head.seq == watch_seq_q)
          && ({head.state, head.flagged} == watch_payload_q)));
      drop_marks_next_frame :
      assert (!(watch_in_q && (watch_pos_q == '0))
          || ((head.loss == watch_loss_q) && (head.crc_mark == watch_crc_q)));
      visible_two_cycles_after_port :
      assert (!into_empty_q || (head.valid && (head.arrival == into_empty_time_q)));
      errors_as_reference :
      assert ((link_err.crc == ERR_INC_W'(crc_error_q))
          && (link_err.lost_frames == ERR_INC_W'(lost_q))
          && (link_err.queue_overflow == ERR_INC_W'(overflow_q)));
      jump_window_takes_nothing :
      assert (!jump_window_q || (!head.valid
          && (link_err.crc == '0) && (link_err.lost_frames == '0)
          && (link_err.queue_overflow == '0) && !u_link.gen_rx.gen_port[0].base_valid_q
          && !u_link.gen_rx.gen_port[0].crc_pending_q
          && !u_link.gen_rx.gen_port[0].loss_pending_q));
    end
  end

  // Tie the reference state to the port state, so that induction closes
  localparam int AGE_W = $clog2(IGNORE_CYCLES + DELAY_MAX + 1);

  logic [POS_W-1:0] watch_index;
  logic [AGE_W-1:0] jump_age;

  assign watch_index = u_link.gen_rx.gen_port[0].read_ptr_q + watch_pos_q;

  // Count from the latest mark to the port cycle being checked, saturating at 4 + 7
  always_comb begin
    jump_age = AGE_W'(IGNORE_CYCLES + DELAY_MAX);
    for (int i = JUMP_HISTORY - 1; i >= 0; i--) begin
      if (jump_history_q[i]) begin
        jump_age = AGE_W'(i + 2);
      end
    end
    if (!settled_q) begin
      jump_age = AGE_W'(live_q);
    end
  end

  always_comb begin
    if (rst_n) begin
      helper_count :
      assert ((u_link.gen_rx.gen_port[0].count_q == count_q) && (count_q <= QUEUE_FULL));
      helper_pointers :
      assert (POS_W'(u_link.gen_rx.gen_port[0].write_ptr_q
          - u_link.gen_rx.gen_port[0].read_ptr_q) == POS_W'(count_q));
      helper_port :
      assert ((u_link.gen_rx.gen_port[0].in_valid_q == port_valid_q)
          && (!port_valid_q || ((u_link.gen_rx.gen_port[0].in_frame_q == port_frame_q)
          && (u_link.gen_rx.gen_port[0].in_delay_q == port_delay_q)))
          && (u_link.gen_rx.port_ts_q == port_time_q));
      helper_base :
      assert ((u_link.gen_rx.gen_port[0].base_valid_q == base_q)
          && (u_link.gen_rx.gen_port[0].crc_pending_q == crc_pending_q)
          && (u_link.gen_rx.gen_port[0].loss_pending_q == loss_pending_q)
          && (!base_q || (u_link.gen_rx.gen_port[0].last_seq_q == last_seq_q)));
      helper_ignore : assert (u_link.gen_rx.jump_age_q == jump_age);
      helper_port_ignore :
      assert (!port_valid_q || acq_link_tb_jump_i
          || (u_link.gen_rx.gen_port[0].in_ignore_q == (release_jump || history_ignore)));
      helper_watch :
      assert (!watch_in_q || ((32'(watch_pos_q) < 32'(count_q))
          && (u_link.gen_rx.gen_port[0].entry_q[watch_index].arrival == watch_time_q)
          && (u_link.gen_rx.gen_port[0].entry_q[watch_index].seq == watch_seq_q)
          && ({u_link.gen_rx.gen_port[0].entry_q[watch_index].state,
               u_link.gen_rx.gen_port[0].entry_q[watch_index].flagged} == watch_payload_q)
          && (u_link.gen_rx.gen_port[0].entry_q[watch_index].loss == watch_loss_q)
          && (u_link.gen_rx.gen_port[0].entry_q[watch_index].crc_mark == watch_crc_q)));
    end
  end

endmodule
