// Sequencer checker

module eqr_sequencer_sva
  import eqr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                         running,
    input logic                         any_abort,
    input logic                         stop,
    input logic                         wait_hold,
    input logic                         wait_done_q,
    input logic        [    TOFF_W-1:0] wait_elapsed,
    input logic        [    TOFF_W-1:0] wait_timeout,
    input logic                         buffer_load,
    input logic        [           7:0] record_credits_q,
    input logic        [           3:0] shot_credits_q,
    input logic                         host_prog_valid,
    input logic                         seq_acq_win_valid_o,
    input logic                         acq_seq_win_ready_i,
    input win_tag_t                     win_tag,
    input armed_shot_t                  seq_stream_armed_o,
    input logic                         seq_acq_trig_left_valid_o,
    input logic                         trig_valid,
    input logic                         seq_acq_flush_o,
    input logic        [PEER_PORTS-1:0] seq_link_pop_o,
    input logic                         seq_host_irq_abort_o,
    input logic                         seq_host_irq_halt_o,
    input logic                         seq_host_irq_stopped_o
);

  logic checks_on_q;

  // Hold the checks off in reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checks_on_q <= 1'b0;
    end else begin
      checks_on_q <= 1'b1;
    end
  end

  // Window push only when the front takes it
  assert property (@(posedge clk) disable iff (!checks_on_q)
      seq_acq_win_valid_o |-> acq_seq_win_ready_i);

  // One shot notice per window, with the same tag
  assert property (@(posedge clk) disable iff (!checks_on_q)
      seq_acq_win_valid_o == seq_stream_armed_o.valid);
  assert property (@(posedge clk) disable iff (!checks_on_q)
      seq_acq_win_valid_o |-> seq_stream_armed_o.tag == win_tag);

  // Credits stay within their pools
  assert property (@(posedge clk) disable iff (!checks_on_q)
      record_credits_q <= 8'(RECORD_CREDITS));
  assert property (@(posedge clk) disable iff (!checks_on_q) shot_credits_q <= 4'(SHOT_CREDITS));

  // No host access to the program while running
  assert property (@(posedge clk) disable iff (!checks_on_q) host_prog_valid |-> !running);

  // Readout notice only with a trigger on the port
  assert property (@(posedge clk) disable iff (!checks_on_q)
      seq_acq_trig_left_valid_o |-> trig_valid);

  // Flush after every abort and stop
  assert property (@(posedge clk) disable iff (!checks_on_q)
      (any_abort || stop) |=> seq_acq_flush_o);

  // At most one pop per cycle
  assert property (@(posedge clk) disable iff (!checks_on_q) $onehot0(seq_link_pop_o));

  // Host notices are single pulses
  assert property (@(posedge clk) disable iff (!checks_on_q)
      seq_host_irq_abort_o |=> !seq_host_irq_abort_o);
  assert property (@(posedge clk) disable iff (!checks_on_q)
      seq_host_irq_halt_o |=> !seq_host_irq_halt_o);
  assert property (@(posedge clk) disable iff (!checks_on_q)
      seq_host_irq_stopped_o |=> !seq_host_irq_stopped_o);

  // WAIT never runs past its timeout
  assert property (@(posedge clk) disable iff (!checks_on_q)
      (wait_hold && !wait_done_q) |-> wait_elapsed < wait_timeout);

  // Branch successor only from a filled buffer
  assert property (@(posedge clk) disable iff (!checks_on_q)
      buffer_load |-> wait_elapsed >= TOFF_W'(4));

  // Cover late and early WAIT completion
  cover property (@(posedge clk) disable iff (!checks_on_q) buffer_load && !wait_done_q);
  cover property (@(posedge clk) disable iff (!checks_on_q) buffer_load && wait_done_q);

endmodule

bind eqr_sequencer eqr_sequencer_sva u_sequencer_sva (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .running                  (running),
    .any_abort                (any_abort),
    .stop                     (stop),
    .wait_hold                (wait_hold),
    .wait_done_q              (wait_done_q),
    .wait_elapsed             (wait_elapsed),
    .wait_timeout             (wait_instr.t),
    .buffer_load              (ir_action == IR_BUFFER),
    .record_credits_q         (record_credits_q),
    .shot_credits_q           (shot_credits_q),
    .host_prog_valid          (host_seq_prog_i.valid),
    .seq_acq_win_valid_o      (seq_acq_win_valid_o),
    .acq_seq_win_ready_i      (acq_seq_win_ready_i),
    .win_tag                  (seq_acq_win_o.tag),
    .seq_stream_armed_o       (seq_stream_armed_o),
    .seq_acq_trig_left_valid_o(seq_acq_trig_left_valid_o),
    .trig_valid               (trig_o.valid),
    .seq_acq_flush_o          (seq_acq_flush_o),
    .seq_link_pop_o           (seq_link_pop_o),
    .seq_host_irq_abort_o     (seq_host_irq_abort_o),
    .seq_host_irq_halt_o      (seq_host_irq_halt_o),
    .seq_host_irq_stopped_o   (seq_host_irq_stopped_o)
);
