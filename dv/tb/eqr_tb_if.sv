// Testbench signal bundle

interface eqr_tb_if (
    input logic clk
);
  logic rst_n;

  logic adc_valid;
  logic [3:0][11:0] adc_i;
  logic [3:0][11:0] adc_q;
  logic [3:0] adc_ovr;
  logic [47:0] ts;
  logic ts_sync;

  logic trig_valid;
  logic [3:0] trig_channel;
  logic [7:0] trig_waveform;
  logic [1:0] trig_offset;

  logic link_tx_valid;
  logic [15:0] link_tx_data;
  logic [6:0] link_rx_valid;
  logic [6:0][15:0] link_rx_data;

  logic psel;
  logic penable;
  logic pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  logic m_axis_tvalid;
  logic m_axis_tready;
  logic [63:0] m_axis_tdata;
  logic m_axis_tlast;

  logic irq;

  int stream_errors = 0;

  // Stream beat held under back-pressure
  property stream_beat_held;
    @(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
        m_axis_tdata
    ) && $stable(
        m_axis_tlast
    );
  endproperty

  assert_stream_beat_held :
  assert property (stream_beat_held)
  else begin
    stream_errors++;
    $display("stream beat dropped or changed while tready was low, at %0t", $time);
  end

endinterface
