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
  correction) and an exact four-lane mix with three products per lane, whose
  sample pre-add the front forms once for all tones, rounded once per window
  cycle.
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
- Result link with CRC-8, sequence numbers, loss marks, an 8-deep receive
  queue per peer and a calibrated delay of 0 to 7 cycles per port, which the
  arrival times and the frames ignored after a timebase jump count.
- Record builder in shot and tone order with a 256-beat record FIFO guarded by
  credits, so a record is never dropped; raw capture of one window at a time,
  dropped whole and counted when the buffer is busy.
- Thirteen saturating error counters and an interrupt with status and enable.
  A register read returns every field as it stood in the read's setup phase,
  and the specification gives the first read that sees each change.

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
| `make lint` | the Verible format check of every RTL file, and Verilator `-Wall` and slang on the default build and each range end |
| `make test` | the model's known-answer test, the NCO, integrator and sequencer unit tests, and the top-level suite on the default build (with coverage) and each range end, side by side |
| `make elab` | Yosys elaboration of each build, rejecting latches, loops, undriven and multiply driven nets |
| `make coverage` | line, branch and cover-point coverage, read from the default build's run of `make test` |
| `make formal` | SymbiYosys proofs at small sizes |
| `make window-equiv` | the window queue against its form before the fanout rework, by induction (outside CI) |
| `make mutants` | the mutants of `dv/mutants/mutants.tsv` marked for CI |
| `make synth`, `make pnr` | OpenROAD flow synthesis and timing, and layout unit by unit (outside CI) |
| `make netlist-test` | the laid-out units' netlists from X in Icarus, and one top-level scenario with each netlist in place of its RTL (outside CI, after `make pnr`) |

`make pnr` lays out one unit at a time at the default build size, because the
whole block (1.7 million cells) is far past what the flow routes in two hours.
`PNR_UNITS` names the units (`eqr_link`, `eqr_stream`, `eqr_sequencer` and
`eqr_host` by default), each laid out from the one `syn/config.mk` and
`syn/constraints.sdc`.

