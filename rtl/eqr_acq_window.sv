// Acquisition window queue

module eqr_acq_window
  import eqr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Cable delay of the active calibration
    input logic [DELAY_W-1:0] cfg_delay_cycles_i,
    input logic [        1:0] cfg_delay_samples_i,

    // Window arm from the sequencer
    input  win_desc_t              seq_acq_win_i,
    input  logic                   seq_acq_win_valid_i,
    output logic                   acq_seq_win_ready_o,
    input  logic                   seq_acq_trig_left_valid_i,
    input  logic      [SHOT_W-1:0] seq_acq_trig_left_shot_i,
    input  logic                   seq_acq_flush_i,

    // Timebase at stage 1
    input logic            live_s1_i,
    input logic [TS_W-1:0] ts_s1_i,
    input logic            tb_jump_s1_i,
    input logic            tb_jump_s2_i,

    // Lane control and capture owners of the ADC cycle at stage 1
    output acq_ctrl_t  win_ctrl_s1_o,
    output cap_group_t win_cap_lo_s1_o,
    output cap_group_t win_cap_hi_s1_o,

    // Retired null windows and status
    output null_evt_t acq_null_o,
    output logic      win_collision_o,
    output logic      win_busy_o
);

  localparam int PTR_W = $clog2(WINQ_DEPTH);
  localparam int COUNT_W = PTR_W + 1;
  localparam int JUMP_LOOKAHEAD = 8;

  // Entry field groups, each with its own load enables
  localparam int ENTRY_GROUPS = 3;
  localparam int GROUP_FIRST = 0;
  localparam int GROUP_LAST = 1;
  localparam int GROUP_TAG = 2;

  typedef struct packed {
    logic [TS_W-1:0]  first_cycle;
    logic [1:0]       first_lane;
    logic [TS_W-1:0]  last_cycle;
    logic [LEN_W-1:0] length;
    win_tag_t         tag;
    logic             left;
    logic             is_null;
    null_cause_t      cause;
  } entry_t;

  localparam entry_t FIELDS_FIRST = '{first_cycle: '1, first_lane: '1, default: '0};
  localparam entry_t FIELDS_LAST = '{last_cycle: '1, default: '0};
  localparam entry_t FIELDS_TAG = ~(FIELDS_FIRST | FIELDS_LAST);
  localparam entry_t [ENTRY_GROUPS-1:0] GROUP_FIELDS = {FIELDS_TAG, FIELDS_LAST, FIELDS_FIRST};

  localparam null_cause_t CAUSE_COLLISION = '{timebase: 1'b0, aborted: 1'b0, collision: 1'b1};
  localparam null_cause_t CAUSE_ABORTED = '{timebase: 1'b0, aborted: 1'b1, collision: 1'b0};
  localparam null_cause_t CAUSE_TIMEBASE = '{timebase: 1'b1, aborted: 1'b0, collision: 1'b0};

  // Lanes before the window boundary of an ADC cycle
  function automatic logic [LANES-1:0] low_lanes(input logic [1:0] lane);
    logic [LANES-1:0] mask;
    mask = '1;
    if (lane != 2'd0) begin
      mask = (LANES'(1'b1) << lane) - LANES'(1'b1);
    end
    return mask;
  endfunction

  // Sample index of a window's last sample
  function automatic logic [TS_W+1:0] last_sample(input logic [TS_W-1:0] last_cycle,
                                                  input logic [1:0] first_lane);
    return {last_cycle, first_lane - 2'd1};
  endfunction

  logic                           push;
  logic                           push_time;
  logic                           arm_valid_a;
  logic      [  ENTRY_GROUPS-1:0] arm_load_a;
  win_desc_t                      arm_desc_a;
  logic                           arm_timebase_a;
  logic                           arm_abort_a;
  logic                           arm_left_a;
  logic      [               2:0] arm_offset_sum_a;
  logic      [          TS_W-1:0] arm_first_cycle_a;
  logic      [          TS_W-1:0] arm_last_cycle_a;

  logic                           arm_valid_b;
  entry_t                         arm_entry_b;
  logic                           arm_timebase_b;
  logic                           arm_abort_b;
  logic                           arm_left_now_b;
  logic                           arm_collide_b;
  logic                           arm_jump_b;
  logic                           arm_jump_first_b;
  logic                           arm_discard_b;
  logic                           arm_null_timebase_b;
  logic                           arm_null_aborted_b;
  logic                           arm_null_collision_b;
  logic                           arm_real_b;
  logic                           arm_kept_b;
  entry_t                         arm_resolved_b;

  entry_t    [    WINQ_DEPTH-1:0] queue_q;
  logic      [         PTR_W-1:0] queue_head_q;
  logic      [         PTR_W-1:0] queue_head_next;
  logic      [       COUNT_W-1:0] queue_count_q;
  logic                           queue_busy_q;
  logic      [       COUNT_W-1:0] queue_count_next;
  logic      [         PTR_W-1:0] queue_tail;
  logic      [    WINQ_DEPTH-1:0] queue_live;
  logic      [    WINQ_DEPTH-1:0] queue_left_now;
  logic      [    WINQ_DEPTH-1:0] queue_keeps;
  logic      [    WINQ_DEPTH-1:0] queue_survives;
  logic      [         PTR_W-1:0] newest_position;
  logic      [         PTR_W-1:0] newest_slot;
  logic      [    WINQ_DEPTH-1:0] restore_select;
  // verilator lint_off UNUSEDSIGNAL
  // The head's trigger mark matters only to a flush, which reads every slot.
  entry_t                         head;
  entry_t                         second;
  entry_t                         opener;
  // verilator lint_on UNUSEDSIGNAL
  logic                           head_valid;
  logic                           head_timed;
  logic                           head_due;
  logic                           head_late;
  logic                           head_can_open;
  logic                           open_head;
  logic                           second_due;
  logic                           second_can_open;
  logic                           open_second;
  logic                           retire_second;
  logic      [         PTR_W-1:0] opener_slot;
  logic                           open_new;
  logic                           retire;
  logic      [               1:0] pop_count;
  logic                           ready_q;
  logic                           ready_time_q;

  logic                           stored_valid_q;
  logic                           open_stale_q;
  logic      [          TS_W+1:0] stored_last_q;
  logic                           judge_valid_q;
  logic      [          TS_W+1:0] judge_last_q;
  logic                           restore_valid;
  logic      [          TS_W+1:0] restore_last;

  logic                           open_q;
  logic      [               1:0] open_lane_q;
  logic      [         LEN_W-1:0] open_index_q;
  logic      [         LEN_W-1:0] open_final_q;
  win_tag_t                       open_tag_q;
  logic                           open_timebase_q;
  logic      [          TS_W-1:0] open_last_cycle_q;
  logic                           open_timebase_now;
  logic                           open_last;
  logic      [         LANES-1:0] open_lo_mask;
  logic      [         LANES-1:0] open_hi_mask;
  logic      [         LANES-1:0] new_lo_mask;
  logic      [         LANES-1:0] new_hi_mask;
  logic                           new_timebase;
  logic      [JUMP_LOOKAHEAD-1:0] jump_history_q;

  // Accept a window
  // The arm registers take their enables from copies of the ready flag and of the arm valid, one
  // per field group, because single copies reached 90 and 140 register bits. The keep attribute
  // stops synthesis from merging the copies, which load exactly like the originals.
  assign push                = seq_acq_win_valid_i && ready_q;
  assign push_time           = seq_acq_win_valid_i && ready_time_q;
  assign acq_seq_win_ready_o = ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_desc_a.offset <= '0;
      arm_desc_a.length <= '0;
      arm_desc_a.tag    <= '0;
      arm_timebase_a    <= 1'b0;
      arm_abort_a       <= 1'b0;
    end else if (push) begin
      arm_timebase_a <= tb_jump_s1_i || tb_jump_s2_i;
      arm_abort_a    <= seq_acq_flush_i && !(tb_jump_s1_i || tb_jump_s2_i);

      arm_desc_a.offset <= seq_acq_win_i.offset;
      arm_desc_a.length <= seq_acq_win_i.length;
      arm_desc_a.tag    <= seq_acq_win_i.tag;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_desc_a.time_ts <= '0;
    end else if (push_time) begin
      arm_desc_a.time_ts <= seq_acq_win_i.time_ts;
    end
  end

  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_valid_a <= 1'b0;
    end else begin
      arm_valid_a <= push;
    end
  end

  for (genvar group = 0; group < ENTRY_GROUPS; group++) begin : g_load
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        arm_load_a[group] <= 1'b0;
      end else begin
        arm_load_a[group] <= push;
      end
    end
  end

  // Place the window in sample time. The delay is read one cycle after the push, so that a bank
  // swap in the push cycle already applies to the window.
  assign arm_offset_sum_a = {1'b0, arm_desc_a.offset} + {1'b0, cfg_delay_samples_i};
  assign arm_first_cycle_a = arm_desc_a.time_ts + TS_W'(cfg_delay_cycles_i)
      + TS_W'(arm_offset_sum_a[2]);
  assign arm_last_cycle_a = arm_desc_a.time_ts + TS_W'(cfg_delay_cycles_i)
      + TS_W'(arm_desc_a.length) + TS_W'(arm_offset_sum_a[2])
      - TS_W'(arm_offset_sum_a[1:0] == 2'd0);
  assign arm_left_a = seq_acq_trig_left_valid_i
      && (arm_desc_a.tag.shot == seq_acq_trig_left_shot_i);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_entry_b.first_cycle <= '0;
      arm_entry_b.first_lane  <= '0;
    end else if (arm_load_a[GROUP_FIRST]) begin
      arm_entry_b.first_cycle <= arm_first_cycle_a;
      arm_entry_b.first_lane  <= arm_offset_sum_a[1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_entry_b.last_cycle <= '0;
    end else if (arm_load_a[GROUP_LAST]) begin
      arm_entry_b.last_cycle <= arm_last_cycle_a;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_valid_b         <= 1'b0;
      arm_entry_b.length  <= '0;
      arm_entry_b.tag     <= '0;
      arm_entry_b.left    <= 1'b0;
      arm_entry_b.is_null <= 1'b0;
      arm_entry_b.cause   <= '0;
      arm_timebase_b      <= 1'b0;
      arm_abort_b         <= 1'b0;
    end else begin
      arm_valid_b <= arm_valid_a;
      if (arm_load_a[GROUP_TAG]) begin
        arm_entry_b.length  <= arm_desc_a.length;
        arm_entry_b.tag     <= arm_desc_a.tag;
        arm_entry_b.left    <= arm_left_a;
        arm_entry_b.is_null <= 1'b0;
        arm_entry_b.cause   <= '0;
        arm_timebase_b      <= arm_timebase_a || (tb_jump_s1_i && !arm_abort_a);
        arm_abort_b         <= arm_abort_a || (seq_acq_flush_i && !arm_timebase_a && !tb_jump_s1_i);
      end
    end
  end

  // Resolve collision, abort and timebase. A colliding window is queued as not yet null, so that
  // it keeps its entry up to its first sample like a window that opens. A discard or a jump makes it
  // null at once instead, so that it leaves with the windows that the same discard or jump retires.
  // A collision wins over a flush or a jump seen in this stage, because the window counts as judged
  // at its MEASURE two cycles earlier. A jump in or before the MEASURE cycle has cleared the stored
  // end by now, so it never meets a collision here.
  //
  // Otherwise give the window the cause of whichever of a jump and a flush made it null first, as
  // the queue does. The push cycle takes a flush only without a jump, and stage a takes either only
  // while the other is clear, so a jump and a flush in the same cycle make the window TIMEBASE.
  assign arm_left_now_b = seq_acq_trig_left_valid_i
      && (arm_entry_b.tag.shot == seq_acq_trig_left_shot_i);
  assign arm_collide_b = judge_valid_q
      && ({arm_entry_b.first_cycle, arm_entry_b.first_lane} <= judge_last_q);
  assign arm_jump_b = arm_timebase_b || tb_jump_s1_i;
  assign arm_jump_first_b = arm_timebase_b || (tb_jump_s1_i && !arm_abort_b);
  assign arm_discard_b = arm_abort_b || (seq_acq_flush_i && !(arm_entry_b.left || arm_left_now_b));
  assign arm_null_collision_b = arm_collide_b;
  assign arm_null_timebase_b = !arm_collide_b && arm_jump_first_b;
  assign arm_null_aborted_b = !arm_collide_b && !arm_jump_first_b && arm_discard_b;
  assign arm_real_b = arm_valid_b
      && !(arm_null_timebase_b || arm_null_aborted_b || arm_null_collision_b);
  assign arm_kept_b = arm_valid_b && !arm_collide_b && !arm_jump_b && !arm_abort_b;

  // Let a colliding window met by a discard or a jump leave at once, as in the queue
  always_comb begin
    arm_resolved_b = arm_entry_b;
    arm_resolved_b.left = arm_entry_b.left || arm_left_now_b;
    arm_resolved_b.is_null = arm_jump_b || arm_discard_b;
    arm_resolved_b.cause = '{
        timebase: arm_null_timebase_b,
        aborted: arm_null_aborted_b,
        collision: arm_null_collision_b
    };
  end

  logic [ENTRY_GROUPS-1:0][WINQ_DEPTH-1:0] head_select_q;
  logic [ENTRY_GROUPS-1:0][WINQ_DEPTH-1:0] second_select_q;

  // Read the head and the entry behind it
  always_comb begin
    head   = '0;
    second = '0;
    for (int slot = 0; slot < WINQ_DEPTH; slot++) begin
      for (int group = 0; group < ENTRY_GROUPS; group++) begin
        head = head |
            (queue_q[slot] & GROUP_FIELDS[group] & {$bits(entry_t) {head_select_q[group][slot]}});
        second = second |
            (queue_q[slot] & GROUP_FIELDS[group] & {$bits(entry_t) {second_select_q[group][slot]}});
      end
    end
  end

  // Look at the queue head
  assign head_valid = queue_count_q != '0;
  assign head_timed = head_valid && !head.is_null;
  assign head_due = head_timed && live_s1_i && !tb_jump_s1_i && (head.first_cycle == ts_s1_i);
  assign head_late = head_timed && live_s1_i && !tb_jump_s1_i && (head.first_cycle < ts_s1_i);

  // Continue the open window
  assign open_last = open_q && (open_index_q == open_final_q);
  assign open_timebase_now = open_timebase_q || tb_jump_s1_i;
  assign open_lo_mask = open_q ? low_lanes(open_lane_q) : '0;
  assign open_hi_mask = (open_q && !open_last && open_lane_q != 2'd0) ? ~low_lanes(
      open_lane_q
  ) : '0;

  // Open the head window, behind the last lane of the open one. A head that cannot open on time
  // (a window armed soon after a jump that meets one opened before it) retires as COLLISION.
  assign head_can_open = !open_q
      || (open_last && open_lane_q != 2'd0 && head.first_lane >= open_lane_q);
  assign open_head = head_due && head_can_open && !head.cause.collision;
  assign retire = head_valid && (head.is_null || (head_due && !open_head) || head_late);

  // Open the window behind a colliding head that leaves now. Two windows can share the ADC cycle of
  // their first samples, and the one that does not collide must still open on time.
  assign second_due = retire && head_timed && head.cause.collision && queue_count_q > COUNT_W'(1'b1)
      && !second.is_null && !second.cause.collision && (second.first_cycle == ts_s1_i);
  assign second_can_open = !open_q
      || (open_last && open_lane_q != 2'd0 && second.first_lane >= open_lane_q);
  assign open_second = second_due && second_can_open;
  assign open_new = open_head || open_second;

  // Retire a colliding window behind a head that opens now. It shares the ADC cycle of the head's
  // first sample and leaves with it. A second null event in one cycle has no slot, so it never
  // pairs with a head that retires.
  assign retire_second = open_head && queue_count_q > COUNT_W'(1'b1) && !second.is_null
      && second.cause.collision && (second.first_cycle == ts_s1_i);
  assign opener = open_second ? second : head;
  assign opener_slot = queue_head_q + PTR_W'(open_second);
  assign pop_count = 2'(retire) + 2'(open_new) + 2'(retire_second);
  assign new_timebase = |jump_history_q;
  assign new_lo_mask = (open_new && opener.first_lane == 2'd0) ? '1 : '0;
  assign new_hi_mask = (open_new && opener.first_lane != 2'd0) ? ~low_lanes(opener.first_lane) : '0;

  // Describe the lanes of this ADC cycle
  always_comb begin
    win_ctrl_s1_o = '0;
    win_ctrl_s1_o.lo_mask = open_lo_mask | new_lo_mask;
    win_ctrl_s1_o.hi_mask = open_hi_mask | new_hi_mask;
    win_ctrl_s1_o.lo_flags.timebase = open_q ? open_timebase_now : (open_new && new_timebase
        && opener.first_lane == 2'd0);
    win_ctrl_s1_o.hi_flags.timebase = (open_hi_mask != '0 && open_timebase_now)
        || (new_hi_mask != '0 && new_timebase);
    if (open_q) begin
      win_ctrl_s1_o.meta.valid = 1'b1;
      win_ctrl_s1_o.meta.first = open_index_q == '0;
      win_ctrl_s1_o.meta.last  = open_last;
      win_ctrl_s1_o.meta.index = open_index_q[KIDX_W-1:0];
      win_ctrl_s1_o.meta.tag   = open_tag_q;
    end else if (new_lo_mask != '0) begin
      win_ctrl_s1_o.meta.valid = 1'b1;
      win_ctrl_s1_o.meta.first = 1'b1;
      win_ctrl_s1_o.meta.last  = opener.length == LEN_W'(1'b1);
      win_ctrl_s1_o.meta.index = '0;
      win_ctrl_s1_o.meta.tag   = opener.tag;
    end
  end

  // Name the window and row of each lane group
  always_comb begin
    win_cap_lo_s1_o = '0;
    win_cap_lo_s1_o.valid = win_ctrl_s1_o.meta.valid;
    win_cap_lo_s1_o.first = !open_q && new_lo_mask != '0;
    win_cap_lo_s1_o.last = win_ctrl_s1_o.meta.last;
    win_cap_lo_s1_o.row = win_ctrl_s1_o.meta.index;
    win_cap_lo_s1_o.column = open_q ? open_lane_q : 2'd0;
    win_cap_lo_s1_o.capture = win_ctrl_s1_o.meta.tag.capture;
    win_cap_lo_s1_o.shot = win_ctrl_s1_o.meta.tag.shot;

    win_cap_hi_s1_o = '0;
    if (new_hi_mask != '0) begin
      win_cap_hi_s1_o.valid   = 1'b1;
      win_cap_hi_s1_o.first   = 1'b1;
      win_cap_hi_s1_o.column  = opener.first_lane;
      win_cap_hi_s1_o.capture = opener.tag.capture;
      win_cap_hi_s1_o.shot    = opener.tag.shot;
    end else if (open_hi_mask != '0) begin
      win_cap_hi_s1_o.valid   = 1'b1;
      win_cap_hi_s1_o.row     = open_index_q[KIDX_W-1:0] + KIDX_W'(1'b1);
      win_cap_hi_s1_o.column  = open_lane_q;
      win_cap_hi_s1_o.capture = open_tag_q.capture;
      win_cap_hi_s1_o.shot    = open_tag_q.shot;
    end
  end

  // Mark a window left open across a jump, whose end is in the old timebase
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_stale_q <= 1'b0;
    end else if (live_s1_i && open_new) begin
      open_stale_q <= 1'b0;
    end else if (tb_jump_s1_i && open_q) begin
      open_stale_q <= 1'b1;
    end
  end

  // Track the open window
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q            <= 1'b0;
      open_lane_q       <= '0;
      open_index_q      <= '0;
      open_final_q      <= '0;
      open_tag_q        <= '0;
      open_timebase_q   <= 1'b0;
      open_last_cycle_q <= '0;
    end else if (live_s1_i) begin
      if (open_new) begin
        open_q            <= !(opener.first_lane == 2'd0 && opener.length == LEN_W'(1'b1));
        open_lane_q       <= opener.first_lane;
        open_index_q      <= (opener.first_lane == 2'd0) ? LEN_W'(1'b1) : '0;
        open_final_q      <= opener.length - LEN_W'(1'b1);
        open_tag_q        <= opener.tag;
        open_timebase_q   <= new_timebase;
        open_last_cycle_q <= opener.last_cycle;
      end else if (open_last) begin
        open_q <= 1'b0;
      end else if (open_q) begin
        open_index_q    <= open_index_q + LEN_W'(1'b1);
        open_timebase_q <= open_timebase_now;
      end
    end
  end

  // Remember recent jumps for the NCO lookahead
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jump_history_q <= '0;
    end else if (live_s1_i) begin
      jump_history_q <= {jump_history_q[JUMP_LOOKAHEAD-2:0], tb_jump_s1_i};
    end
  end

  // Mark queued windows
  assign queue_tail = queue_head_q + queue_count_q[PTR_W-1:0];

  always_comb begin
    for (int slot = 0; slot < WINQ_DEPTH; slot++) begin
      logic [PTR_W-1:0] position;
      position = PTR_W'(unsigned'(slot)) - queue_head_q;
      queue_live[slot] = COUNT_W'(position) < queue_count_q;
      queue_left_now[slot] = seq_acq_trig_left_valid_i
          && (queue_q[slot].tag.shot == seq_acq_trig_left_shot_i);
    end
  end

  // Select the tail slot a cycle ahead, one copy per field group
  // A single decoded write enable reached every bit of its slot. The tail moves only by the window
  // written now, whatever leaves the head.
  logic [WINQ_DEPTH-1:0][ENTRY_GROUPS-1:0] arm_write_b;

  for (genvar slot = 0; slot < WINQ_DEPTH; slot++) begin : g_write
    for (genvar group = 0; group < ENTRY_GROUPS; group++) begin : g_group
      (* keep *)
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          arm_write_b[slot][group] <= 1'b0;
        end else begin
          arm_write_b[slot][group] <= arm_valid_a
              && (queue_tail + PTR_W'(arm_valid_b) == PTR_W'(unsigned'(slot)));
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_q       <= '0;
      queue_head_q  <= '0;
      queue_count_q <= '0;
    end else begin
      for (int slot = 0; slot < WINQ_DEPTH; slot++) begin
        if (queue_live[slot]) begin
          queue_q[slot].left <= queue_q[slot].left || queue_left_now[slot];

          // The window that opens this cycle has left, whatever else happens. A colliding window
          // keeps its cause, and a discard or a jump only lets it leave at once.
          if (!queue_q[slot].is_null && !(open_new && PTR_W'(unsigned'(slot)) == opener_slot)) begin
            if (tb_jump_s1_i) begin
              queue_q[slot].is_null <= 1'b1;
              queue_q[slot].cause   <= queue_q[slot].cause.collision ? CAUSE_COLLISION : CAUSE_TIMEBASE;
            end else if (seq_acq_flush_i && !(queue_q[slot].left || queue_left_now[slot])) begin
              queue_q[slot].is_null <= 1'b1;
              queue_q[slot].cause   <= queue_q[slot].cause.collision ? CAUSE_COLLISION : CAUSE_ABORTED;
            end
          end
        end
      end
      for (int slot = 0; slot < WINQ_DEPTH; slot++) begin
        if (arm_write_b[slot][GROUP_FIRST]) begin
          queue_q[slot].first_cycle <= arm_resolved_b.first_cycle;
          queue_q[slot].first_lane  <= arm_resolved_b.first_lane;
        end
        if (arm_write_b[slot][GROUP_LAST]) begin
          queue_q[slot].last_cycle <= arm_resolved_b.last_cycle;
        end
        if (arm_write_b[slot][GROUP_TAG]) begin
          queue_q[slot].length  <= arm_resolved_b.length;
          queue_q[slot].tag     <= arm_resolved_b.tag;
          queue_q[slot].left    <= arm_resolved_b.left;
          queue_q[slot].is_null <= arm_resolved_b.is_null;
          queue_q[slot].cause   <= arm_resolved_b.cause;
        end
      end
      if (pop_count != '0) begin
        queue_head_q <= queue_head_q + PTR_W'(pop_count);
      end
      queue_count_q <= queue_count_next;
    end
  end

  assign queue_count_next = queue_count_q + COUNT_W'(arm_valid_b) - COUNT_W'(pop_count);

  // Keep a copy of the queue's nonzero count for the busy flag. The flag reaches the host's swap
  // logic through the unit port budget, and the compare of the count took half of it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_busy_q <= 1'b0;
    end else begin
      queue_busy_q <= queue_count_next != '0;
    end
  end

  // Select the head and the entry behind it, one-hot and once per field group
  // The binary head pointer drove close to 600 read multiplexers. The copies load with the pointer,
  // and the keep attribute stops synthesis from merging them.
  assign queue_head_next = queue_head_q + PTR_W'(pop_count);

  for (genvar group = 0; group < ENTRY_GROUPS; group++) begin : g_select
    for (genvar slot = 0; slot < WINQ_DEPTH; slot++) begin : g_slot
      localparam logic [PTR_W-1:0] SLOT = PTR_W'(unsigned'(slot));

      (* keep *)
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          head_select_q[group][slot] <= SLOT == '0;
        end else begin
          head_select_q[group][slot] <= queue_head_next == SLOT;
        end
      end

      (* keep *)
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          second_select_q[group][slot] <= SLOT == PTR_W'(1'b1);
        end else begin
          second_select_q[group][slot] <= queue_head_next + PTR_W'(1'b1) == SLOT;
        end
      end
    end
  end

  // Count the arm pipeline against the queue depth
  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= (queue_count_next + COUNT_W'(push) + COUNT_W'(arm_valid_a)) < COUNT_W'(unsigned'(WINQ_DEPTH));
    end
  end

  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_time_q <= 1'b0;
    end else begin
      ready_time_q <= (queue_count_next + COUNT_W'(push) + COUNT_W'(arm_valid_a)) < COUNT_W'(unsigned'(WINQ_DEPTH));
    end
  end

  // Retire null windows in queue order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_null_o <= '0;
    end else begin
      acq_null_o.valid <= retire || retire_second;
      if (retire) begin
        acq_null_o.tag   <= head.tag;
        acq_null_o.cause <= head.is_null ? head.cause : CAUSE_COLLISION;
      end else if (retire_second) begin
        acq_null_o.tag   <= second.tag;
        acq_null_o.cause <= CAUSE_COLLISION;
      end
    end
  end

  assign win_collision_o = (retire && (head.is_null ? head.cause.collision : 1'b1)) || retire_second;

  // Find the newest window a flush keeps
  // The newest slot is decoded before the read, because a read through the head pointer plus the
  // position drove several hundred multiplexers.
  always_comb begin
    for (int slot = 0; slot < WINQ_DEPTH; slot++) begin
      queue_keeps[slot] = queue_live[slot] && !queue_q[slot].is_null
          && !queue_q[slot].cause.collision && (queue_q[slot].left || queue_left_now[slot]
          || (open_new && PTR_W'(unsigned'(slot)) == opener_slot));
    end

    newest_position = '0;
    for (int position = 0; position < WINQ_DEPTH; position++) begin
      queue_survives[position] = queue_keeps[queue_head_q+PTR_W'(unsigned'(position))];
      if (queue_survives[position]) begin
        newest_position = PTR_W'(unsigned'(position));
      end
    end
    newest_slot   = queue_head_q + newest_position;

    restore_valid = (open_q && !open_stale_q) || queue_survives != '0;
    restore_last  = (queue_survives != '0) ? '0 : last_sample(open_last_cycle_q, open_lane_q);
    for (int slot = 0; slot < WINQ_DEPTH; slot++) begin
      restore_select[slot] = queue_survives != '0 && newest_slot == PTR_W'(unsigned'(slot));
      restore_last = restore_last | (last_sample(queue_q[slot].last_cycle, queue_q[slot].first_lane)
                                     & {(TS_W + 2) {restore_select[slot]}});
    end
  end

  // Keep the last sample of the newest real window
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stored_valid_q <= 1'b0;
      stored_last_q  <= '0;
    end else if (tb_jump_s1_i) begin
      stored_valid_q <= 1'b0;
    end else if (arm_real_b) begin
      stored_valid_q <= 1'b1;
      stored_last_q  <= last_sample(arm_entry_b.last_cycle, arm_entry_b.first_lane);
    end else if (seq_acq_flush_i) begin
      stored_valid_q <= restore_valid;
      stored_last_q  <= restore_last;
    end
  end

  // Keep the end that the arm stage judges against
  // A window in stage a during a flush was armed in the cycle in which its discard took effect. It
  // is judged against the end as it stood before the restore, because the windows that the same
  // discard aborts were still armed at its MEASURE. The copy keeps the restore mux off the compare.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      judge_valid_q <= 1'b0;
      judge_last_q  <= '0;
    end else if (tb_jump_s1_i) begin
      judge_valid_q <= 1'b0;
    end else if (arm_real_b || (seq_acq_flush_i && arm_valid_a && arm_kept_b)) begin
      judge_valid_q <= 1'b1;
      judge_last_q  <= last_sample(arm_entry_b.last_cycle, arm_entry_b.first_lane);
    end else if (seq_acq_flush_i && !arm_valid_a) begin
      judge_valid_q <= restore_valid;
      judge_last_q  <= restore_last;
    end else begin
      judge_valid_q <= stored_valid_q;
      judge_last_q  <= stored_last_q;
    end
  end

  assign win_busy_o = queue_busy_q || arm_valid_a || arm_valid_b || open_q;

endmodule
