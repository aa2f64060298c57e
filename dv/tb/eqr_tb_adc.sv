// ADC, timebase and peer port driver

package eqr_tb_adc_pkg;

  import eqr_tb_pkg::*;

  localparam int LINK_LINE = 8;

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

    // Link from each peer's send to its receive port, a fixed number of cycles long
    bit line_valid[7][LINK_LINE];
    bit [15:0] line_data[7][LINK_LINE];
    int line_head;

    function new(virtual eqr_tb_if bus, int peer_ports);
      this.bus = bus;
      this.peer_ports = peer_ports;
      flush();
    endfunction

    // Drop the frames still on the links, at the start of a scenario
    function void flush();
      line_head = 0;
      for (int port = 0; port < 7; port++) begin
        for (int slot = 0; slot < LINK_LINE; slot++) begin
          line_valid[port][slot] = 1'b0;
          line_data[port][slot]  = 16'h0;
        end
      end
    endfunction

    // Pass each peer's send through its link, so that a frame sent now is on the port delay cycles later
    function void delay_links();
      for (int port = 0; port < 7; port++) begin
        int delay = eqr_stim_peer_delay(port);
        int tap;
        if (delay < 0 || delay >= LINK_LINE) begin
          eqr_tb_log::error($sformatf("peer port %0d delay %0d out of range", port, delay));
          delay = 0;
        end
        line_valid[port][line_head] = rx_valid[port][0];
        line_data[port][line_head] = rx_data[port][15:0];
        tap = (line_head - delay + LINK_LINE) % LINK_LINE;
        rx_valid[port] = int'(line_valid[port][tap]);
        rx_data[port] = int'(line_data[port][tap]);
      end
      line_head = (line_head + 1) % LINK_LINE;
    endfunction

    // Drive the inputs of this cycle and keep exactly what went on the pins
    function void drive();
      eqr_stim_cycle(ts, sync, valid, adc_i, adc_q, ovr, rx_valid, rx_data);
      delay_links();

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
        if (rx_valid[port] != 0) eqr_stim_port_frame(ts, port, rx_data[port]);
      end
    endfunction

    function void to_model();
      eqr_model_cycle(ts, sync, valid, adc_i, adc_q, ovr, rx_valid, rx_data);
    endfunction
  endclass

endpackage