The tools are Verilator 5, slang, Yosys with `read_slang`, SymbiYosys with
Yices and Bitwuzla, GCC, Python 3 with NumPy and, for `synth` and `pnr`, the OpenROAD flow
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
| Line and branch coverage of the RTL, default build | 90% | 98.6% of lines (1,662 of 1,685), 99.0% of branches (601 of 607), 19 of 19 cover points | `make coverage` |
| Proofs at NUM_TONES 2, MAX_WINDOW 64, NUM_PEERS 1 | pass | `link_rxq`, `seq_results`, `seq_wait` and `stream_records` with its four helper groups unbounded, `stream_records_reach` covers reached | `make formal` |
| Mutants, 38 rows in every unit, half in control logic | every row killed or proved equivalent, at most two waived | 34 killed, 1 proved equivalent, 2 waived, 1 surviving (M34), missed | `make mutants`, `scripts/mutants.py` |
| Planted flush-restore fault of the window queue (a deliberate test bug, applied to a copy) | caught | caught by `window_flush_open`, `_close`, `_arm`, `_jump` and `_collision` and by the equivalence proof | `scripts/mutants.py --table dv/mutants/planted.tsv run` |
| Window queue against its form before the fanout rework | equivalent | proved by 1-induction with no depth bound at NUM_TONES 2, MAX_WINDOW 64, NUM_PEERS 1 (119 s) | `make window-equiv` |
| Peer frames from J - 4 to J + 6 + D around a timebase jump, port delays 7 and 7, 0 and 0, 1 and 6, and a WAIT on a peer at delay 7 | model and design agree | agree | `make tb-test` (`link_delay_jump_max`, `link_delay_jump_zero`, `link_delay_jump_skew`, `link_delay_earliest`, `link_delay_aborted_send`, `link_delay_write`) |
| STATUS and IRQ_STATUS reads on every access after START, STOP, SWAP and a W1C | as the specification's read timing | as specified | `make tb-test` (`status_read_timing`) |
| Demodulator (NCO and mixer), one tone | at most 70,000 cells per tone | 89,950 cells (134,159 before), setup +2.262 ns slow and +5.316 ns fast before placement with 5 ns on every port, missed | `make synth SYN_VARIANT=t1_split EQR_TOP=eqr_demod EQR_NUM_TONES=1` |
| Discriminator, one tone | at most 20,000 cells per tone | 29,571 cells (43,868 before), setup +1.068 ns slow and +4.833 ns fast before placement with 5 ns on every port, missed | `make synth SYN_VARIANT=t1_eqr_discriminator EQR_TOP=eqr_discriminator EQR_NUM_TONES=1` |
| Timing of `eqr_link` with the port delays before placement, default build, 80 MHz | no negative slack | 15,240 cells, setup +3.039 ns slow and +5.649 ns fast with 5 ns on every port (all worst paths from `acq_link_tb_jump_i`), hold +0.066 ns slow and -0.086 ns fast before hold repair | `make synth SYN_VARIANT=link EQR_TOP=eqr_link` |
| Full default build synthesized, RTL before the lane copies and the area work | completes in about an hour, at most 1,000,000 cells | 1,695,666 cells and 23 SRAM macros, 46 minutes in Yosys | `make synth` |
| Timing of the full build before placement, 80 MHz | no negative slack | setup -7.732 ns slow (3,903 endpoints: 2,592 mixer products, 1,311 trigger queue entries from `ts_i`) and +3.922 ns fast, before the per-tone lane copies; hold -0.728 ns slow and -0.273 ns fast before hold repair | `make synth` |
| `m_axis_tready` slack at the slow corner, with its input delay | not negative | +5.611 ns in the full build, and no path to an SRAM pin | `make synth` |
| Timing of `eqr_sequencer` before placement, default build, 80 MHz, with 5 ns input and output delays | no negative slack | setup +0.172 ns slow (program memory read data to `seq_host_prog_rdata_o`), 0 failing endpoints at either corner, +3.958 ns register to register; hold -0.508 ns slow and -0.086 ns fast before hold repair | `make synth SYN_VARIANT=seq EQR_TOP=eqr_sequencer` |
| Layout of `eqr_link`, default build, before the jump window change | routed, no DRC, no negative slack at either corner | 16,189 cells, 0 router DRC violations, setup +2.649 ns slow and +5.661 ns fast, hold +0.394 ns slow and +0.193 ns fast | `make pnr` (`PNR_UNITS=eqr_link`) |
| Layout of `eqr_stream`, default build, with 4-entry result queues | routed, no DRC, no negative slack at either corner | 23,533 cells and 6 two-port SRAM macros, 0 router DRC violations, setup +1.19 ns slow and +5.01 ns fast, hold -0.055 ns slow (1 endpoint) and -0.049 ns fast (3 endpoints), missed | `make pnr` (`PNR_UNITS=eqr_stream`) |
| Netlists of `eqr_link`, `eqr_stream`, `eqr_sequencer` and `eqr_host` from X | every control output known after reset, one top-level scenario passes | all four pass (401, 326, 6,781 and 10,733 checks; `link_exchange`, `backpressure`, `feedback_latency`, `registers` and `access_after_reset`) | `make netlist-test` |

Synthesis figures per unit and the multiplier list are in
`doc/microarchitecture.rst`, section Synthesis results.

## Known issues

The block is short of release 1.0 on area, timing closure and layout, as the
first four items say. No data corruption or hang is known, and no test fails
outside this list.

- The demodulator and the discriminator are over their area budgets in the
  Eder-QRS architecture, section Budgets, after two attempts each. At one
  tone the demodulator is 89,950 cells against 70,000 per tone
  (`make synth SYN_VARIANT=t1_split EQR_TOP=eqr_demod EQR_NUM_TONES=1`),
  down from 134,159: mixer products 35,084, NCO slope correction 17,764, NCO
  tables 15,056, stage-6 sums 8,721, NCO phase 7,104, quadrant and pre-adds
  3,944. The discriminator is 29,571 cells against 20,000 per tone
  (`make synth SYN_VARIANT=t1_eqr_discriminator EQR_TOP=eqr_discriminator
  EQR_NUM_TONES=1`), down from 43,868, of which its products take about
  24,000. The breakdowns and every run are in `doc/microarchitecture.rst`,
  sections Demodulator area and Discriminator area. Two format changes that
  would cut further are written up there under Proposed format changes: the
  NCO slope format has been reviewed, the discriminator arithmetic has not,
  and neither is in the model or the RTL.
- The full default build has not been synthesized since the per-tone lane
  copies, the three-product mix and the discriminator area work, so its only
  figures (1,695,666 cells, setup -7.732 ns slow on the mixer products and on
  the trigger queue from `ts_i`) describe older RTL. The 1,000,000-cell
  budget of the full build is therefore unmeasured.
