// ADC, timebase and peer port driver

package eqr_tb_adc_pkg;

  import eqr_tb_pkg::*;

  class eqr_tb_adc;
    virtual eqr_tb_if bus;
    int peer_ports;
    longint ts;
    int sync;
    int valid;
    int adc_i[4];
    int adc_q[4];
    int ovr;
    int rx_valid[7];
    int rx_data[7];

    function new(virtual eqr_tb_if bus, int peer_ports);
      this.bus = bus;
      this.peer_ports = peer_ports;
    endfunction

    // Drive the inputs of this cycle and keep exactly what went on the pins
    function void drive();
      eqr_stim_cycle(ts, sync, valid, adc_i, adc_q, ovr, rx_valid, rx_data);

      bus.ts = ts[47:0];
      bus.ts_sync = sync[0];
      bus.adc_valid = valid[0];
      bus.adc_ovr = ovr[3:0];
      for (int lane = 0; lane < 4; lane++) begin
        bus.adc_i[lane] = adc_i[lane][11:0];
        bus.adc_q[lane] = adc_q[lane][11:0];
      end
      for (int port = 0; port < 7; port++) begin
        bus.link_rx_valid[port] = port < peer_ports ? rx_valid[port][0] : 1'b0;
        bus.link_rx_data[port]  = port < peer_ports ? rx_data[port][15:0] : 16'h0;
      end

      ts = longint'(bus.ts);
      sync = int'(bus.ts_sync);
      valid = int'(bus.adc_valid);
      ovr = int'(bus.adc_ovr);
      for (int lane = 0; lane < 4; lane++) begin
        adc_i[lane] = int'($signed(bus.adc_i[lane]));
        adc_q[lane] = int'($signed(bus.adc_q[lane]));
      end
      for (int port = 0; port < 7; port++) begin
        rx_valid[port] = int'(bus.link_rx_valid[port]);
        rx_data[port]  = int'(bus.link_rx_data[port]);
      end
    endfunction

    function void to_model();
      eqr_model_cycle(ts, sync, valid, adc_i, adc_q, ovr, rx_valid, rx_data);
    endfunction
  endclass

endpackage
