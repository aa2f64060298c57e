// Error counters

module eqr_host_counters
  import eqr_pkg::*;
#(
    parameter int INDEX_W = 5
) (
    input logic clk,
    input logic rst_n,

    // Error counter increments
    input err_inc_t acq_err_i,
    input err_inc_t disc_err_i,
    input err_inc_t seq_err_i,
    input err_inc_t link_err_i,
    input err_inc_t stream_err_i,

    // Clear
    input logic               host_counters_clear_i,
    input logic [INDEX_W-1:0] host_counters_index_i,

    // Counts
    output logic [NUM_ERR-1:0][ERR_CNT_W-1:0] counters_host_count_o,
    output logic                              counters_host_event_o
);

  localparam int SOURCES = 5;
  localparam int SUM_W = ERR_INC_W + $clog2(SOURCES);
  localparam int TOTAL_W = ERR_CNT_W + 1;

  typedef logic [NUM_ERR-1:0][ERR_INC_W-1:0] err_array_t;

  err_array_t [SOURCES-1:0] increment;
  logic       [NUM_ERR-1:0] counter_event;

  // Gather increments
  assign increment[0] = err_array_t'(acq_err_i);
  assign increment[1] = err_array_t'(disc_err_i);
  assign increment[2] = err_array_t'(seq_err_i);
  assign increment[3] = err_array_t'(link_err_i);
  assign increment[4] = err_array_t'(stream_err_i);

  for (genvar index = 0; index < NUM_ERR; index++) begin : g_counter
    localparam logic [INDEX_W-1:0] COUNTER_INDEX = INDEX_W'(index);

    logic [ERR_CNT_W-1:0] count_q;
    logic [    SUM_W-1:0] events;
    logic [  TOTAL_W-1:0] total;
    logic                 clear;

    // Sum sources
    always_comb begin
      events = '0;
      for (int source = 0; source < SOURCES; source++) begin
        events = events + SUM_W'(increment[source][index]);
      end
    end

    assign total = TOTAL_W'(count_q) + TOTAL_W'(events);
    assign clear = host_counters_clear_i && (host_counters_index_i == COUNTER_INDEX);
    assign counter_event[index] = (events != '0);

    // Count with saturation
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q <= '0;
      end else if (clear) begin
        count_q <= '0;
      end else if (counter_event[index]) begin
        count_q <= total[TOTAL_W-1] ? '1 : total[ERR_CNT_W-1:0];
      end
    end

    assign counters_host_count_o[index] = count_q;
  end

  assign counters_host_event_o = |counter_event;

endmodule
