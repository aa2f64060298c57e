// NCO unit testbench

module tb_nco;
  import eqr_pkg::*;

  logic clk;
  logic rst_n;
  cfg_nco_t cfg_nco;
  logic [TS_W-1:0] ts_s1;
  logic [LANES-1:0][NCO_W-1:0] cos_s4;
  logic [LANES-1:0][NCO_PAIR_W-1:0] sum_s4;
  logic [LANES-1:0][NCO_PAIR_W-1:0] diff_s4;
  logic [LANES-1:0][NCO_W-1:0] sin_s4;
  int pair_errors;

  eqr_nco u_nco (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_nco_i          (cfg_nco),
      .acq_nco_ts_s1_i    (ts_s1),
      .nco_demod_cos_s4_o (cos_s4),
      .nco_demod_sum_s4_o (sum_s4),
      .nco_demod_diff_s4_o(diff_s4)
  );

  // Recover sin from the pre-adds, which must also add up to twice cos
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic signed [NCO_PAIR_W:0] twice_sin;
      twice_sin = (NCO_PAIR_W + 1)'($signed(sum_s4[lane])) -
          (NCO_PAIR_W + 1)'($signed(diff_s4[lane]));
      sin_s4[lane] = NCO_W'(twice_sin >>> 1);
    end
  end

  // Count the lanes whose pre-adds do not add up to twice cos
  function automatic int pair_mismatches();
    int count;
    count = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      if ((NCO_PAIR_W + 1)'($signed(
              sum_s4[lane]
          )) + (NCO_PAIR_W + 1)'($signed(
              diff_s4[lane]
          )) != (NCO_PAIR_W + 1)'($signed(
              {cos_s4[lane], 1'b0}
          )) || sum_s4[lane][0] != diff_s4[lane][0]) begin
        if (pair_errors + count < 10) begin
          $display("tb_nco: lane %0d sum %0d and diff %0d do not match cos %0d", lane,
                   $signed(sum_s4[lane]), $signed(diff_s4[lane]), $signed(cos_s4[lane]));
        end
        count++;
      end
    end
    return count;
  endfunction

  localparam int DRAIN_CYCLES = 8;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  initial begin
    string stim_path;
    string resp_path;
    int stim_file;
    int resp_file;
    int fields;
    int cycles;
    logic [PHASE_W-1:0] freq;
    logic [PHASE_W-1:0] phase;
    logic [TS_W-1:0] ts;

    if (!$value$plusargs("stim=%s", stim_path) || !$value$plusargs("resp=%s", resp_path)) begin
      $fatal(1, "tb_nco: +stim= and +resp= are required");
    end
    stim_file = $fopen(stim_path, "r");
    resp_file = $fopen(resp_path, "w");
    if (stim_file == 0 || resp_file == 0) begin
      $fatal(1, "tb_nco: cannot open %s or %s", stim_path, resp_path);
    end

    // Record the output format ahead of the samples
    $fdisplay(resp_file, "format %0d %0d", LANES, NCO_W);

    // Hold reset for a few cycles
    pair_errors = 0;
    rst_n = 1'b0;
    cfg_nco = '0;
    ts_s1 = '0;
    repeat (3) @(negedge clk);
    rst_n  = 1'b1;

    // Drive one stimulus line per cycle and log the outputs of that cycle
    cycles = 0;
    while (1) begin
      @(negedge clk);
      fields = $fscanf(stim_file, "%h %h %h\n", freq, phase, ts);
      if (fields != 3) begin
        break;
      end
      cfg_nco.freq = freq;
      cfg_nco.phase = phase;
      ts_s1 = ts;
      $fdisplay(resp_file, "%h %h", cos_s4, sin_s4);
      pair_errors += pair_mismatches();
      cycles++;
      if (cycles % 20000 == 0) begin
        $display("tb_nco: %0d cycles", cycles);
      end
    end

    // Flush the pipeline
    for (int drain = 0; drain < DRAIN_CYCLES; drain++) begin
      $fdisplay(resp_file, "%h %h", cos_s4, sin_s4);
      pair_errors += pair_mismatches();
      @(negedge clk);
    end

    $fclose(stim_file);
    $fclose(resp_file);
    $display("tb_nco: %0d stimulus cycles done", cycles);
    if (pair_errors != 0) begin
      $fatal(1, "tb_nco: %0d outputs whose pre-adds do not match cos", pair_errors);
    end
    $display("tb_nco: pre-adds match cos on every output");
    $finish;
  end

endmodule
