// Result link checker

module eqr_link_sva
  import eqr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [      TS_W-1:0] ts,
    input logic [PEER_PORTS-1:0] peer_en,
    input logic                  tb_jump,

    input link_send_t                   send,
    input peer_frame_t [PEER_PORTS-1:0] head,
    input logic        [PEER_PORTS-1:0] pop,
    input err_inc_t                     link_err,

    input logic                                           tx_valid,
    input logic [   FRAME_W-1:0]                          tx_data,
    input logic [PEER_PORTS-1:0]                          rx_valid,
    input logic [PEER_PORTS-1:0][            FRAME_W-1:0] rx_data,
    input logic [PEER_PORTS-1:0][$clog2(RXQ_DEPTH+1)-1:0] rxq_count
);

  localparam int COUNT_W = $clog2(RXQ_DEPTH + 1);
  localparam logic [COUNT_W-1:0] RXQ_FULL = RXQ_DEPTH[COUNT_W-1:0];

  logic                     checking_q;
  logic     [LINKSEQ_W-1:0] expected_seq_q;
  err_inc_t                 other_err;

  // Check from the first cycle after reset; rst_n is used only as an asynchronous reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checking_q <= 1'b0;
    end else begin
      checking_q <= 1'b1;
    end
  end

  // Follow the transmit sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_seq_q <= '0;
    end else if (tx_valid) begin
      expected_seq_q <= expected_seq_q + 1'b1;
    end
  end

  // Transmit
  tx_two_cycles_after_send :
  assert property (@(posedge clk) disable iff (!checking_q)
    send.valid |=> tx_valid && (tx_data[11:10] == $past(
      send.state
  )) && (tx_data[9] == $past(
      send.flagged
  )));

  tx_only_after_send :
  assert property (@(posedge clk) disable iff (!checking_q) !send.valid |=> !tx_valid);

  tx_frame_well_formed :
  assert property (@(posedge clk) disable iff (!checking_q)
    tx_valid |-> (tx_data[8] == 1'b0) && (tx_data[7:0] == crc8(
      tx_data[FRAME_W-1:8]
  )));

  tx_sequence_counts :
  assert property (@(posedge clk) disable iff (!checking_q)
    tx_valid |-> (tx_data[FRAME_W-1:FRAME_W-LINKSEQ_W] == expected_seq_q));

  // Only the link fields of the error increments are used
  always_comb begin
    other_err                = link_err;
    other_err.crc            = '0;
    other_err.lost_frames    = '0;
    other_err.queue_overflow = '0;
  end

  link_err_fields :
  assert property (@(posedge clk) disable iff (!checking_q) other_err == '0);

  if (NUM_PEERS == 0) begin : gen_no_peers
    // verilator lint_off UNUSEDSIGNAL
    // Without peers the receive side has nothing to check beyond an empty head.
    logic unused_inputs;
    assign unused_inputs = ^{ts, peer_en, tb_jump, pop, rx_valid, rx_data, rxq_count};
    // verilator lint_on UNUSEDSIGNAL

    no_peer_frames :
    assert property (@(posedge clk) disable iff (!checking_q) !head[0].valid && (link_err == '0));
  end else begin : gen_peers
    for (genvar p = 0; p < NUM_PEERS; p++) begin : gen_port
      logic frame_good;

      assign frame_good = rx_valid[p] && (rx_data[p][7:0] == crc8(rx_data[p][FRAME_W-1:8]));

      pop_only_valid_head :
      assert property (@(posedge clk) disable iff (!checking_q) pop[p] |-> head[p].valid);

      queue_bounded :
      assert property (@(posedge clk) disable iff (!checking_q) rxq_count[p] <= RXQ_FULL);

      head_valid_when_occupied :
      assert property (@(posedge clk) disable iff (!checking_q)
        head[p].valid == (rxq_count[p] != '0));

      disable_empties_queue :
      assert property (@(posedge clk) disable iff (!checking_q) !peer_en[p] |=> !head[p].valid);

      jump_empties_queue :
      assert property (@(posedge clk) disable iff (!checking_q) tb_jump |=> (rxq_count[p] <= 1));

      // A good frame into an empty queue is at the head two cycles after the port
      frame_fixed_latency :
      assert property (@(posedge clk) disable iff (!checking_q)
        frame_good && peer_en[p] ##1 peer_en[p] && !tb_jump && (rxq_count[p] == '0)
          |=> head[p].valid && (head[p].seq == $past(
          rx_data[p][FRAME_W-1:FRAME_W-LINKSEQ_W], 2
      )) && (head[p].arrival == $past(
          ts, 2
      )));

      queue_full_reached :
      cover property (@(posedge clk) disable iff (!checking_q) rxq_count[p] == RXQ_FULL);

      crc_mark_at_head :
      cover property (@(posedge clk) disable iff (!checking_q) head[p].valid && head[p].crc_mark);

      loss_mark_at_head :
      cover property (@(posedge clk) disable iff (!checking_q) head[p].valid && head[p].loss);
    end
  end

endmodule

bind eqr_link eqr_link_sva u_link_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .ts       (ts_i),
    .peer_en  (host_link_peer_en_i),
    .tb_jump  (acq_link_tb_jump_i),
    .send     (seq_link_send_i),
    .head     (link_seq_head_o),
    .pop      (seq_link_pop_i),
    .link_err (link_err_o),
    .tx_valid (link_tx_valid_o),
    .tx_data  (link_tx_data_o),
    .rx_valid (link_rx_valid_i),
    .rx_data  (link_rx_data_i),
    .rxq_count(rxq_count)
);
