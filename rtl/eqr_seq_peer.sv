// Peer WAIT frame check

module eqr_seq_peer
  import eqr_pkg::*;
(
    // WAIT on a peer in progress
    input logic                 core_peer_active_i,
    input logic [   PEER_W-1:0] core_peer_index_i,
    input logic [LINKSEQ_W-1:0] core_peer_expected_i,
    input logic [     TS_W-1:0] core_peer_tref_i,
    input logic [         11:0] core_peer_earliest_i,

    // Receive queue heads
    input  peer_frame_t [PEER_PORTS-1:0] link_seq_head_i,
    output logic        [PEER_PORTS-1:0] seq_link_pop_o,

    // Completion
    output logic       peer_core_complete_o,
    output logic [1:0] peer_core_state_o,
    output logic       peer_core_flagged_o
);

  localparam int DIFF_W = TS_W + 1;
  localparam int NEWER_LIMIT = 8;

  peer_frame_t head;
  logic [DIFF_W-1:0] arrival_diff;
  logic early;
  logic [LINKSEQ_W-1:0] seq_ahead;
  logic expected;
  logic newer;
  logic consume;

  // Select the head of the named port
  always_comb begin
    head = '0;
    for (int port = 0; port < PEER_PORTS; port++) begin
      if (NUM_PEERS > 0 && core_peer_index_i == PEER_W'(port)) begin
        head = link_seq_head_i[port];
      end
    end
  end

  // Sort the frame: too early, older, expected or newer
  assign arrival_diff = {1'b0, head.arrival} - {1'b0, core_peer_tref_i}
      - DIFF_W'(core_peer_earliest_i);
  assign early = arrival_diff[DIFF_W-1];
  assign seq_ahead = head.seq - core_peer_expected_i;
  assign expected = seq_ahead == '0;
  assign newer = !expected && (seq_ahead <= LINKSEQ_W'(NEWER_LIMIT));
  assign consume = core_peer_active_i && head.valid;

  assign peer_core_complete_o = consume && !early && (expected || newer);
  assign peer_core_state_o = head.state;
  assign peer_core_flagged_o = head.flagged || head.loss || head.crc_mark || newer;

  // Pop every frame looked at, dropped or consumed
  always_comb begin
    seq_link_pop_o = '0;
    for (int port = 0; port < PEER_PORTS; port++) begin
      if (NUM_PEERS > 0 && core_peer_index_i == PEER_W'(port)) begin
        seq_link_pop_o[port] = consume;
      end
    end
  end

endmodule
