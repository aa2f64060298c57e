// Sorted trigger queue

module eqr_seq_trig_queue
  import eqr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [TS_W-1:0] ts_i,

    // Insert from the execute stage
    input  logic               core_queue_insert_i,
    input  logic  [  TS_W-1:0] core_queue_base_i,
    input  logic  [TOFF_W-1:0] core_queue_offset_i,
    input  trig_t              core_queue_trig_i,
    input  logic               core_queue_readout_i,
    input  logic  [SHOT_W-1:0] core_queue_shot_i,
    input  logic               core_queue_discard_i,
    output logic               queue_core_full_o,
    output logic               queue_core_conflict_o,

    // Trigger port and readout notice
    output trig_t              trig_o,
    output logic               queue_acq_left_valid_o,
    output logic  [SHOT_W-1:0] queue_acq_left_shot_o
);

  localparam int DIFF_W = TS_W + 1;

  logic  [TRIGQ_DEPTH-1:0]             entry_valid_q;
  logic  [TRIGQ_DEPTH-1:0][  TS_W-1:0] entry_time_q;
  trig_t [TRIGQ_DEPTH-1:0]             entry_trig_q;
  logic  [TRIGQ_DEPTH-1:0]             entry_readout_q;
  logic  [TRIGQ_DEPTH-1:0][SHOT_W-1:0] entry_shot_q;

  logic  [       TS_W-1:0]             insert_time;
  logic  [TRIGQ_DEPTH-1:0]             entry_less;
  logic  [TRIGQ_DEPTH-1:0]             entry_equal;
  logic  [     DIFF_W-1:0]             head_diff;
  logic                                pop;
  logic                                insert;

  logic  [TRIGQ_DEPTH-1:0]             shift_valid;
  logic  [TRIGQ_DEPTH-1:0][  TS_W-1:0] shift_time;
  trig_t [TRIGQ_DEPTH-1:0]             shift_trig;
  logic  [TRIGQ_DEPTH-1:0]             shift_readout;
  logic  [TRIGQ_DEPTH-1:0][SHOT_W-1:0] shift_shot;
  logic  [TRIGQ_DEPTH-1:0]             shift_less;

  logic  [TRIGQ_DEPTH-1:0]             next_valid;
  logic  [TRIGQ_DEPTH-1:0][  TS_W-1:0] next_time;
  trig_t [TRIGQ_DEPTH-1:0]             next_trig;
  logic  [TRIGQ_DEPTH-1:0]             next_readout;
  logic  [TRIGQ_DEPTH-1:0][SHOT_W-1:0] next_shot;

  assign insert_time = core_queue_base_i + TS_W'(core_queue_offset_i);

  // Compare every entry with the new time
  // Each compare is one three-input sum, entry - base - offset, so the adder that forms the new
  // time is not in series with the compare.
  always_comb begin
    for (int i = 0; i < TRIGQ_DEPTH; i++) begin
      logic [DIFF_W-1:0] diff;
      diff = {1'b0, entry_time_q[i]} - {1'b0, core_queue_base_i} - DIFF_W'(core_queue_offset_i);
      entry_less[i] = entry_valid_q[i] && diff[DIFF_W-1];
      entry_equal[i] = entry_valid_q[i] && (diff == '0);
    end
  end

  assign queue_core_conflict_o = |entry_equal;
  assign queue_core_full_o = entry_valid_q[TRIGQ_DEPTH-1];

  // Release the head one cycle ahead of its time
  assign head_diff = {1'b0, entry_time_q[0]} - {1'b0, ts_i} - DIFF_W'(1);
  assign pop = entry_valid_q[0] && (head_diff == '0) && !core_queue_discard_i;
  assign insert = core_queue_insert_i && !core_queue_discard_i;

  // Shift up behind a leaving head
  always_comb begin
    for (int i = 0; i < TRIGQ_DEPTH; i++) begin
      if (pop) begin
        if (i == TRIGQ_DEPTH - 1) begin
          shift_valid[i]   = 1'b0;
          shift_time[i]    = entry_time_q[i];
          shift_trig[i]    = entry_trig_q[i];
          shift_readout[i] = entry_readout_q[i];
          shift_shot[i]    = entry_shot_q[i];
          shift_less[i]    = 1'b0;
        end else begin
          shift_valid[i]   = entry_valid_q[i+1];
          shift_time[i]    = entry_time_q[i+1];
          shift_trig[i]    = entry_trig_q[i+1];
          shift_readout[i] = entry_readout_q[i+1];
          shift_shot[i]    = entry_shot_q[i+1];
          shift_less[i]    = entry_less[i+1];
        end
      end else begin
        shift_valid[i]   = entry_valid_q[i];
        shift_time[i]    = entry_time_q[i];
        shift_trig[i]    = entry_trig_q[i];
        shift_readout[i] = entry_readout_q[i];
        shift_shot[i]    = entry_shot_q[i];
        shift_less[i]    = entry_less[i];
      end
    end
  end

  // Insert behind every earlier entry
  always_comb begin
    for (int i = 0; i < TRIGQ_DEPTH; i++) begin
      logic before_less;
      before_less = (i == 0) ? 1'b1 : shift_less[(i==0)?0 : i-1];
      if (!insert || shift_less[i]) begin
        next_valid[i]   = shift_valid[i];
        next_time[i]    = shift_time[i];
        next_trig[i]    = shift_trig[i];
        next_readout[i] = shift_readout[i];
        next_shot[i]    = shift_shot[i];
      end else if (before_less) begin
        next_valid[i]   = 1'b1;
        next_time[i]    = insert_time;
        next_trig[i]    = core_queue_trig_i;
        next_readout[i] = core_queue_readout_i;
        next_shot[i]    = core_queue_shot_i;
      end else begin
        next_valid[i]   = shift_valid[(i==0)?0:i-1];
        next_time[i]    = shift_time[(i==0)?0:i-1];
        next_trig[i]    = shift_trig[(i==0)?0:i-1];
        next_readout[i] = shift_readout[(i==0)?0:i-1];
        next_shot[i]    = shift_shot[(i==0)?0:i-1];
      end
    end
  end

  // Entry valid bits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= '0;
    end else if (core_queue_discard_i) begin
      entry_valid_q <= '0;
    end else if (pop || insert) begin
      entry_valid_q <= next_valid;
    end
  end

  // Entry payload
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_time_q    <= '0;
      entry_trig_q    <= '0;
      entry_readout_q <= '0;
      entry_shot_q    <= '0;
    end else if (pop || insert) begin
      entry_time_q    <= next_time;
      entry_trig_q    <= next_trig;
      entry_readout_q <= next_readout;
      entry_shot_q    <= next_shot;
    end
  end

  // Trigger output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trig_o                 <= '0;
      queue_acq_left_valid_o <= 1'b0;
      queue_acq_left_shot_o  <= '0;
    end else begin
      trig_o.valid           <= pop;
      queue_acq_left_valid_o <= pop && entry_readout_q[0];
      if (pop) begin
        trig_o.channel        <= entry_trig_q[0].channel;
        trig_o.waveform       <= entry_trig_q[0].waveform;
        trig_o.offset         <= entry_trig_q[0].offset;
        queue_acq_left_shot_o <= entry_shot_q[0];
      end
    end
  end

endmodule
