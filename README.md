# Eder-QRS

Eder-QRS is an eight-tone qubit readout and feedback sequencer for one readout
feedline, written in SystemVerilog for IHP SG13G2 at one 80 MHz clock. It
demodulates a 320 MS/s complex ADC stream (four samples per cycle) for up to
eight tones, integrates each tone against a calibrated kernel, assigns one of
three states with an optional early decision, and runs a timed feedback program
that branches on the results and issues pulse triggers. Results are exchanged
with up to seven peer chips over a framed link and sent as records over 64-bit
AXI4-Stream, with optional raw capture. The block is configured over APB4 with
shadow calibration banks.

```
 adc_* ─► acq_front ─► demod (NCO + mix) ─► integrator ─► discriminator ─┬─► sequencer ─► trig_*
 ts_* ───────┘  │ ▲                                                       │      │  ▲   └─► link ─► link_tx_*
                │ └──────── window arm, null windows ◄─────────────────────┼──────┘  └── link ◄─ link_rx_*
                └─ raw capture tap ─────────────────────────────────────► stream ─► m_axis_*
 apb ◄─► host (shadow and active banks, counters, irq) ─► calibration of every unit
```

## Features

- Acquisition front with overrange and gap detection, DC offset and 2x2 IQ
  correction, cable delay in whole cycles and samples, a four-deep window queue
  and windows that open on their exact sample, back to back at full rate.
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
  credits, so a record is never dropped; raw capture of one window at a time,
  dropped whole and counted when the buffer is busy.
- Thirteen saturating error counters and an interrupt with status and enable.

The specification is `doc/interface.rst`. The pipeline and unit interfaces are
described in `doc/microarchitecture.rst`, the tests in `doc/verification.rst`
and the review findings in `doc/design_review.rst`. Software uses the register
header `sw/eqr_regs.h`.

## Builds

The build is set by three defines read by `rtl/eqr_pkg.sv`:
`EQR_NUM_TONES` (1 to 8, default 8), `EQR_MAX_WINDOW` (64 to 512, default 256)
and `EQR_NUM_PEERS` (0 to 7, default 7). The make variables `NUM_TONES`,
`MAX_WINDOW` and `NUM_PEERS` pass them to the tests. The RTL file lists are
`rtl/eqr.f` (design) and `rtl/eqr_sva.f` (bound checkers).

## Running

The test command is:

```
make lint test elab
```

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the default build and each range end |
| `make test` | the model's known-answer test, the NCO, integrator and sequencer unit tests, and the top-level suite on the default build and each range end |
| `make elab` | Yosys elaboration of each build, rejecting latches, loops, undriven and multiply driven nets |
| `make coverage` | line, branch and cover-point coverage of the top-level suite |
| `make formal` | SymbiYosys proofs at small sizes |
| `make mutants` | the mutants of `dv/mutants/mutants.tsv` marked for CI |
| `make synth`, `make pnr` | OpenROAD flow synthesis and timing, and layout of a reduced build (outside CI) |

The tools are Verilator 5, slang, Yosys with `read_slang`, SymbiYosys with
Yices, GCC, Python 3 with NumPy and, for `synth` and `pnr`, the OpenROAD flow
scripts with the IHP SG13G2 PDK.

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Feedback latency, 256-cycle windows, eight tones, WAIT, BRANCH, TRIG at RTIME + 3 | at most 16 cycles | 15 cycles (min, median and max over 48 shots) | `make tb-test` (`feedback_latency`) |
| Smallest TRIG offset from RTIME after WAIT and BRANCH | | 3 cycles (RTIME + 2 aborts LATE) | `make tb-test` (`feedback_latency`) |
| Early decisions, eight tones, thresholds from cycle 15 | reported | 233 of 256 results early, median decision cycle 15 | `make tb-test` (`early_latency`) |
| Assigned state against the model outside the guard band, 10,000 shots per tone at SNR 2, 4 and 8 | identical | 0 mismatches at each SNR | `make tb-test` (`accuracy_low`, `accuracy_mid`, `accuracy_high`) |
| Integrated IQ against the bit-true model | within 2 LSB | 0 LSB on every record | `make tb-test` |
| Integrated IQ against the ideal double-precision model | within 2 LSB | up to 567 LSB (missed, see below) | `make tb-test` (`eight_tones`) |
| NCO worst spur | 80 dB below the tone | 113.4 dB below the tone | `make nco-test` |
| Line and branch coverage of the RTL, default build | 90% | 99.5% of lines (1,448 of 1,456), 98.1% of branches (527 of 537), 13 of 13 cover points | `make coverage` |
| Fault mix, 2,000 shots on eight tones | no hang, no lost or duplicated record, no unflagged mismatch | none of these | `make tb-test` (`fault_mix`) |

## Known issues

- The integrated IQ deviates from an ideal double-precision result (exact sine
  and cosine, unrounded IQ correction) by up to 567 output LSB in the
  `eight_tones` scenario, against a target of 2 LSB. The design computes the
  specified arithmetic exactly and matches the bit-true model to 0 LSB. The
  deviation comes from the 16-bit NCO and the 14-bit corrected samples against
  a 32-bit output scaled to the accumulator's full range.
- The proof `stream_records` (one record per enabled tone, in order) is
  bounded at depth 11, which holds one shot of two tones but not a full shot
  queue. The other three proofs close unbounded.
- Synthesis of the full default build did not finish during the first run of
  `make synth`, so full-size cell counts and timing are not yet measured. A
  reduced build (`make synth EQR_NUM_TONES=1 EQR_MAX_WINDOW=64
  EQR_NUM_PEERS=1`) synthesized to 394,544 cells and failed setup at the slow
  corner before placement (data pins only): discriminator stage 11
  (-5.27 ns) and stage 10 (-0.86 ns), the sequencer's program memory output
  through the fused BRANCH abort into the trigger queue (-2.25 ns), and mixer
  stage 5 (-1.22 ns). The path from program and table read data to `prdata`
  (-0.23 ns) is fixed. The mixer and the discriminator were then restructured
  (lane products registered in stage 5, the radius test split across stages
  11 and 12, products at operand width) and have not been timed again. Yosys
  builds full-width array multipliers, so Booth mapping in the flow is the
  next step, and the sequencer needs the BRANCH after a WAIT resolved from a
  register in the WAIT's first cycle.
- The per-tone logic is about 245,000 cells, far above the estimate in the
  Eder-QRS architecture, section Budgets, mostly in the NCO, the mixer and the
  discriminator. Layout of the whole block is therefore out of reach of
  `make pnr` at full size, and a layout of the reduced build has not
  completed.
- The specification does not yet fix the cycle in which a queued trigger frees
  its entry, the program counter reported for a TIMEBASE abort, or the cycle
  in which the window queue frees an entry. The design and the model agree on
  all three in every scenario run.
