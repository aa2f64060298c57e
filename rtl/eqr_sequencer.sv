// Feedback sequencer

module eqr_sequencer
  import eqr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Timebase port
    input logic [TS_W-1:0] ts_i,

    // Host control and status
    input  logic                    host_seq_start_i,
    input  logic                    host_seq_stop_i,
    input  logic       [  PC_W-1:0] host_seq_start_pc_i,
    input  logic                    host_seq_next_shot_valid_i,
    input  logic       [SHOT_W-1:0] host_seq_next_shot_i,
    // The tone field of a table request has no meaning for the program memory.
    /* verilator lint_off UNUSEDSIGNAL */
    input  table_req_t              host_seq_prog_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [PEER_PORTS-1:0] host_seq_peer_en_i,
    output logic       [      63:0] seq_host_prog_rdata_o,
    output logic       [       1:0] seq_host_state_o,
    output abort_e                  seq_host_abort_cause_o,
    output logic       [  PC_W-1:0] seq_host_pc_o,
    output logic       [SHOT_W-1:0] seq_host_next_shot_o,
    output logic                    seq_host_irq_halt_o,
    output logic                    seq_host_irq_abort_o,
    output logic                    seq_host_irq_soft_o,
    output logic                    seq_host_irq_stopped_o,
    output logic       [       7:0] seq_host_irq_code_o,
    output err_inc_t                seq_err_o,

    // Window arm and trigger notices to the front
    output win_desc_t              seq_acq_win_o,
    output logic                   seq_acq_win_valid_o,
    input  logic                   acq_seq_win_ready_i,
    output logic                   seq_acq_trig_left_valid_o,
    output logic      [SHOT_W-1:0] seq_acq_trig_left_shot_o,
    output logic                   seq_acq_flush_o,
    input  logic                   acq_seq_tb_jump_i,

    // Results
    input result_t   [MAX_TONES-1:0] disc_seq_result_s12_i,
    input null_evt_t                 acq_seq_null_i,

    // Records
    output armed_shot_t seq_stream_armed_o,
    input  logic        stream_seq_record_done_i,
    input  logic        stream_seq_shot_done_i,

    // Result link
    output link_send_t                   seq_link_send_o,
    input  peer_frame_t [PEER_PORTS-1:0] link_seq_head_i,
    output logic        [PEER_PORTS-1:0] seq_link_pop_o,

    // Trigger port
    output trig_t trig_o
);

  localparam int DIFF_W = TS_W + 1;
  localparam int CREDIT_W = $clog2(RECORD_CREDITS + 1);
  localparam int SHOT_CREDIT_W = $clog2(SHOT_CREDITS + 1);
  localparam int COUNTER_W = 4;
  localparam int REG_INDEX_W = $clog2(NUM_REGS);
  localparam int PREFETCH_CYCLES = 4;
  localparam logic [MAX_TONES-1:0] TONES_PRESENT = MAX_TONES'((1 << NUM_TONES) - 1);
  localparam logic [2**PEER_W-1:0] PEERS_PRESENT = (2 ** PEER_W)'((1 << NUM_PEERS) - 1);

  typedef enum logic [1:0] {
    RUN_HALTED  = 2'd0,
    RUN_RUNNING = 2'd1,
    RUN_ABORTED = 2'd2,
    RUN_STOPPED = 2'd3
  } run_state_e;

  typedef enum logic [1:0] {
    SEL_FALL   = 2'd0,
    SEL_TAKEN  = 2'd1,
    SEL_POLICY = 2'd2
  } branch_sel_e;

  typedef enum logic [2:0] {
    IR_HOLD   = 3'd0,
    IR_RAM    = 3'd1,
    IR_BUFFER = 3'd2,
    IR_FOLLOW = 3'd3,
    IR_EMPTY  = 3'd4
  } ir_action_e;

  // Instruction formats
  typedef struct packed {
    logic [4:0]           op;
    logic                 spare;
    logic [1:0]           base;
    logic [CHANNEL_W-1:0] channel;
    logic [WAVE_W-1:0]    waveform;
    logic [1:0]           offset;
    logic [2:0]           reg_index;
    logic                 capture;
    logic [MAX_TONES-1:0] tones;
    logic [LEN_W-1:0]     length;
    logic [TOFF_W-1:0]    t;
  } instr_timed_t;

  typedef struct packed {
    logic [4:0]           op;
    logic                 peer_mode;
    logic [11:0]          earliest;
    logic                 spare_45;
    logic [PEER_W-1:0]    peer;
    logic [2:0]           reg_index;
    logic                 spare_38;
    logic [MAX_TONES-1:0] tones;
    logic [PC_W-1:0]      timeout_target;
    logic [TOFF_W-1:0]    t;
  } instr_wait_t;

  typedef struct packed {
    logic [4:0]           op;
    logic [2:0]           spare;
    logic [MAX_TONES-1:0] value;
    logic [MAX_TONES-1:0] mask;
    logic                 parity;
    logic                 leak;
    logic [COUNTER_W-1:0] limit;
    logic [1:0]           counter;
    policy_e              policy;
    logic [PC_W-1:0]      repeat_target;
    logic [PC_W-1:0]      policy_target;
    logic [PC_W-1:0]      taken_target;
  } instr_branch_t;

  typedef struct packed {
    logic [4:0]        op;
    logic [49:0]       spare_high;
    logic              immediate;
    logic              spare_7;
    logic              flagged;
    logic [1:0]        state;
    logic              spare_3;
    logic [TONE_W-1:0] tone;
  } instr_send_t;

  typedef struct packed {
    logic                 aborts;
    branch_sel_e          sel;
    logic [PC_W-1:0]      target;
    logic [COUNTER_W-1:0] counter_next;
  } branch_out_t;

  // Resolve a BRANCH against BITS, LEAK and FLAGACC
  // The opcode and counter index of the word are used by the caller, not here.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic branch_out_t branch_eval(
      input instr_branch_t branch, input logic [MAX_TONES-1:0] bits,
      input logic [MAX_TONES-1:0] leak, input logic flagacc, input logic [COUNTER_W-1:0] counter,
      input logic [PC_W-1:0] pc);
    branch_out_t result;
    logic [MAX_TONES-1:0] tested;
    logic taken;
    logic below;
    tested = (branch.leak ? leak : bits) & branch.mask;
    if (branch.parity) begin
      taken = (^tested) == branch.value[0];
    end else begin
      taken = tested == (branch.value & branch.mask);
    end
    below = counter < branch.limit;
    result.aborts = 1'b0;
    result.counter_next = '0;
    if (!flagacc) begin
      result.sel    = taken ? SEL_TAKEN : SEL_FALL;
      result.target = taken ? branch.taken_target : pc + PC_W'(1);
    end else if (branch.policy[1] && below) begin
      result.sel          = SEL_POLICY;
      result.target       = branch.repeat_target;
      result.counter_next = counter + COUNTER_W'(1);
    end else begin
      result.sel = SEL_POLICY;
      result.target = branch.policy_target;
      result.aborts  = (branch.policy == POLICY_ABORT) || (branch.policy == POLICY_REPEAT_THEN_ABORT);
    end
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Control state
  run_state_e run_state_q;
  abort_e abort_cause_q;
  logic [PC_W-1:0] host_pc_q;

  // Fetch and instruction register
  logic ir_valid_q;
  logic [INSTR_W-1:0] ir_q;
  logic [PC_W-1:0] ir_pc_q;
  logic [PC_W-1:0] fetch_pc_q;

  // WAIT progress and branch prefetch buffer
  logic wait_started_q;
  logic [TOFF_W-1:0] wait_count_q;
  logic wait_done_q;
  branch_sel_e wait_sel_q;
  logic [INSTR_W-1:0] prefetch_branch_q;
  logic [INSTR_W-1:0] prefetch_fall_q;
  logic [INSTR_W-1:0] prefetch_taken_q;
  logic [INSTR_W-1:0] prefetch_policy_q;
  logic [PC_W-1:0] prefetch_policy_pc_q;

  // Program state
  logic [NUM_REGS-1:0][REG_W-1:0] regs_q;
  logic [NUM_COUNTERS-1:0][COUNTER_W-1:0] counters_q;
  logic [TS_W-1:0] tref_q;
  logic [TS_W-1:0] rtime_q;
  logic [MAX_TONES-1:0] bits_q;
  logic [MAX_TONES-1:0] leak_q;
  logic flagacc_q;
  state_e [MAX_TONES-1:0] last_state_q;
  logic [MAX_TONES-1:0] last_flagged_q;
  logic [SHOT_W-1:0] next_shot_q;
  logic [CREDIT_W-1:0] record_credits_q;
  logic [SHOT_CREDIT_W-1:0] shot_credits_q;
  logic flush_q;

  // Program memory
  logic ram_en;
  logic ram_we;
  logic [PC_W-1:0] ram_addr;
  logic [INSTR_W-1:0] ram_wdata;
  logic [INSTR_W-1:0] ram_rdata;

  // Decode
  logic running;
  logic start;

  // Instruction views
  // Reserved fields are ignored, so each view leaves some bits unread.
  /* verilator lint_off UNUSEDSIGNAL */
  instr_timed_t timed;
  instr_wait_t wait_instr;
  instr_branch_t branch_instr;
  instr_send_t send_instr;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [TS_W-1:0] base_time;
  logic [DIFF_W-1:0] late_diff;
  logic late;
  logic [DIFF_W-1:0] until_diff;
  logic until_reached;
  logic [TS_W-1:0] setref_base;
  logic [3:0] tone_count;
  logic measure_error;
  logic measure_stall;
  logic [REG_W-1:0] loop_value;

  // WAIT decode
  logic wait_first;
  logic [TOFF_W-1:0] wait_elapsed;
  logic wait_error;
  logic [REG_W-1:0] wait_shot;
  logic [INSTR_W-1:0] follow_word;
  instr_branch_t follow_branch;
  logic follow_is_branch;
  logic [PC_W-1:0] policy_pc;
  logic tones_complete;
  logic [MAX_TONES-1:0] tones_ready;
  logic [MAX_TONES-1:0] tones_flagged;
  state_e [MAX_TONES-1:0] tones_state;
  logic peer_active;
  logic peer_complete;
  logic [1:0] peer_state;
  logic peer_flagged;
  logic [MAX_TONES-1:0] wait_bits;
  logic [MAX_TONES-1:0] wait_leak;
  logic wait_flagacc;

  // Branch outcomes
  // After a WAIT the successor comes from the buffer, so its target is not read, and a lone
  // BRANCH needs only its target.
  /* verilator lint_off UNUSEDSIGNAL */
  branch_out_t follow_out;
  branch_out_t branch_out;
  /* verilator lint_on UNUSEDSIGNAL */

  // Execute decisions
  ir_action_e ir_action;
  branch_sel_e buffer_sel;
  logic read_en;
  logic [PC_W-1:0] read_addr;
  logic exec_abort;
  abort_e exec_cause;
  logic [PC_W-1:0] exec_abort_pc;
  logic exec_halt;
  logic exec_irq;
  logic exec_send;
  logic [1:0] send_state;
  logic send_flagged;
  logic queue_insert;
  logic measure_go;
  logic reg_write;
  logic [REG_INDEX_W-1:0] reg_index;
  logic [REG_W-1:0] reg_value;
  logic counter_write;
  logic [1:0] counter_index;
  logic [COUNTER_W-1:0] counter_value;
  logic tref_write;
  logic wait_complete;
  logic branch_clear;
  logic wait_hold;
  logic set_done;
  logic late_event;
  logic order_event;
  logic load_prefetch_branch;
  logic load_prefetch_fall;
  logic load_prefetch_taken;
  logic load_prefetch_policy;

  // Aborts and stops
  logic timebase_abort;
  logic any_abort;
  abort_e any_cause;
  logic [PC_W-1:0] any_abort_pc;
  logic stop;
  logic discard;
  logic leave;
  logic [PC_W-1:0] current_pc;

  // Queue and slots
  logic queue_full;
  logic queue_conflict;
  trig_t queue_trig;
  logic [INSTR_W-1:0] buffer_word;
  logic [PC_W-1:0] buffer_pc;

  assign running = run_state_q == RUN_RUNNING;
  assign start = host_seq_start_i && !running;
  assign current_pc = ir_valid_q ? ir_pc_q : fetch_pc_q;

  assign timed = instr_timed_t'(ir_q);
  assign wait_instr = instr_wait_t'(ir_q);
  assign branch_instr = instr_branch_t'(ir_q);
  assign send_instr = instr_send_t'(ir_q);

  // Time arithmetic of TRIG, MEASURE, SETREF and WAITUNTIL
  // Each compare against now is formed as one sum of all its terms to keep a single carry chain.
  assign base_time = (timed.base == 2'd1) ? rtime_q : tref_q;
  assign late_diff = {1'b0, base_time} + DIFF_W'(timed.t) - {1'b0, ts_i} - DIFF_W'(2);
  assign late = late_diff[DIFF_W-1];
  assign until_diff = {1'b0, tref_q} + DIFF_W'(timed.t) - {1'b0, ts_i} - DIFF_W'(1);
  assign until_reached = until_diff[DIFF_W-1];
  assign setref_base = (timed.base == 2'd0) ? tref_q : (timed.base == 2'd1) ? rtime_q : ts_i;
  assign loop_value = regs_q[timed.reg_index] - REG_W'(1);

  // Check MEASURE fields and resources
  always_comb begin
    tone_count = '0;
    for (int tone = 0; tone < MAX_TONES; tone++) begin
      tone_count = tone_count + 4'(timed.tones[tone]);
    end
  end

  assign measure_error = (|(timed.tones & ~TONES_PRESENT)) || (timed.tones == '0)
      || (timed.length < LEN_W'(MIN_LENGTH)) || (timed.length > LEN_W'(MAX_WINDOW));
  assign measure_stall = queue_full || !acq_seq_win_ready_i
      || (record_credits_q < CREDIT_W'(tone_count)) || (shot_credits_q == '0);

  // WAIT progress
  logic [2**PEER_W-1:0] peers_usable;

  assign wait_first = !wait_started_q;
  assign wait_elapsed = wait_started_q ? wait_count_q : '0;
  assign wait_shot = regs_q[wait_instr.reg_index];
  assign peers_usable = PEERS_PRESENT & (2 ** PEER_W)'(host_seq_peer_en_i);
  assign wait_error = wait_instr.peer_mode ? !peers_usable[wait_instr.peer]
      : (|(wait_instr.tones & ~TONES_PRESENT));

  // Word after the WAIT
  // In the WAIT's first cycle the following word is only on the RAM output, so a BRANCH
  // resolved in that cycle reads it there. The rest of that path is a few gates.
  assign follow_word = wait_first ? ram_rdata : prefetch_branch_q;
  assign follow_branch = instr_branch_t'(follow_word);
  assign follow_is_branch = follow_branch.op == OP_BRANCH;
  assign policy_pc = (follow_branch.policy[1]
      && (counters_q[follow_branch.counter] < follow_branch.limit))
      ? follow_branch.repeat_target : follow_branch.policy_target;

  // Results of a completing WAIT
  assign tones_complete = &(tones_ready | ~wait_instr.tones);

  always_comb begin
    wait_bits = '0;
    wait_leak = '0;
    if (wait_instr.peer_mode) begin
      wait_bits[0] = peer_state == 2'(STATE_1);
      wait_leak[0] = peer_state == 2'(STATE_LEAK);
      wait_flagacc = flagacc_q || peer_flagged;
    end else begin
      for (int tone = 0; tone < MAX_TONES; tone++) begin
        wait_bits[tone] = wait_instr.tones[tone] && (tones_state[tone] == STATE_1);
        wait_leak[tone] = wait_instr.tones[tone] && (tones_state[tone] == STATE_LEAK);
      end
      wait_flagacc = flagacc_q || (|(wait_instr.tones & tones_flagged));
    end
  end

  assign follow_out = branch_eval(
      follow_branch,
      wait_bits,
      wait_leak,
      wait_flagacc,
      counters_q[follow_branch.counter],
      ir_pc_q + PC_W'(1)
  );
  assign branch_out = branch_eval(
      branch_instr, bits_q, leak_q, flagacc_q, counters_q[branch_instr.counter], ir_pc_q
  );

  // Execute
  always_comb begin
    ir_action            = IR_HOLD;
    buffer_sel           = wait_sel_q;
    read_en              = 1'b0;
    read_addr            = fetch_pc_q + PC_W'(1);
    exec_abort           = 1'b0;
    exec_cause           = ABORT_NONE;
    exec_abort_pc        = ir_pc_q;
    exec_halt            = 1'b0;
    exec_irq             = 1'b0;
    exec_send            = 1'b0;
    send_state           = send_instr.state;
    send_flagged         = send_instr.flagged;
    queue_insert         = 1'b0;
    measure_go           = 1'b0;
    reg_write            = 1'b0;
    reg_index            = timed.reg_index;
    reg_value            = timed.t[REG_W-1:0];
    counter_write        = 1'b0;
    counter_index        = branch_instr.counter;
    counter_value        = branch_out.counter_next;
    tref_write           = 1'b0;
    wait_complete        = 1'b0;
    branch_clear         = 1'b0;
    wait_hold            = 1'b0;
    set_done             = 1'b0;
    late_event           = 1'b0;
    order_event          = 1'b0;
    peer_active          = 1'b0;
    load_prefetch_branch = 1'b0;
    load_prefetch_fall   = 1'b0;
    load_prefetch_taken  = 1'b0;
    load_prefetch_policy = 1'b0;

    if (running && !ir_valid_q) begin
      ir_action = IR_RAM;
      read_en   = 1'b1;
    end else if (running) begin
      unique case (timed.op)
        OP_HALT: begin
          exec_halt = 1'b1;
        end

        OP_TRIG: begin
          if (late) begin
            exec_abort = 1'b1;
            exec_cause = ABORT_LATE;
            late_event = 1'b1;
          end else if (!queue_full) begin
            if (queue_conflict) begin
              exec_abort  = 1'b1;
              exec_cause  = ABORT_ORDER;
              order_event = 1'b1;
            end else begin
              queue_insert = 1'b1;
              ir_action    = IR_RAM;
              read_en      = 1'b1;
            end
          end
        end

        OP_MEASURE: begin
          if (measure_error) begin
            exec_abort = 1'b1;
            exec_cause = ABORT_PROGRAM;
          end else if (late) begin
            exec_abort = 1'b1;
            exec_cause = ABORT_LATE;
            late_event = 1'b1;
          end else if (!measure_stall) begin
            if (queue_conflict) begin
              exec_abort  = 1'b1;
              exec_cause  = ABORT_ORDER;
              order_event = 1'b1;
            end else begin
              queue_insert = 1'b1;
              measure_go   = 1'b1;
              reg_write    = 1'b1;
              reg_value    = next_shot_q;
              ir_action    = IR_RAM;
              read_en      = 1'b1;
            end
          end
        end

        OP_WAIT: begin
          wait_hold = 1'b1;

          // Prefetch the BRANCH and its successors
          if (wait_elapsed == '0) begin
            load_prefetch_branch = 1'b1;
            read_en              = 1'b1;
          end else if (follow_is_branch) begin
            if (wait_elapsed == TOFF_W'(1)) begin
              load_prefetch_fall = 1'b1;
              read_en            = 1'b1;
              read_addr          = follow_branch.taken_target;
            end else if (wait_elapsed == TOFF_W'(2)) begin
              load_prefetch_taken = 1'b1;
              read_en             = 1'b1;
              read_addr           = policy_pc;
            end else if (wait_elapsed == TOFF_W'(3)) begin
              load_prefetch_policy = 1'b1;
            end
          end

          // Complete, resolve the BRANCH or time out
          if (wait_error) begin
            exec_abort = 1'b1;
            exec_cause = ABORT_PROGRAM;
          end else if (wait_done_q) begin
            if (wait_elapsed >= TOFF_W'(PREFETCH_CYCLES)) begin
              ir_action = IR_BUFFER;
              wait_hold = 1'b0;
              read_en   = 1'b1;
              read_addr = buffer_pc + PC_W'(1);
            end
          end else begin
            peer_active = wait_instr.peer_mode;
            if (wait_instr.peer_mode ? peer_complete : tones_complete) begin
              wait_complete = 1'b1;
              if (follow_is_branch) begin
                branch_clear  = 1'b1;
                counter_write = 1'b1;
                counter_index = follow_branch.counter;
                counter_value = follow_out.counter_next;
                if (follow_out.aborts) begin
                  exec_abort    = 1'b1;
                  exec_cause    = ABORT_FLAGGED;
                  exec_abort_pc = ir_pc_q + PC_W'(1);
                end else if (wait_elapsed >= TOFF_W'(PREFETCH_CYCLES)) begin
                  ir_action  = IR_BUFFER;
                  buffer_sel = follow_out.sel;
                  wait_hold  = 1'b0;
                  read_en    = 1'b1;
                  read_addr  = buffer_pc + PC_W'(1);
                end else begin
                  set_done = 1'b1;
                end
              end else if (wait_elapsed == '0) begin
                ir_action = IR_RAM;
                wait_hold = 1'b0;
              end else begin
                ir_action = IR_FOLLOW;
                wait_hold = 1'b0;
              end
            end else if (wait_elapsed == wait_instr.t) begin
              ir_action = IR_EMPTY;
              wait_hold = 1'b0;
              read_en   = 1'b1;
              read_addr = wait_instr.timeout_target;
            end
          end
        end

        OP_BRANCH: begin
          branch_clear  = 1'b1;
          counter_write = 1'b1;
          if (branch_out.aborts) begin
            exec_abort = 1'b1;
            exec_cause = ABORT_FLAGGED;
          end else if (branch_out.target == ir_pc_q + PC_W'(1)) begin
            ir_action = IR_RAM;
            read_en   = 1'b1;
          end else begin
            ir_action = IR_EMPTY;
            read_en   = 1'b1;
            read_addr = branch_out.target;
          end
        end

        OP_SEND: begin
          if (!send_instr.immediate && (32'(send_instr.tone) >= NUM_TONES)) begin
            exec_abort = 1'b1;
            exec_cause = ABORT_PROGRAM;
          end else begin
            exec_send = 1'b1;
            if (!send_instr.immediate) begin
              send_state   = last_state_q[send_instr.tone];
              send_flagged = last_flagged_q[send_instr.tone];
            end
            ir_action = IR_RAM;
            read_en   = 1'b1;
          end
        end

        OP_SETREF: begin
          tref_write = 1'b1;
          ir_action  = IR_RAM;
          read_en    = 1'b1;
        end

        OP_WAITUNTIL: begin
          if (until_reached) begin
            ir_action = IR_RAM;
            read_en   = 1'b1;
          end
        end

        OP_JUMP: begin
          ir_action = IR_EMPTY;
          read_en   = 1'b1;
          read_addr = timed.t[PC_W-1:0];
        end

        OP_LOOP: begin
          reg_write = 1'b1;
          reg_value = loop_value;
          read_en   = 1'b1;
          if (loop_value != '0) begin
            ir_action = IR_EMPTY;
            read_addr = timed.t[PC_W-1:0];
          end else begin
            ir_action = IR_RAM;
          end
        end

        OP_SET: begin
          reg_write = 1'b1;
          ir_action = IR_RAM;
          read_en   = 1'b1;
        end

        OP_IRQ: begin
          exec_irq  = 1'b1;
          ir_action = IR_RAM;
          read_en   = 1'b1;
        end

        default: begin
          exec_abort = 1'b1;
          exec_cause = ABORT_PROGRAM;
        end
      endcase
    end
  end

  // Select the branch successor from the buffer
  always_comb begin
    unique case (buffer_sel)
      SEL_TAKEN: begin
        buffer_word = prefetch_taken_q;
        buffer_pc   = follow_branch.taken_target;
      end
      SEL_POLICY: begin
        buffer_word = prefetch_policy_q;
        buffer_pc   = prefetch_policy_pc_q;
      end
      default: begin
        buffer_word = prefetch_fall_q;
        buffer_pc   = ir_pc_q + PC_W'(2);
      end
    endcase
  end

  // Combine aborts, halt and host stop
  // The instruction of the cycle has its effects first. A host stop or a timebase jump then
  // discards the trigger queue, including a trigger inserted in the same cycle.
  assign timebase_abort = running && acq_seq_tb_jump_i;
  assign any_abort = exec_abort || timebase_abort;
  assign any_cause = exec_abort ? exec_cause : ABORT_TIMEBASE;
  assign any_abort_pc = exec_abort ? exec_abort_pc : current_pc;
  assign stop = host_seq_stop_i && running && !any_abort && !exec_halt;
  assign discard = any_abort || stop || acq_seq_tb_jump_i;
  assign leave = any_abort || stop || exec_halt;

  // Program memory port
  always_comb begin
    if (running) begin
      ram_en    = read_en && !leave;
      ram_we    = 1'b0;
      ram_addr  = read_addr;
      ram_wdata = host_seq_prog_i.wdata;
    end else if (start) begin
      ram_en    = 1'b1;
      ram_we    = 1'b0;
      ram_addr  = host_seq_start_pc_i;
      ram_wdata = host_seq_prog_i.wdata;
    end else begin
      ram_en    = host_seq_prog_i.valid;
      ram_we    = host_seq_prog_i.write;
      ram_addr  = host_seq_prog_i.addr;
      ram_wdata = host_seq_prog_i.wdata;
    end
  end

  eqr_ram_1p #(
      .DEPTH(PROG_DEPTH),
      .WIDTH(INSTR_W)
  ) u_program (
      .clk    (clk),
      .en_i   (ram_en),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  assign seq_host_prog_rdata_o = ram_rdata;

  // Run state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_state_q   <= RUN_HALTED;
      abort_cause_q <= ABORT_NONE;
      host_pc_q     <= '0;
    end else if (start) begin
      run_state_q   <= RUN_RUNNING;
      abort_cause_q <= ABORT_NONE;
      host_pc_q     <= host_seq_start_pc_i;
    end else if (any_abort) begin
      run_state_q   <= RUN_ABORTED;
      abort_cause_q <= any_cause;
      host_pc_q     <= any_abort_pc;
    end else if (exec_halt) begin
      run_state_q <= RUN_HALTED;
      host_pc_q   <= ir_pc_q;
    end else if (stop) begin
      run_state_q <= RUN_STOPPED;
      host_pc_q   <= current_pc;
    end else if (running) begin
      host_pc_q <= current_pc;
    end
  end


  // Instruction register and fetch address
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ir_valid_q <= 1'b0;
      ir_q       <= '0;
      ir_pc_q    <= '0;
      fetch_pc_q <= '0;
    end else if (start) begin
      ir_valid_q <= 1'b0;
      fetch_pc_q <= host_seq_start_pc_i;
    end else if (leave) begin
      ir_valid_q <= 1'b0;
    end else if (running) begin
      if (read_en) begin
        fetch_pc_q <= read_addr;
      end
      unique case (ir_action)
        IR_RAM: begin
          ir_valid_q <= 1'b1;
          ir_q       <= ram_rdata;
          ir_pc_q    <= fetch_pc_q;
        end
        IR_BUFFER: begin
          ir_valid_q <= 1'b1;
          ir_q       <= buffer_word;
          ir_pc_q    <= buffer_pc;
        end
        IR_FOLLOW: begin
          ir_valid_q <= 1'b1;
          ir_q       <= prefetch_branch_q;
          ir_pc_q    <= ir_pc_q + PC_W'(1);
        end
        IR_EMPTY: begin
          ir_valid_q <= 1'b0;
        end
        default: begin
        end
      endcase
    end
  end

  // WAIT progress
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_started_q <= 1'b0;
      wait_count_q   <= '0;
      wait_done_q    <= 1'b0;
      wait_sel_q     <= SEL_FALL;
    end else begin
      wait_started_q <= wait_hold && !leave && !start;
      if (wait_hold) begin
        wait_count_q <= wait_elapsed + TOFF_W'(1);
      end
      if (!wait_hold || leave || start) begin
        wait_done_q <= 1'b0;
      end else if (set_done) begin
        wait_done_q <= 1'b1;
        wait_sel_q  <= follow_out.sel;
      end
    end
  end

  // Prefetch buffer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefetch_branch_q    <= '0;
      prefetch_fall_q      <= '0;
      prefetch_taken_q     <= '0;
      prefetch_policy_q    <= '0;
      prefetch_policy_pc_q <= '0;
    end else begin
      if (load_prefetch_branch) begin
        prefetch_branch_q <= ram_rdata;
      end
      if (load_prefetch_fall) begin
        prefetch_fall_q <= ram_rdata;
      end
      if (load_prefetch_taken) begin
        prefetch_taken_q     <= ram_rdata;
        prefetch_policy_pc_q <= policy_pc;
      end
      if (load_prefetch_policy) begin
        prefetch_policy_q <= ram_rdata;
      end
    end
  end

  // General registers and repeat counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_q     <= '0;
      counters_q <= '0;
    end else if (start) begin
      regs_q     <= '0;
      counters_q <= '0;
    end else begin
      if (reg_write) begin
        regs_q[reg_index] <= reg_value;
      end
      if (counter_write) begin
        counters_q[counter_index] <= counter_value;
      end
    end
  end

  // Time reference and result time
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tref_q  <= '0;
      rtime_q <= '0;
    end else if (start) begin
      tref_q  <= ts_i;
      rtime_q <= ts_i;
    end else begin
      if (tref_write) begin
        tref_q <= setref_base + TS_W'(timed.t);
      end
      if (wait_complete) begin
        rtime_q <= ts_i;
      end
    end
  end

  // Result bits, flag accumulator and last states
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bits_q         <= '0;
      leak_q         <= '0;
      flagacc_q      <= 1'b0;
      last_state_q   <= {MAX_TONES{STATE_0}};
      last_flagged_q <= '0;
    end else if (start) begin
      bits_q         <= '0;
      leak_q         <= '0;
      flagacc_q      <= 1'b0;
      last_state_q   <= {MAX_TONES{STATE_0}};
      last_flagged_q <= '0;
    end else begin
      if (branch_clear) begin
        bits_q    <= '0;
        leak_q    <= '0;
        flagacc_q <= 1'b0;
      end else if (wait_complete) begin
        bits_q    <= wait_bits;
        leak_q    <= wait_leak;
        flagacc_q <= wait_flagacc;
      end
      if (wait_complete && !wait_instr.peer_mode) begin
        for (int tone = 0; tone < MAX_TONES; tone++) begin
          if (wait_instr.tones[tone]) begin
            last_state_q[tone]   <= tones_state[tone];
            last_flagged_q[tone] <= tones_flagged[tone];
          end
        end
      end
    end
  end

  // Shot ids and credits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_shot_q      <= '0;
      record_credits_q <= CREDIT_W'(RECORD_CREDITS);
      shot_credits_q   <= SHOT_CREDIT_W'(SHOT_CREDITS);
    end else begin
      if (host_seq_next_shot_valid_i) begin
        next_shot_q <= host_seq_next_shot_i;
      end else if (measure_go) begin
        next_shot_q <= next_shot_q + SHOT_W'(1);
      end
      if (measure_go || stream_seq_record_done_i) begin
        record_credits_q <= record_credits_q - (measure_go ? CREDIT_W'(tone_count) : '0)
            + CREDIT_W'(stream_seq_record_done_i);
      end
      if (measure_go || stream_seq_shot_done_i) begin
        shot_credits_q <= shot_credits_q - SHOT_CREDIT_W'(measure_go)
            + SHOT_CREDIT_W'(stream_seq_shot_done_i);
      end
    end
  end

  // Host notices, link send and error increments
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_host_irq_halt_o    <= 1'b0;
      seq_host_irq_abort_o   <= 1'b0;
      seq_host_irq_soft_o    <= 1'b0;
      seq_host_irq_stopped_o <= 1'b0;
      seq_host_irq_code_o    <= '0;
      seq_link_send_o        <= '0;
      seq_err_o              <= '0;
      flush_q                <= 1'b0;
    end else begin
      seq_host_irq_halt_o    <= exec_halt && !any_abort;
      seq_host_irq_abort_o   <= any_abort;
      seq_host_irq_soft_o    <= exec_irq;
      seq_host_irq_stopped_o <= stop;
      if (exec_irq) begin
        seq_host_irq_code_o <= timed.t[7:0];
      end
      seq_link_send_o.valid <= exec_send;
      if (exec_send) begin
        seq_link_send_o.state   <= send_state;
        seq_link_send_o.flagged <= send_flagged;
      end
      seq_err_o.late    <= ERR_INC_W'(late_event);
      seq_err_o.order   <= ERR_INC_W'(order_event);
      seq_err_o.aborted <= ERR_INC_W'(any_abort);
      flush_q           <= discard;
    end
  end

  assign seq_host_state_o       = run_state_q;
  assign seq_host_abort_cause_o = abort_cause_q;
  assign seq_host_pc_o          = host_pc_q;
  assign seq_host_next_shot_o   = next_shot_q;
  assign seq_acq_flush_o        = flush_q;

  // Window arm and shot notice
  always_comb begin
    seq_acq_win_o.time_ts     = base_time + TS_W'(timed.t);
    seq_acq_win_o.offset      = timed.offset;
    seq_acq_win_o.length      = timed.length;
    seq_acq_win_o.tag.shot    = next_shot_q;
    seq_acq_win_o.tag.tones   = timed.tones;
    seq_acq_win_o.tag.capture = timed.capture;
  end

  assign seq_acq_win_valid_o = measure_go;
  assign seq_stream_armed_o.valid = measure_go;
  assign seq_stream_armed_o.tag = seq_acq_win_o.tag;

  // Trigger queue
  always_comb begin
    queue_trig          = '0;
    queue_trig.valid    = 1'b1;
    queue_trig.channel  = timed.channel;
    queue_trig.waveform = timed.waveform;
    queue_trig.offset   = timed.offset;
  end

  eqr_seq_trig_queue u_trig_queue (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ts_i                  (ts_i),
      .core_queue_insert_i   (queue_insert),
      .core_queue_base_i     (base_time),
      .core_queue_offset_i   (timed.t),
      .core_queue_trig_i     (queue_trig),
      .core_queue_readout_i  (measure_go),
      .core_queue_shot_i     (next_shot_q),
      .core_queue_discard_i  (discard),
      .queue_core_full_o     (queue_full),
      .queue_core_conflict_o (queue_conflict),
      .trig_o                (trig_o),
      .queue_acq_left_valid_o(seq_acq_trig_left_valid_o),
      .queue_acq_left_shot_o (seq_acq_trig_left_shot_o)
  );

  // Result slots
  eqr_seq_results u_results (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .core_results_prepare_i  (measure_go),
      .core_results_tones_i    (timed.tones),
      .core_results_shot_i     (next_shot_q),
      .disc_seq_result_s12_i   (disc_seq_result_s12_i),
      .acq_seq_null_i          (acq_seq_null_i),
      .core_results_wait_shot_i(wait_shot),
      .results_core_ready_o    (tones_ready),
      .results_core_flagged_o  (tones_flagged),
      .results_core_state_o    (tones_state)
  );

  // Peer frames
  eqr_seq_peer u_peer (
      .core_peer_active_i  (peer_active && !wait_error),
      .core_peer_index_i   (wait_instr.peer),
      .core_peer_expected_i(wait_shot[LINKSEQ_W-1:0]),
      .core_peer_tref_i    (tref_q),
      .core_peer_earliest_i(wait_instr.earliest),
      .link_seq_head_i     (link_seq_head_i),
      .seq_link_pop_o      (seq_link_pop_o),
      .peer_core_complete_o(peer_complete),
      .peer_core_state_o   (peer_state),
      .peer_core_flagged_o (peer_flagged)
  );

endmodule
