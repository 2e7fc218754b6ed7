# Kembs-QCU

Kembs-QCU is an eight-channel, instruction-driven qubit control and readout
sequencer in SystemVerilog for ASAP7 at 320 MHz. Each channel runs its own
program and builds every pulse from the parameters of its instructions: a
four-frame NCO, an envelope with stretch and interpolation, amplitude scaling
and an output conditioning chain, at four 16-bit samples per cycle on its I
and Q DAC lanes. Two readout inputs demodulate ADC samples into single-shot
outcomes that steer conditional instructions on every channel.

The specification is `doc/specification.rst`, the ports and registers are in
`doc/interface.rst`, and the design review table is `doc/design_review.rst`.
Software sees the block through `sw/kq_regs.h`.

## Block diagram

```
 AXI4-Lite --> kq_host_regs --register bus--> register block of every unit
 AXI4 slave -> kq_mem_port --memory bus--> program banks, envelope copies, weights
                              +----------------- kq_channel x8 ------------------+
 trig_i ----> kq_trigger --+  | kq_prog_fetch -> kq_decode -> queue -> kq_issue   |
 kq_timebase --------------+->|   kq_nco (4 frames, feedback rules) -+            |
 kq_barrier <------------->+  |   kq_env (envelope, slew, mixing) ---+-> kq_cond  |
                              |   kq_cond: matrix, FIR, IIR, saturation, skew -> DAC
                              +-------^----------------------------+-------------+
                              outcomes|                RDO requests|
 adc x2 -> kq_ro_demod x2 -> results -> kq_meas (outcome register) and kq_stats
                                      -> kq_capture -> AXI4 master
 every unit -> error events -> kq_errlog -> registers, irq_o
```

## Features

The features below are built and tested, at the top level or in a unit
testbench.

* Program store: two banks of 1,024 instructions per channel in SRAM macros,
  one instruction per cycle, decode of every illegal instruction into a halt,
  END with an atomic bank swap whose arm waits for accepted host writes.
* Timed issue engine: 48-bit time base, START at once or at an absolute time
  with the refusal rule, WAIT, SYNC on filtered triggers, barriers with
  identical masks and timeouts, conditional instructions with the deadline
  rule, stop, halts with exact zero at the DAC.
* NCO bank: four frames with 32-bit accumulators, four phases per cycle, a
  quarter-wave table with first-order correction, per-frame feedback rules.
* Envelope engine: 16K-sample memory replicated per channel, stretch 1 to 16
  with linear interpolation, amplitude scaling, RF mixing, DC slew limiter.
* Output conditioning: quadrature-correction matrix with offsets, 16-tap FIR
  per lane in polyphase leaves, two-section bias-tee IIR in look-ahead form,
  saturation with clip counters, skew of 0 to 255 samples, exact-zero mask.
* Readout: reflectometry (own NCO, weights, 48-bit integration, rotated
  threshold) and charge sensing (moving average, threshold, dwell), invalid
  shots, host-update mode, readout reset.
* Measurement: 32-bit outcome register with pending, valid, invalid and tags,
  RDO arbitration, stale drops, default values, per-bit statistics and eight
  pair correlators.
* Host: AXI4-Lite registers with locks, AXI4 memory port with INCR and FIXED
  bursts, byte strobes and read-modify-write, timestamped error log, `irq_o`.
* Capture: raw window samples and integrated results written as 32-byte
  records into a host ring buffer over the AXI4 master, with drops counted,
  error stop and drain.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL by unit, file lists `kq_rtl.f` (synthesis) and `kq_sim.f` (with the macro models), lint waivers |
| `dv/` | bound checkers (`sva/`), model (`model/`) and harness (`harness/`), unit testbenches (`unit/`), gate-level testbenches (`gate/`), test inputs (`tests/cases/`), mutant table (`mutants/`) |
| `doc/` | specification, interface, design review |
| `syn/` | synthesis and layout configuration, constraints, netlist linking |
| `sw/` | register header for software and its check |
| `scripts/` | lint, elaboration, test runner, mutants, sine table generator |

## Running

The test command is `make ci`. It runs `make lint` (Verilator `-Wall` and
slang), `make elab` (Yosys with `read_slang`: latches, loops, drivers),
`make test` (every test in `dv/tests/tests.list`) and `make mutants`, and
prints a closing line `N passed, N failed`. `.ci/run` installs what is missing
and calls it. On an 8-core machine `make ci` took 13 minutes.

The physical targets use the OpenROAD flow scripts for ASAP7 and are not part
of `make ci`. They are listed below.

| Target | Action |
|---|---|
| `make synth` | synthesizes one `kq_channel`, then `kq_top` around eight empty channel shells, links the two netlists and times the result at the slow corner before placement |
| `make synth SYN_TOP=kq_channel` | the channel alone, or any flat unit by its module name |
| `make pnr` | lays out every unit of `KQ_PNR_UNITS` in `syn/config.mk` on its own, `PNR_UNIT=<module>` picks one |
| `make gate` | runs the netlists of `make synth` in Icarus from unknown values, then a directed pulse through the top-level ports |

Every unit that is laid out must stay under 40,000 cells. `syn/config.mk`
lists how the larger units are split. Units with interface ports are cut from
the netlists of `make synth`, so `make synth` must run first.

## Measured results

Each figure below names the make target and test that measured it.

