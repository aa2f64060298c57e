// Stream netlist testbench

`timescale 1ns / 1ps

module eqr_stream_netlist_tb;
  import eqr_pkg::*;

  localparam int RESET_CYCLES = 4;
  localparam int KNOWN_CYCLES = 64;
  localparam int ARMED_W = $bits(armed_shot_t);
  localparam int RESULT_W = $bits(result_t);
  localparam int NULL_W = $bits(null_evt_t);
  localparam int GROUP_W = $bits(cap_group_t);
  localparam int TAP_W = $bits(cap_tap_t);

  logic                              clk;
  logic                              rst_n;
  logic     [           ARMED_W-1:0] armed;
  logic     [MAX_TONES*RESULT_W-1:0] results;
  logic     [            NULL_W-1:0] null_event;
  logic                              record_done;
  logic                              shot_done;
  err_inc_t                          errors;
  logic     [             TAP_W-1:0] tap;
  logic                              tvalid;
  logic                              tready;
  logic     [            AXIS_W-1:0] tdata;
  logic                              tlast;

  int                                failures;
  int                                checks;

  // Port names as in the netlist, where structs are flat vectors
  eqr_stream u_stream (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .seq_stream_armed_i      (armed),
      .disc_stream_result_s12_i(results),
      .acq_stream_null_i       (null_event),
      .stream_seq_record_done_o(record_done),
      .stream_seq_shot_done_o  (shot_done),
      .stream_err_o            (errors),
      .acq_stream_tap_s4_i     (tap),
      .m_axis_tvalid           (tvalid),
      .m_axis_tready           (tready),
      .m_axis_tdata            (tdata),
      .m_axis_tlast            (tlast)
  );

  initial begin
    clk = 1'b0;
    forever #6.25 clk = !clk;
  end

  task automatic check(input bit condition, input string what);
    checks++;
    if (!condition) begin
      failures++;
      $display("netlist: eqr_stream FAIL at %0t: %s", $time, what);
    end
  endtask

  // Check every control output for unknown bits
  task automatic check_known(input string when);
    check(!$isunknown(tvalid), {"m_axis_tvalid unknown ", when});
    check(!$isunknown(tlast), {"m_axis_tlast unknown ", when});
    check(!$isunknown(record_done), {"stream_seq_record_done_o unknown ", when});
    check(!$isunknown(shot_done), {"stream_seq_shot_done_o unknown ", when});
    check(!$isunknown(errors), {"stream_err_o unknown ", when});
  endtask

  // Drive unknown payloads with every valid bit low
  task automatic idle_inputs();
    armed = 'x;
    armed[ARMED_W-1] = 1'b0;
    results = 'x;
    for (int tone = 0; tone < MAX_TONES; tone++) begin
      results[tone*RESULT_W+RESULT_W-1] = 1'b0;
    end
    null_event = 'x;
    null_event[NULL_W-1] = 1'b0;
    tap = 'x;
    tap[GROUP_W-1] = 1'b0;
    tap[2*GROUP_W-1] = 1'b0;
  endtask

  initial begin
    failures = 0;
    checks   = 0;

    // Hold reset with payloads unknown and every register at X
    $display("netlist: eqr_stream reset from X");
    rst_n  = 1'b0;
    tready = 1'b0;
    idle_inputs();
    repeat (RESET_CYCLES) @(negedge clk);
    check_known("in reset");

    // Leave reset with the sink ready in random cycles
    rst_n = 1'b1;
    for (int cycle = 0; cycle < KNOWN_CYCLES; cycle++) begin
      tready = 1'($urandom_range(1));
      @(negedge clk);
      check_known($sformatf("in cycle %0d after reset", cycle));
    end
    check(tvalid === 1'b0, "m_axis_tvalid high with nothing armed");
    $display("netlist: eqr_stream control outputs checked for %0d cycles after reset, %0d failures",
             KNOWN_CYCLES, failures);

    if (failures == 0) begin
      $display("netlist: eqr_stream PASSED, %0d checks", checks);
    end else begin
      $display("netlist: eqr_stream FAILED, %0d of %0d checks", failures, checks);
    end
    $finish;
  end

endmodule
