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
  correction to 1/16 ADC LSB, cable delay in whole cycles and samples, a
  four-deep window queue and windows that open on their exact sample, back to
  back at full rate.
- Stateless, phase-coherent 20-bit NCO per tone (phase from the timestamp,
  256-entry quarter-wave table with a slope table for the first-order
  correction) and an exact four-lane mix rounded once per window cycle.
- Per-tone kernel and threshold tables of MAX_WINDOW entries in two banks,
  exact accumulation and sequential early decision on the primary axis. The
  integrated IQ has 8 LSB per ADC LSB of constant input and stays within 2 LSB
  of an ideal double-precision result by a bound given term by term.
- Discriminator with rotation and scale, three linear boundaries with a guard
  margin, a radius outlier test and a confidence code.
- Feedback sequencer with a 1,024-entry program memory, four result slots per
  tone, WAIT with timeout, BRANCH with four flag policies and repeat counters,
  a time-sorted 16-entry trigger queue, and prefetch so that a dependent
  trigger leaves 15 cycles after a window's last sample. The program memory's
  output is registered before decode, and a TRIG at RTIME + 3 after a WAIT and
  its BRANCH is met however soon the result arrives.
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
| `make synth`, `make pnr` | OpenROAD flow synthesis and timing, and layout unit by unit (outside CI) |
| `make netlist-test` | the laid-out units' netlists from X in Icarus, and one top-level scenario with each netlist in place of its RTL (outside CI, after `make pnr`) |

`make pnr` lays out one unit at a time at the default build size, because the
whole block is far past what the flow routes in two hours. `PNR_UNITS` names
the units (`eqr_link` and `eqr_stream` by default), each laid out from the one
`syn/config.mk` and `syn/constraints.sdc`.