| Figure | Value | Target | Measured by |
|---|---|---|---|
| First sample on its scheduled index, random eight-channel programs, 24 seeds | 14,691 pulses, 0 misplaced | all | `make test` (`top_random`) |
| Feedback latency, last ADC sample to first DAC sample of the conditional pulse | 29 cycles at skew 0, 31 at skew 8 samples | 32 cycles | `make test` (`top_latency`) |
| L_OUT and L_RESULT against the stage tables | 19 and 10 cycles | 19 and 10 | `make test` (`top_latency`) |
| NCO worst spur over 50 frequencies, 64K samples | -116.7 dBc | -90 dBc | `make test` (`nco_spur`) |
| Discriminator agreement, reflectometry, 10,000 shots | 99.99 %, worst disagreement 0.198 LSB | 99.9 %, 1 LSB | `make test` (`readout_agreement`) |
| Discriminator agreement, charge sensing, 10,000 shots | 100 % | 99.9 %, 1 LSB | `make test` (`readout_agreement`) |
| Bias-tee pulse flatness after the IIR (time constant 4,096 samples) | 5.8 % tilt | 12.2 % derived bound | `make test` (`condchain_scipy`) |
| Mutants killed | 29 of 29 active rows, 1 more row waived | every active row, at most 2 waived | `make mutants` |
| Worst setup slack at the slow corner before placement, one channel with its conditioning chain | +775.7 ps, 459,890 cells | no negative slack | `make synth SYN_TOP=kq_channel` |
| Worst setup slack at the slow corner before placement, full design linked from one channel netlist and the top level | -97.8 ps (944 endpoints below zero), 4,049,193 cells | no negative slack | `make synth` |
| Worst setup slack of a path that crosses a channel boundary, same run | -97.8 ps | no negative slack | `make synth` |
| Directed pulse on the gate-level netlist of the top level with channel 0, first and last non-zero DAC cycle after the START write | 31 and 42 cycles, as on the RTL | L_START + L_OUT = 31, 12-cycle pulse | `top_pulse_channel0` of `make gate` |
| Layout of `kq_sincos`, worst setup and hold slack on routed parasitics | WC +1333.9 and +25.1 ps, BC +1775.6 and +22.5 ps, 5,559 cells, 0 unrouted nets, 0 DRC | no negative slack, every net routed, no DRC | `make pnr PNR_UNIT=kq_sincos` |

## Known issues

* Capture is tested in its own testbench (`capture_exact`, `capture_drain`)
  but not yet at the top level, because the top-level model does not include
  it.
* `make synth` misses timing at the slow corner before placement. The worst
  path (-97.8 ps) starts at a flop of `kq_issue` in a channel, fans out to
  about 160 loads, leaves the channel into `kq_meas` (arbiter compare, outcome
  forwarding and a 42-load select) and returns without a flop to the condition
  decision register of `kq_issue` (`ctrl.ctrl[79]`). The path breaks the rule
  that a signal crossing the channel boundary leaves a flop, and 944
  endpoints fail with it. The figures carry no wire delay.
* `make synth` took 1 h 48 min on a loaded 8-core machine (channel 61 min,
  top level 38 min, timing 9 min) with a peak of 10.5 GB in the timing run.
* The linked netlist holds the channel netlist of channel index 0 in all
  eight slots. The index selects only the barrier mask bit checked by
  `kq_decode`, so a barrier on channels 1 to 7 decodes against the wrong bit
  in that netlist.
* Only `kq_sincos`, a part of `kq_nco`, has been laid out. The other units of
  the release list in `syn/config.mk` have not been run. `kq_env` (43,054
  cells) is above the 40,000-cell limit of a layout unit and has no layout.
* After reset, the data fields that travel with a valid flag stay unknown in
  the gate-level netlist until their first load, because their flops are not
  reset. At the ports of `kq_top` these are the AXI4-Lite BRESP, RRESP and
  RDATA, the AXI4 slave BID, BRESP, RID, RDATA, RRESP and RLAST, and the
  capture WDATA. Inside, they are `instr.instr` of `kq_decode`, `word` of
  `kq_prog_fetch`, the barrier and RDO request fields of `kq_issue`, the
  register bus fields of `kq_host_regs`, the memory lines of `kq_mem_port`,
  the read data of `kq_env_mem` and the capture samples of `kq_ro_demod`. The
  reset checks of `make gate` on the channel and on those units fail.
* The linked netlist of the whole block has not been run in Icarus. The
  channel alone took 4.8 GB to compile and the linked netlist holds about nine
  times as many cells, above the 12 GB cap of `make gate`. The reset check was
  run per kept unit and the directed pulse on the top level with channel 0
  only. A gate-level Verilator build of the full netlist was not tried.
* The IIR state has no fractional bits, so each section rounds its products to
  a whole output LSB. A long bias-tee correction therefore keeps a residual
  tilt (5.8 % in `condchain_scipy`).
* When several triggers reject a glitch in the same cycle, only the lowest is
  logged. Every trigger still counts its own glitch.
* When several measurement events fall in one cycle, only the first is logged.
  The REJECTED and STALE counters still count all of them.
* When two valid results with the same value reach one bit in the same cycle
  and one of them is stale, the statistics add the sums of the lower input,
  which may be the stale one. The statistics test avoids this case.
* The memory-map and register offsets of the readout, measurement,
  statistics, capture and conditioning blocks are defined inside their units
  and in `sw/kq_regs.h`, not in `kq_pkg`, so `sw_header` cannot check them
  against the package.
* The envelope memory tracks one open read-modify-write, so the memory port
  limits partial-line writes to one line every four cycles per target.
* The mutant table holds 30 rows, 19 of them in control logic, against the
  requirement of half.
* A skipped conditional on an off RF channel with non-zero offsets is not
  checked at the top level, because the top-level model does not include the
  conditioning coefficients yet.
