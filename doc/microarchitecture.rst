Microarchitecture
=================

The block is one synchronous design on ``clk``. The datapath is a fixed
pipeline from the ADC port to the result slots, and every unit between them
passes one ADC cycle per clock. Stage numbers count register stages from the
ADC port, so a signal with the suffix ``_s6`` is a register output valid six
cycles after the port cycle it belongs to.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - Stage
     - Unit
     - Work
   * - 1
     - ``eqr_acq_front``
     - input register of the ADC, timestamp and sync, timebase check, window
       start compare
   * - 2
     - ``eqr_acq_front``
     - DC subtraction, lane masks and sample flags
   * - 3
     - ``eqr_acq_front``
     - IQ matrix products
   * - 4
     - ``eqr_acq_front``, ``eqr_nco``
     - sum, round and saturate of the corrected lanes; NCO sine and cosine for
       the same cycle; kernel RAM address
   * - 5
     - ``eqr_demod``
     - lane mix, four complex products per tone
   * - 6
     - ``eqr_demod``
     - masked sum with the carried lanes into one value per window cycle;
       kernel word registered
   * - 7
     - ``eqr_integ_lane``
     - weight product and scaled thresholds
   * - 8
     - ``eqr_integ_lane``
     - accumulation and early-decision compares
   * - 9
     - ``eqr_disc_lane``
     - output rounding, saturation to 18 bits and centring
   * - 10
     - ``eqr_disc_lane``
     - rotation and scale
   * - 11
     - ``eqr_disc_lane``
     - three boundaries and the radius test
   * - 12
     - ``eqr_disc_lane``
     - state, margin, confidence and flags into the result register
   * - 12 to 15
     - ``eqr_sequencer``
     - WAIT and BRANCH resolve in the result cycle, the TRIG from the prefetch
       buffer enters the trigger queue, the trigger output register

The NCO is five stages deep and computes its phase two cycles ahead from the
stage-1 timestamp, so its output meets the corrected lanes in stage 4. The
front flags a window TIMEBASE when a jump falls within 8 cycles before it,
which covers the lookahead.

Window cycles
-------------

A window whose first sample is not on lane 0 has window cycles that straddle
two ADC cycles. The front describes each ADC cycle with two lane masks. The
lanes in ``lo_mask`` complete the window cycle in progress, together with the
sum carried from the previous ADC cycle, and the lanes in ``hi_mask`` start the
next window cycle. The demodulator sums both groups in stage 6 and emits one
exact value per window cycle, with the window-cycle index and the window's tag
(shot id, tone mask, capture bit). A window that ends and a window that starts
in the same ADC cycle use the two masks of that cycle.

Null windows
------------

Null windows never enter the datapath. The front retires them from its window
queue as events carrying the tag and the cause, at most one per cycle, in arm
order. A null window behind a real window retires only after that window has
opened. The events go to the sequencer's result slots and to the record
builder. The record builder restores the specification's order from the shot
order of MEASURE, which the sequencer passes to it when it arms a window, so a
null window's records always follow the records of the windows armed before
it.

Records and credits
-------------------

The record builder keeps three queues: the armed shots (8 entries), the null
windows (8 entries) and the results of each tone (4 entries). For the shot at
the head it takes each enabled tone in ascending order, from the null queue
when the shot was retired as null and from the tone's result queue otherwise,
and writes two beats into the record FIFO. The sequencer holds 128 record
credits and 8 shot credits, and MEASURE stalls while either is short, so the
FIFO and the queues never overflow. The bound checkers assert this.

The record FIFO and the capture buffer each read their RAM into a three-entry
prefetch buffer (``eqr_stream_prefetch``). A read is issued only while the
registered occupancy of that buffer, with the read in flight counted, is below
three. ``m_axis_tready`` therefore reaches only the buffer's pop, the packet
owner and the output register, and never a RAM enable or address. The third
entry keeps one beat per cycle across the one-cycle RAM read latency.

Sequencer
---------

``eqr_sequencer`` holds the run state, aborts, stop and the host notices, and
connects its sub-modules: ``eqr_seq_fetch`` (program memory, fetch address,
instruction register and prefetch buffer), ``eqr_seq_exec`` (the execute
decision), ``eqr_seq_wait`` (WAIT and the BRANCH that follows it),
``eqr_seq_branch`` (branch resolution), ``eqr_seq_state`` (registers,
counters, time references, result bits and credits), ``eqr_seq_results``
(result slots), ``eqr_seq_peer`` (WAIT on a peer) and ``eqr_seq_trig_queue``
(sorted trigger queue and output register).

The program memory is a single-port SRAM whose read data goes straight into
the instruction register. Sequential instructions issue one per cycle, and a
taken transfer costs one idle cycle. While a WAIT stalls, the engine fetches
the BRANCH after it and that BRANCH's three possible successors into a buffer,
so that the branch resolves in the cycle the WAIT completes and the successor
executes in the next cycle. Results reach the WAIT check through a bypass in
the cycle they leave the discriminator.

The trigger queue keeps 16 entries sorted by time. A new trigger is compared
with every entry in one cycle and inserted at its place, and the head is moved
into the output register in the cycle before it is due.

Memories
--------

RAMs are instantiated only through ``eqr_ram_1p`` and ``eqr_ram_2p``, which
hold a behavioural model for simulation. When ``EQR_SRAM_MACROS`` is defined,
as in the synthesis flow, arrays over 4,096 bits go instead to
``eqr_ram_1p_macro`` or ``eqr_ram_2p_macro``. These pick the smallest SG13G2
SRAM macro depth that holds the array and place as many macros side by side as
the width needs.

.. list-table::
   :header-rows: 1

   * - Memory
     - Wrapper
     - Size (default build)
   * - Program
     - ``eqr_ram_1p``
     - 1,024 x 64
   * - Kernel and thresholds, two banks per tone
     - ``eqr_ram_1p``
     - 256 x 64
   * - Record FIFO
     - ``eqr_ram_2p``
     - 256 x 64
