// APB4 host driver

package eqr_tb_apb_pkg;

  import eqr_tb_pkg::*;

  class eqr_tb_apb;
    typedef enum {
      PHASE_IDLE,
      PHASE_SETUP,
      PHASE_ACCESS
    } phase_e;

    virtual eqr_tb_if bus;
    phase_e phase;
    bit write;
    bit [15:0] addr;
    bit [31:0] wdata;
    bit [3:0] strobe;
    int wait_cycles;
    bit completed;
    bit [31:0] rdata;
    bit slverr;
    bit [31:0] noise;
    int accesses;
    int strobed_reads;

    function new(virtual eqr_tb_if bus);
      this.bus = bus;
      phase = PHASE_IDLE;
      noise = 32'h1D87_2B41;
    endfunction

    function void start(bit write, int addr, bit [31:0] data, int strobe);
      this.write = write;
      this.addr = addr[15:0];
      this.wdata = write ? data : '0;
      this.strobe = strobe[3:0];
      phase = PHASE_SETUP;
      wait_cycles = 0;
    endfunction

    function bit busy();
      return phase != PHASE_IDLE;
    endfunction

    function void abort();
      phase = PHASE_IDLE;
      completed = 0;
    endfunction

    // Drive one cycle of the bus
    function void drive(bit in_reset);
      noise = {noise[30:0], noise[31] ^ noise[21] ^ noise[1] ^ noise[0]};
      bus.pprot = noise[2:0];
      case (phase)
        PHASE_SETUP, PHASE_ACCESS: begin
          bus.psel = 1'b1;
          bus.penable = phase == PHASE_ACCESS;
          bus.pwrite = write;
          bus.paddr = addr;
          bus.pwdata = wdata;
          bus.pstrb = strobe;
        end
        default: begin
          // Hold a write to START_PC open through reset, which must never complete
          bus.psel = in_reset;
          bus.penable = in_reset;
          bus.pwrite = in_reset ? 1'b1 : noise[5];
          bus.paddr = in_reset ? 16'h0010 : noise[23:8];
          bus.pwdata = noise;
          bus.pstrb = in_reset ? 4'hF : noise[7:4];
        end
      endcase
    endfunction

    // Sample the response, after the outputs of the cycle have settled
    function bit sample ();
      completed = 0;
      if (phase == PHASE_ACCESS) begin
        if (bus.pready) begin
          completed = 1;
          rdata = bus.prdata;
          slverr = bus.pslverr;
          accesses++;
          if (!write && strobe != 4'h0) strobed_reads++;
        end else begin
          wait_cycles++;
        end
      end
      return completed;
    endfunction

    function void advance();
      if (phase == PHASE_SETUP) phase = PHASE_ACCESS;
      else if (completed) phase = PHASE_IDLE;
    endfunction
  endclass

endpackage
