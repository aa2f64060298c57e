// Sorted trigger queue

module eqr_seq_trig_queue
  import eqr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [TS_W-1:0] ts_i,

    // Insert from the execute stage
    input  logic               core_queue_load_i,
    input  logic  [  TS_W-1:0] core_queue_base_i,
    input  logic  [TOFF_W-1:0] core_queue_offset_i,
    input  logic  [  TS_W-1:0] core_queue_time_i,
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
  logic  [       TS_W-1:0]             head_leave_ts_q;
  logic                                head_leaves_q;

  logic  [       TS_W-1:0]             insert_leave_ts;
  logic  [     DIFF_W-1:0]             insert_sum_base;
  logic  [     DIFF_W-1:0]             insert_sum_offset;
  logic  [       TS_W-1:0]             second_leave_ts;
  logic  [TRIGQ_DEPTH-1:0]             entry_less;
  logic  [TRIGQ_DEPTH-1:0]             entry_equal;
  logic                                head_due;
  logic                                pop;
  logic                                head_insert;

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

  // Test entry == base + offset without a carry chain
  // Bit b of a matching entry must equal base ^ offset ^ carry, where the carry is the one that
  // bit b-1 produces when the entry holds the sum. That carry needs only bit b-1 of the three
  // words, so the 16 compares are a few gates and an AND tree each.
  function automatic logic sum_matches(input logic [DIFF_W-1:0] entry,
                                       input logic [DIFF_W-1:0] base,
                                       input logic [DIFF_W-1:0] offset);
    logic [DIFF_W-1:0] carry;
    carry[0] = 1'b0;
    for (int b = 1; b < DIFF_W; b++) begin
      carry[b] = (base[b-1] && offset[b-1]) || ((base[b-1] ^ offset[b-1]) && !entry[b-1]);
    end
    return (entry ^ base ^ offset) == carry;
  endfunction

  assign insert_leave_ts   = core_queue_base_i + TS_W'(core_queue_offset_i) - TS_W'(1);
  assign insert_sum_base   = {1'b0, core_queue_base_i};
  assign insert_sum_offset = DIFF_W'(core_queue_offset_i);

  // Compare every entry with the new time
  // The order compare is one three-input sum, entry - base - offset, so the adder that forms the
  // new time is not in series with it.
  always_comb begin
    for (int i = 0; i < TRIGQ_DEPTH; i++) begin
      logic [DIFF_W-1:0] diff;
      diff = {1'b0, entry_time_q[i]} - insert_sum_base - insert_sum_offset;
      entry_less[i] = entry_valid_q[i] && diff[DIFF_W-1];
      entry_equal[i] = entry_valid_q[i] &&
          sum_matches({1'b0, entry_time_q[i]}, insert_sum_base, insert_sum_offset);
    end
  end

  assign queue_core_conflict_o = |entry_equal;
  assign queue_core_full_o = entry_valid_q[TRIGQ_DEPTH-1];

  // Release the head one cycle ahead of its time
  // The head's time minus one is kept in its own register, so the port timestamp meets only an
  // equality compare. The payload shifts on head_due alone and only the valid bits and the output
  // register wait for the discard.
  assign head_due = entry_valid_q[0] && head_leaves_q && (head_leave_ts_q == ts_i);
  assign pop = head_due && !core_queue_discard_i;

  // Shift up behind a leaving head
  always_comb begin
    for (int i = 0; i < TRIGQ_DEPTH; i++) begin
      if (head_due) begin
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
  // A load that the execute stage turns into a LATE, ORDER or PROGRAM abort still moves the
  // payload, because the abort discards the whole queue in the same cycle.
  always_comb begin
    for (int i = 0; i < TRIGQ_DEPTH; i++) begin
      logic before_less;
      before_less = (i == 0) ? 1'b1 : shift_less[(i==0)?0 : i-1];
      if (!core_queue_load_i || shift_less[i]) begin
        next_valid[i]   = shift_valid[i];
        next_time[i]    = shift_time[i];
        next_trig[i]    = shift_trig[i];
        next_readout[i] = shift_readout[i];
        next_shot[i]    = shift_shot[i];
      end else if (before_less) begin
        next_valid[i]   = 1'b1;
        next_time[i]    = core_queue_time_i;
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

  assign head_insert = core_queue_load_i && !shift_less[0];
  assign second_leave_ts = entry_time_q[1] - TS_W'(1);

  // Entry valid bits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= '0;
    end else if (core_queue_discard_i) begin
      entry_valid_q <= '0;
    end else if (head_due || core_queue_load_i) begin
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
    end else if (head_due || core_queue_load_i) begin
      entry_time_q    <= next_time;
      entry_trig_q    <= next_trig;
      entry_readout_q <= next_readout;
      entry_shot_q    <= next_shot;
    end
  end

  // Head time minus one
  // A head time of 0 has no cycle before it, so that head never leaves.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_leave_ts_q <= '0;
      head_leaves_q   <= 1'b0;
    end else if (head_insert) begin
      head_leave_ts_q <= insert_leave_ts;
      head_leaves_q   <= core_queue_time_i != '0;
    end else if (head_due) begin
      head_leave_ts_q <= second_leave_ts;
      head_leaves_q   <= entry_time_q[1] != '0;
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
