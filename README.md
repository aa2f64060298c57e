# Eder-QRS

Eder-QRS is an eight-tone qubit readout and feedback sequencer for one readout
feedline, written in SystemVerilog for IHP SG13G2 at one 80 MHz clock. It
demodulates a 320 MS/s complex ADC stream (four samples per cycle) for up to
eight tones, integrates each tone against a calibrated kernel, assigns one of
three states with an optional early decision, and runs a timed feedback program
that branches on the results and issues pulse triggers. Results are exchanged
with up to seven peer chips over a framed link and sent as records over 64-bit
AXI4-Stream. The block is configured over APB4 with shadow calibration banks.

```
 adc_* ─► acq_front ─► demod (NCO + mix) ─► integrator ─► discriminator ─┬─► sequencer ─► trig_*
 ts_* ───────┘  ▲                                                          │      │  ▲   └─► link ─► link_tx_*
                └──────────── window arm ◄─────────────────────────────────┼──────┘  └── link ◄─ link_rx_*
                                                                           └─► stream ─► m_axis_*
 apb ◄─► host (shadow and active banks, counters, irq) ─► calibration of every unit
```

## Features

- Acquisition front with overrange and gap detection, DC offset and 2x2 IQ
  correction, cable delay in whole cycles and samples, a four-deep window queue
  and windows that open on their exact sample.
- Stateless, phase-coherent NCO per tone (phase from the timestamp, 256-entry
  quarter-wave table with first-order correction) and an exact four-lane mix.
- Per-tone kernel and threshold tables of MAX_WINDOW entries in two banks,
  exact accumulation and sequential early decision on the primary axis.
- Discriminator with rotation and scale, three linear boundaries with a guard
  margin, a radius outlier test and a confidence code.
- Feedback sequencer with a 1,024-entry program memory, four result slots per
  tone, WAIT with timeout, BRANCH with four flag policies and repeat counters,
  a time-sorted 16-entry trigger queue, and prefetch so that a dependent
  trigger leaves 15 cycles after a window's last sample.
- Result link with CRC-8, sequence numbers, loss marks and an 8-deep receive
  queue per peer.
- Record builder in shot and tone order with a 256-beat record FIFO guarded by
  credits, so a record is never dropped.

The specification is `doc/interface.rst`. The review table is
`doc/design_review.rst`.

## Builds

The build is set by three defines read by `rtl/eqr_pkg.sv`:
`EQR_NUM_TONES` (1 to 8, default 8), `EQR_MAX_WINDOW` (64 to 512, default 256)
and `EQR_NUM_PEERS` (0 to 7, default 7). The make variables `NUM_TONES`,
`MAX_WINDOW` and `NUM_PEERS` pass them to the tests.

## Running

The test command is:

```
make lint test elab
```

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the default build and each range end |
| `make test` | the model's known-answer test, the NCO unit test and the top-level testbench |
| `make elab` | Yosys elaboration of each build, rejecting latches, loops, undriven and multiply driven nets |

The tools are Verilator 5, slang, Yosys with `read_slang`, GCC and Python 3
with NumPy.

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Feedback latency, full window, eight tones, TRIG at RTIME + 3 | at most 16 cycles | 15 cycles (min, median and max) | `make tb-test` |
| NCO worst spur | 80 dB below the tone | 113.4 dB below the tone | `make nco-test` |
| Integrated IQ against the bit-true model | within 2 LSB | 0 LSB over 8,000 records | `make tb-test` |
| Integrated IQ against the ideal double-precision model | within 2 LSB | up to 567 LSB (missed, see below) | `make tb-test` |

## Known issues

- The integrated IQ deviates from an ideal double-precision result (exact sine
  and cosine, unrounded IQ correction) by up to 567 output LSB in the
  eight-tone scenario, against a target of 2 LSB. The design computes the
  specified arithmetic exactly and matches the bit-true model to 0 LSB. The
  deviation comes from the 16-bit NCO and the 14-bit corrected samples against
  a 32-bit output scaled to the accumulator's full range.
- Raw capture is not built yet.
