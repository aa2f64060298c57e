// Result link

module eqr_link
  import eqr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Timebase and control
    input logic        [      TS_W-1:0] ts_i,
    input logic        [PEER_PORTS-1:0] host_link_peer_en_i,
    input peer_delay_t [PEER_PORTS-1:0] host_link_peer_delay_i,
    input logic                         acq_link_tb_jump_i,

    // Frames from and to the sequencer
    input  link_send_t                   seq_link_send_i,
    output peer_frame_t [PEER_PORTS-1:0] link_seq_head_o,
    input  logic        [PEER_PORTS-1:0] seq_link_pop_i,
    output err_inc_t                     link_err_o,

    // Link ports
    output logic                               link_tx_valid_o,
    output logic [   FRAME_W-1:0]              link_tx_data_o,
    input  logic [PEER_PORTS-1:0]              link_rx_valid_i,
    input  logic [PEER_PORTS-1:0][FRAME_W-1:0] link_rx_data_i
);

  localparam int RXQ_PTR_W = $clog2(RXQ_DEPTH);
  localparam int RXQ_COUNT_W = $clog2(RXQ_DEPTH + 1);
  localparam logic [RXQ_COUNT_W-1:0] RXQ_FULL = RXQ_DEPTH[RXQ_COUNT_W-1:0];
  localparam int JUMP_IGNORE_CYCLES = 4;
  localparam int IGNORE_COUNT_W = $clog2(JUMP_IGNORE_CYCLES);
  localparam logic [IGNORE_COUNT_W-1:0] IGNORE_RELOAD = IGNORE_COUNT_W'(JUMP_IGNORE_CYCLES - 1);

  typedef struct packed {
    logic [LINKSEQ_W-1:0] seq;
    logic [1:0]           state;
    logic                 flagged;
    logic                 spare;
    logic [7:0]           crc;
  } frame_t;

  typedef struct packed {
    logic [LINKSEQ_W-1:0] seq;
    logic [1:0]           state;
    logic                 flagged;
    logic                 loss;
    logic                 crc_mark;
    logic [TS_W-1:0]      arrival;
  } rxq_entry_t;

  logic     [ LINKSEQ_W-1:0]                  tx_seq_q;
  frame_t                                     tx_frame;

  logic     [PEER_PORTS-1:0]                  rx_crc_error;
  logic     [PEER_PORTS-1:0]                  rx_overflow;
  logic     [PEER_PORTS-1:0][  LINKSEQ_W-1:0] rx_lost;
  err_inc_t                                   link_err;
  err_inc_t                                   link_err_q;

  // verilator lint_off UNUSEDSIGNAL
  // Queue occupancy is read only by the bound checker.
  logic     [PEER_PORTS-1:0][RXQ_COUNT_W-1:0] rxq_count;
  // verilator lint_on UNUSEDSIGNAL

  // Frame the next send
  always_comb begin
    tx_frame         = '0;
    tx_frame.seq     = tx_seq_q;
    tx_frame.state   = seq_link_send_i.state;
    tx_frame.flagged = seq_link_send_i.flagged;
    tx_frame.crc     = crc8(tx_frame[FRAME_W-1:8]);
  end

  // Transmit register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_tx_valid_o <= 1'b0;
      link_tx_data_o  <= '0;
      tx_seq_q        <= '0;
    end else begin
      link_tx_valid_o <= seq_link_send_i.valid;
      if (seq_link_send_i.valid) begin
        link_tx_data_o <= tx_frame;
        tx_seq_q       <= tx_seq_q + 1'b1;
      end
    end
  end

  if (NUM_PEERS > 0) begin : gen_rx
    logic [IGNORE_COUNT_W-1:0] ignore_count_q;
    logic                      jump_ignore;

    // Drop frames checked in the emptying cycle at a jump and the three cycles after it, uncounted,
    // because a peer can still send them from its aborted shot. Every jump restarts the count.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ignore_count_q <= '0;
      end else if (acq_link_tb_jump_i) begin
        ignore_count_q <= IGNORE_RELOAD;
      end else if (ignore_count_q != '0) begin
        ignore_count_q <= ignore_count_q - 1'b1;
      end
    end

    assign jump_ignore = acq_link_tb_jump_i || (ignore_count_q != '0);

    for (genvar p = 0; p < NUM_PEERS; p++) begin : gen_port
      logic                         enable;
      logic                         in_valid_q;
      frame_t                       in_frame_q;
      logic       [       TS_W-1:0] in_arrival_q;

      logic                         base_valid_q;
      logic       [  LINKSEQ_W-1:0] last_seq_q;
      logic                         crc_pending_q;
      logic                         loss_pending_q;

      rxq_entry_t                   entry_q        [RXQ_DEPTH];
      logic       [  RXQ_PTR_W-1:0] write_ptr_q;
      logic       [  RXQ_PTR_W-1:0] read_ptr_q;
      logic       [RXQ_COUNT_W-1:0] count_q;

      logic                         take;
      logic                         crc_good;
      logic                         good;
      logic                         crc_error;
      logic       [  LINKSEQ_W-1:0] gap;
      logic                         mark_loss;
      logic                         mark_crc;
      logic                         flush;
      logic                         pop_taken;
      logic                         room;
      logic                         push;
      rxq_entry_t                   push_entry;

      assign enable = host_link_peer_en_i[p];

      // Register the port
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          in_valid_q   <= 1'b0;
          in_frame_q   <= '0;
          in_arrival_q <= '0;
        end else begin
          in_valid_q <= link_rx_valid_i[p] && enable;
          if (link_rx_valid_i[p]) begin
            in_frame_q   <= link_rx_data_i[p];
            in_arrival_q <= ts_i;
          end
        end
      end

      // Check CRC and sequence
      assign take = in_valid_q && enable && !jump_ignore;
      assign crc_good = (crc8(in_frame_q[FRAME_W-1:8]) == in_frame_q.crc);
      assign good = take && crc_good;
      assign crc_error = take && !crc_good;
      assign gap = in_frame_q.seq - last_seq_q - 1'b1;
      assign mark_loss = base_valid_q && ((gap != '0) || loss_pending_q);
      assign mark_crc = crc_pending_q;

      // Empty on a jump or a disable
      assign flush = acq_link_tb_jump_i || !enable;
      assign pop_taken = seq_link_pop_i[p] && (count_q != '0) && !flush;
      assign room = flush || pop_taken || (count_q != RXQ_FULL);
      assign push = good && room;

      assign push_entry = '{
              seq: in_frame_q.seq,
              state: in_frame_q.state,
              flagged: in_frame_q.flagged,
              loss: mark_loss,
              crc_mark: mark_crc,
              arrival: in_arrival_q
          };

      // Track the sequence base and marks
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          base_valid_q   <= 1'b0;
          last_seq_q     <= '0;
          crc_pending_q  <= 1'b0;
          loss_pending_q <= 1'b0;
        end else if (flush) begin
          base_valid_q   <= 1'b0;
          crc_pending_q  <= 1'b0;
          loss_pending_q <= 1'b0;
        end else if (good) begin
          base_valid_q   <= 1'b1;
          last_seq_q     <= in_frame_q.seq;
          crc_pending_q  <= !push && mark_crc;
          loss_pending_q <= !push;
        end else if (crc_error) begin
          crc_pending_q <= 1'b1;
        end
      end

      // Store frames
      always_ff @(posedge clk) begin
        if (push) begin
          entry_q[write_ptr_q] <= push_entry;
        end
      end

      // Advance the queue
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          write_ptr_q <= '0;
          read_ptr_q  <= '0;
          count_q     <= '0;
        end else begin
          if (push) begin
            write_ptr_q <= write_ptr_q + 1'b1;
          end
          if (flush) begin
            read_ptr_q <= write_ptr_q;
            count_q    <= RXQ_COUNT_W'(push);
          end else begin
            if (pop_taken) begin
              read_ptr_q <= read_ptr_q + 1'b1;
            end
            if (push != pop_taken) begin
              count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
            end
          end
        end
      end

      // Present the oldest frame
      assign link_seq_head_o[p] = '{
              valid: (count_q != '0),
              seq: entry_q[read_ptr_q].seq,
              state: entry_q[read_ptr_q].state,
              flagged: entry_q[read_ptr_q].flagged,
              loss: entry_q[read_ptr_q].loss,
              crc_mark: entry_q[read_ptr_q].crc_mark,
              arrival: entry_q[read_ptr_q].arrival
          };

      assign rx_crc_error[p] = crc_error;
      assign rx_overflow[p] = good && !room;
      assign rx_lost[p] = (good && base_valid_q) ? gap : '0;
      assign rxq_count[p] = count_q;
    end
  end else begin : gen_no_rx
    // verilator lint_off UNUSEDSIGNAL
    // Without peers the one receive port is present but ignored.
    logic unused_inputs;
    assign unused_inputs = ^{ts_i, host_link_peer_en_i, acq_link_tb_jump_i, seq_link_pop_i, link_rx_valid_i, link_rx_data_i};
    // verilator lint_on UNUSEDSIGNAL

    assign link_seq_head_o = '0;
    assign rx_crc_error = '0;
    assign rx_overflow = '0;
    assign rx_lost = '0;
    assign rxq_count = '0;
  end

  // Sum error events over ports
  always_comb begin
    link_err = '0;
    for (int p = 0; p < PEER_PORTS; p++) begin
      link_err.crc            = link_err.crc + ERR_INC_W'(rx_crc_error[p]);
      link_err.lost_frames    = link_err.lost_frames + ERR_INC_W'(rx_lost[p]);
      link_err.queue_overflow = link_err.queue_overflow + ERR_INC_W'(rx_overflow[p]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_err_q <= '0;
    end else begin
      link_err_q <= link_err;
    end
  end

  assign link_err_o = link_err_q;

  // Port delays
  // verilator lint_off UNUSEDSIGNAL
  // The receive side does not apply the port delays yet, so the input is only terminated here.
  logic unused_peer_delay;
  assign unused_peer_delay = ^host_link_peer_delay_i;
  // verilator lint_on UNUSEDSIGNAL

endmodule
