// Trigger and link TX monitors

package eqr_tb_monitors_pkg;

  import eqr_tb_pkg::*;

  typedef struct {
    longint ts;
    int channel;
    int waveform;
    int offset;
  } eqr_tb_trigger_t;

  typedef struct {
    longint ts;
    int frame;
  } eqr_tb_frame_t;

  class eqr_tb_trigger_monitor;
    virtual eqr_tb_if bus;
    eqr_tb_trigger_t expected[$];
    int compared;

    function new(virtual eqr_tb_if bus);
      this.bus = bus;
    endfunction

    function void flush();
      expected.delete();
    endfunction

    // Hand a trigger on the port to the feedline model
    function void sample (longint now);
      if (bus.trig_valid)
        eqr_stim_trigger(now, int'(bus.trig_channel), int'(bus.trig_waveform),
                         int'(bus.trig_offset));
    endfunction

    function void check(longint now);
      eqr_tb_trigger_t item;
      while (eqr_model_pop_trigger(
          item.ts, item.channel, item.waveform, item.offset
      ) != 0) begin
        expected.push_back(item);
      end

      // Report predictions whose cycle has passed
      while (expected.size() > 0 && expected[0].ts < now) begin
        eqr_tb_log::error($sformatf(
                          "trigger expected at ts %0d (channel %0d, waveform %0d, offset %0d) not seen",
                          expected[0].ts,
                          expected[0].channel,
                          expected[0].waveform,
                          expected[0].offset
                          ));
        void'(expected.pop_front());
      end

      if (!bus.trig_valid) return;
      if (expected.size() == 0 || expected[0].ts != now) begin
        eqr_tb_log::error($sformatf(
                          "unexpected trigger at ts %0d (channel %0d, waveform %0d, offset %0d)",
                          now,
                          bus.trig_channel,
                          bus.trig_waveform,
                          bus.trig_offset
                          ));
        return;
      end
      item = expected.pop_front();
      compared++;
      if (item.channel != int'(bus.trig_channel) || item.waveform != int'(bus.trig_waveform) ||
          item.offset != int'(bus.trig_offset))
        eqr_tb_log::error($sformatf(
                          "trigger at ts %0d is channel %0d waveform %0d offset %0d, expected %0d %0d %0d",
                          now,
                          bus.trig_channel,
                          bus.trig_waveform,
                          bus.trig_offset,
                          item.channel,
                          item.waveform,
                          item.offset
                          ));
    endfunction
  endclass

  class eqr_tb_link_monitor;
    virtual eqr_tb_if bus;
    eqr_tb_frame_t expected[$];
    int compared;

    function new(virtual eqr_tb_if bus);
      this.bus = bus;
    endfunction

    function void flush();
      expected.delete();
    endfunction

    function void check(longint now);
      eqr_tb_frame_t item;
      while (eqr_model_pop_frame(
          item.ts, item.frame
      ) != 0) begin
        expected.push_back(item);
      end

      // Report predictions whose cycle has passed
      while (expected.size() > 0 && expected[0].ts < now) begin
        eqr_tb_log::error(
            $sformatf(
            "link frame 0x%04h expected at ts %0d not seen", expected[0].frame[15:0], expected[0].ts
            ));
        void'(expected.pop_front());
      end

      if (!bus.link_tx_valid) return;
      if (expected.size() == 0 || expected[0].ts != now) begin
        eqr_tb_log::error($sformatf("unexpected link frame 0x%04h at ts %0d", bus.link_tx_data, now
                          ));
        return;
      end
      item = expected.pop_front();
      compared++;
      if (item.frame[15:0] != bus.link_tx_data)
        eqr_tb_log::error($sformatf(
                          "link frame at ts %0d is 0x%04h, expected 0x%04h",
                          now,
                          bus.link_tx_data,
                          item.frame[15:0]
                          ));
    endfunction
  endclass

endpackage