- Layout runs unit by unit, and no unit of the current RTL has a completed
  layout with sign-off timing. This landing started two layouts at its start,
  on the RTL and port budgets of that moment (5 ns on every unit port):
  the stream's was stopped after 3 h 21 min in detailed routing, with 24
  violations left after seven repair passes, as in its previous attempt. All
  of them are Metal3 spacing faults between input pins on the die's east edge
  (`disc_stream_result_s12_i`) and the VDD net of the power grid, so the pin
  placement and the grid of `syn/pdn.tcl` collide there. After global routing
  it had setup +0.96 ns and hold +0.10 ns with the 0.45 ns of extra hold
  uncertainty at its SRAM clock pins. The sequencer's was stopped after 2 h 58 min in its first
  detailed routing pass (22,845 violations at 80%) to free the machine for CI.
  After global routing it had setup -1.66 ns against 5 ns output delays, and
  -1.53 ns on `seq_host_next_shot_o` when timed against the current budgets,
  which its placement did not see. The host, with its die now sized for its
  pins, and the link with its port delays were not laid out, nor were the
  front, integrator, demodulator and discriminator. The best completed
  layouts are from earlier RTL: the link before the jump window change (no
  DRC violation, setup and hold met) and the stream with 4-entry result
  queues (hold missed by 0.055 ns slow and 0.049 ns fast at the capture SRAM
  data pins).
- The sequencer's MEASURE outputs to the front and the stream depend on the
  LATE compare of the top-level input `ts_i`, which has the top's 5 ns input
  delay, and pass combinationally through the sequencer. The unit port
  budgets in `syn/constraints.sdc` give this path its share of the cycle, and
  against them the sequencer's stopped layout was at -0.17 ns on
  `seq_stream_armed_o` after global routing.
- `window_flush_jump_stall` fails and is listed in `TB_KNOWN_FAILING`. A
  fifth MEASURE stalls on the full window queue when a timebase jump retires
  the four windows in it. The model lets it take a freed entry in the second
  cycle after the jump and expects a TIMEBASE null record, while the design
  does not execute it, so the shot has no id and later records are
  numbered one lower. The interface specification gives no cycle in which
  retired windows leave the queue relative to a stalled MEASURE, so neither
  side is known to be wrong. No record is lost: the MEASURE that never
  executes arms nothing.
- Mutant M34 (`eqr_stream.sv`, the record and capture grant) survives every
  scenario. The testbench checks records and capture beats in separate
  queues and never their order on the stream, although the interface
  specification sends a waiting record first.
- The testbench compares `irq_o` with a margin of 3 cycles, so a change of
  one cycle in its timing is not caught. A null window at the head that
  leaves one cycle late after an abort or stop is not caught either, because
  between the flush and the restart it changes only when records go out.
- The link and host netlist testbenches (`make netlist-test`) do not drive or
  check the new peer delay port, and the link and host netlists they were last
  run on predate it.
- The link's rule for frames around a timebase jump assumes that every peer
  sees the jump in the same cycle as this block and that each port's delay
  in `PEER_DELAY` is set to the delay of its link (interface specification,
  section Result link).
- Times past 2^48 - 1 are not defined (interface specification, section Time
  and samples). The design compares trigger times as 49-bit sums and stores
  them in 48 bits, so a trigger scheduled across the wrap is accepted and
  leaves after the wrap, where the model aborts it LATE. No scenario crosses
  the wrap.
- At eight tones the front's timestamp register drives about 263 loads in the
  eight NCOs, and, as measured before the three-product mix, each corrected
  sample bit drove 110 to 165 Booth row pins. Both are left to buffering.
- The shared Booth row modules stop short of placing their rows, because the
  hierarchical synthesis keeps module boundaries. Before the area work the
  discriminator was 3.3% larger in cells than with the encoder written in
  place (`make synth SYN_VARIANT=disc1 EQR_TOP=eqr_discriminator
  EQR_NUM_TONES=1`).
- The proofs run at two tones. At eight tones the record builder is checked
  by its bound checker in simulation only.
- Verilator 5.052 does not check a consequent joined by `||` after a
  multi-cycle antecedent. The one property of that shape was rewritten, and
  no other property in `rtl/sva/` has it.
- `.ci/run` has not been timed to its end, on eight cores or pinned to two,
  so whether it meets about 30 minutes on eight cores and two hours on two is
  unknown. On a clean clone with one layout run beside it, it reached the end
  of the default build's suite in 21 minutes.