The tools are Verilator 5, slang, Yosys with `read_slang`, SymbiYosys with
Yices, GCC, Python 3 with NumPy and, for `synth` and `pnr`, the OpenROAD flow
scripts with the IHP SG13G2 PDK.

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Feedback latency, 256-cycle windows, eight tones, WAIT, BRANCH, TRIG at RTIME + 3 | at most 16 cycles | 15 cycles (min, median and max over 48 triggers) | `make tb-test` (`feedback_latency`) |
| TRIG at RTIME + 3 after a WAIT completing 0 to 4 or more cycles after its start | met on its exact cycle | met in every case, tone and peer WAITs | `make tb-test` (`wait_done_at_once`) |
| Early decisions, eight tones, thresholds from cycle 15 | reported | 233 of 256 results early, median decision cycle 15 | `make tb-test` (`early_latency`) |
| Assigned state against the model outside the guard band, 10,000 shots per tone at three SNRs | identical | 0 mismatches at each SNR | `make tb-test` (`accuracy_low`, `accuracy_mid`, `accuracy_high`) |
| Integrated IQ against the ideal double-precision model, every record without OVERRANGE, SATURATED or TIMEBASE | within 2 LSB | at most 1 LSB (0.67 LSB before the ideal's rounding) in every scenario, on the default build, MAX_WINDOW 64 and 512 and one tone | `make tb-test`, `make tb-test-ends` (`precision_phase` and every other scenario) |
| Integrated IQ against the bit-true model | equal | 0 LSB on every record | `make tb-test` |
| Resolution, one ADC LSB of constant input, full-scale real weight over MAX_WINDOW cycles | at least 8 LSB | 8 LSB | `make tb-test` (`precision_resolution`) |
| NCO worst spur | 80 dB below the tone | 119.9 dB below the tone | `make nco-test` |
| Fault mix, 2,000 shots on eight tones | no hang, no lost or duplicated record, no unflagged mismatch | none of these | `make tb-test` (`fault_mix`) |
| Line and branch coverage of the RTL, default build | 90% | 99.9% of lines (1,537 of 1,538), 98.7% of branches (540 of 547), 16 of 16 cover points | `make coverage` |
| Proofs at NUM_TONES 2, MAX_WINDOW 64, NUM_PEERS 1 | pass | `link_rxq`, `seq_results` and `seq_wait` unbounded, `stream_records` bounded at depth 11 | `make formal` |
| Mutants | every row killed or proved equivalent, at most two waived | 27 killed, 1 proved equivalent, 2 waived | `make mutants`, `scripts/mutants.py` |
| `m_axis_tready` slack at the slow corner, with its input delay | not negative | +5.65 ns, and no path to an SRAM pin | `make synth` (unit `eqr_stream`) |
| Layout of `eqr_link`, default build | routed, no DRC, no negative slack at either corner | 16,221 cells, 0 router DRC violations, setup +2.25 ns slow and +5.48 ns fast, hold +0.47 ns slow and +0.19 ns fast | `make pnr` (`PNR_UNITS=eqr_link`) |
| Layout of `eqr_stream`, default build | routed, no DRC, no negative slack at either corner | 23,533 cells and 6 two-port SRAM macros, 0 router DRC violations, setup +1.19 ns slow and +5.01 ns fast, hold -0.055 ns slow (1 endpoint) and -0.049 ns fast (3 endpoints), missed | `make pnr` (`PNR_UNITS=eqr_stream`) |
| Netlist of `eqr_link` and `eqr_stream` from X | every control output known after reset, one top-level scenario passes | both pass (`link_exchange`, `backpressure`) | `make netlist-test` |

Synthesis figures per unit and the multiplier list are in
`doc/microarchitecture.rst`, section Synthesis results.

## Known issues

- Synthesis of the full default build (`make synth`) has not completed. Its
  one run ended early in Yosys and was not repeated. From the one-tone run
  times it needs about two hours, twice the hour aimed at, because every tone
  is its own module copy after elaboration. No full-size cell count or timing
  is given, and the per-unit runs in `doc/microarchitecture.rst` stand in for
  it.
- Per-tone logic is far above the estimate of the Eder-QRS architecture,
  section Budgets. One tone of the demodulator (NCO and mixer) synthesizes to
  135,602 cells and one tone of the discriminator to 42,486 (`make synth` unit
  runs), so a full build is about 1.6 million cells.
- The mixer's product stage misses the slow corner before placement by
  0.065 ns register to register, because each NCO output bit drives 100 to 130
  loads unbuffered. The discriminator's boundary stage, which missed by
  6.04 ns, now has +3.75 ns. These were the second attempt at both paths. The
  remaining fix is a copy of the NCO output registers per product, and a
  layout of the demodulator has not been run to show whether placement
  buffering closes it.
- Paths that start at a unit input carry the port's 5 ns input delay in the
  unit runs, where at the top level they start at a register: the demodulator
  (-3.08 ns), the discriminator (-0.47 ns) and the sequencer's peer frame into
  the trigger queue (-0.86 ns). Their top-level slack is not measured until
  the full synthesis completes.
- Layout has run only for `eqr_link` and `eqr_stream`. The link was laid out
  with the earlier floorplan settings (core utilization 40%, density 0.60,
  macro halo 20 um). The stream's first layout with those settings stopped in
  global routing with 150 overflows next to its macro pins, and it was run
  again with a 40 um halo, 35% utilization and density 0.55. The other units
  have not been laid out.
- The second layout of `eqr_stream` routes with no DRC violation and meets
  setup, but misses hold by up to 0.055 ns at the slow corner and 0.049 ns at
  the fast corner, on capture data paths from `ram_sample_s5` into the data
  inputs (`A_DIN`) of the capture SRAM macros. The flow's hold repair did not
  fix these macro pins. This was the second attempt at the stream's layout.
- The proof `stream_records` is bounded at depth 11, which holds one shot of
  two tones but not a full shot queue or the wrap of its pointers.
- The mutant table has no rows in the link or the stream. Rows leave the table
  only when their line is gone, so the original draw's spread stands, and the
  one row drawn this time went to the unit with the fewest rows of its class.
- Two sequencer checker properties (`rtime_at_completion` and
  `timeout_sets_flag_and_rtime`) look one cycle ahead and could fire falsely if
  a reset falls between their two cycles. No run has shown it.
- The radix-4 Booth encoder appears twice, in the mixer and in the
  discriminator, once for each operand width.
