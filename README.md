# Kembs-QCU

Kembs-QCU is an eight-channel, instruction-driven qubit control and readout
sequencer in SystemVerilog for ASAP7 at 320 MHz. Each channel runs its own
program and builds every pulse from the parameters of its instructions: a
four-frame NCO, an envelope with stretch and interpolation, amplitude scaling
and an output conditioning chain, at four 16-bit samples per cycle on its I
and Q DAC lanes. Two readout inputs demodulate ADC samples into single-shot
outcomes that steer conditional instructions on every channel. A chip link
shares one time base and deterministic-latency triggers between several chips
in a chain.

The specification is `doc/specification.rst`, the ports and registers are in
`doc/interface.rst`, the test plan is `doc/test_plan.rst`, and the design
review table is `doc/design_review.rst`.
Software sees the block through `sw/kq_regs.h`.

This is a release candidate. The sequencer and the chip link are built and
tested at the top level, and no data corruption or hang is known. It is not a
release, because `make pnr` has not passed on every unit and the gate-level
checks ran on reduced netlists. Both are listed under known issues.

## Block diagram

```
 AXI4-Lite --> kq_host_regs --register bus--> register block of every unit
 AXI4 slave -> kq_mem_port --memory bus--> program banks, envelope copies, weights
 link UP, DOWN <-> kq_link (frames, echo, lock, timed events)
                     | time-base load, stop     | link edges, broken lines
                     v                          v
 kq_timebase <--------+    trig_i -----> kq_trigger
      |                                         |
      |                       +----------------- kq_channel x8 ------------------+
      +---------------------->| kq_prog_fetch -> kq_decode -> queue -> kq_issue   |
 kq_barrier <---------------->|   kq_nco (4 frames, feedback rules) -+            |
                              |   kq_env (envelope, slew, mixing) ---+-> kq_cond  |
                              |   kq_cond: matrix, FIR, IIR, saturation, skew -> DAC
                              +-------^----------------------------+-------------+
                              outcomes|                RDO requests|
 adc x2 -> kq_ro_demod x2 -> results -> kq_meas (outcome register) and kq_stats
                                      -> kq_capture -> AXI4 master
 every unit -> error events -> kq_errlog -> registers, irq_o
 rst_n -> kq_reset_tree -> one reset flop per unit, AXI port gate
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
  per lane in polyphase leaves, two-section bias-tee IIR in look-ahead form
  with a 32-bit state fraction for time constants up to 2^20 samples,
  saturation with clip counters, skew of 0 to 255 samples, exact-zero mask.
* Readout: reflectometry (own NCO, weights, 48-bit integration, rotated
  threshold) and charge sensing (moving average, threshold, dwell), invalid
  shots, host-update mode, readout reset.
* Measurement: 32-bit outcome register with pending, valid, invalid and tags,
  RDO arbitration, stale drops, default values, per-bit statistics and eight
  pair correlators.
* Host: AXI4-Lite registers with locks, AXI4 memory port with INCR and FIXED
  bursts, byte strobes and read-modify-write, timestamped error log with one
  lane per event kind so that no event is lost without a count, `irq_o`.
* Channel boundaries: every signal between a channel and a shared unit leaves
  a flop. RDOs are announced three cycles ahead, the arbitration and the
  outcome view are registered, the barrier works on registered arrivals, and
  each channel holds its own envelope copy.
* Chip link: two 16-bit word ports (UP and DOWN) with CRC-checked frames,
  delay measurement by echo with the PHY's receive latencies and a trim,
  alignment of the time base only while the chip is idle, lock monitoring
  with an optional stop of the channels, link-sourced trigger lines fired by a
  four-entry timed event queue in the same master cycle on every chip, and
  numbered trigger frames whose gaps mark the lines broken so that a SYNC
  halts rather than resumes one trigger late.
* Capture: raw window samples and integrated results written as 32-byte
  records into a host ring buffer over the AXI4 master, with drops counted,
  error stop and drain. A capture reset empties the ring.
* Reset: `rst_n` is synchronous and registered at the pin and again next to
  each unit, so the units are reset L_RESET = 2 cycles after the pin. Every
  AXI handshake, in both directions, is closed from the first cycle in which
  `rst_n` is low until the units leave reset, and a reset of one cycle is
  enough.

## Repository

| Folder | Contents |
|---|---|
| `rtl/` | RTL by unit, file lists `kq_rtl.f` (synthesis) and `kq_sim.f` (with the macro models), lint waivers |
| `dv/` | bound checkers and cover modules (`sva/`), proofs (`formal/`), model (`model/`) and harness (`harness/`), unit testbenches (`unit/`), test inputs (`tests/cases/`), coverage exclusions and cover points (`coverage/`), mutant table (`mutants/`), gate-level checks (`gate/`) |
| `doc/` | specification, interface, test plan, design review |
| `syn/` | synthesis and layout configuration, constraints, netlist link |
| `sw/` | register header for software and its check |
| `scripts/` | lint, elaboration, test runner, coverage, proofs, mutants, report readers, sine table generator |

## Running

The test command is `make ci`. It runs six targets and prints the time of
each and a closing line `N passed, N failed`:

* `make lint`: Verilator `-Wall` and slang.
* `make elab`: Yosys with `read_slang` (latches, loops, drivers).
* `make test`: every test in `dv/tests/tests.list`.
* `make coverage`: the test list again on coverage builds in a copy of the
  tree, line and branch coverage of the shipped RTL and every cover point of
  the test plan.
* `make formal`: every SymbiYosys proof in `dv/formal`, on half the cores
  (`FORMAL_JOBS` sets the number).
* `make mutants`: every active row of the mutant table, `MUTANT_JOBS` rows
  at once (all cores by default), and the `eqy` proof of every waived row
  that has one. A proof that does not pass, or cannot run, fails the target.

The physical targets use the OpenROAD flow scripts for ASAP7 and are not part
of `make ci`. They are listed below.

| Target | Action |
|---|---|
| `make synth` | synthesizes one `kq_channel` and `kq_top` around eight empty channel shells side by side, links the two netlists and times the result at the slow corner before placement. `SYN_CHANNEL_FROM=<folder>` takes the channel from an earlier build |
| `make synth SYN_TOP=kq_channel` | the channel alone, or any flat unit by its module name |
| `make pnr` | lays out every unit of `KQ_PNR_UNITS` in `syn/config.mk` on its own, several at a time, `PNR_UNIT="<module> ..."` picks some |
| `make gate` | runs the netlists of `make synth` in Icarus from unknown values, then a directed pulse through the top-level ports |

`.ci/run` installs what is missing and calls `make ci`. The chain tests
build their own three-chip bench, which has no coverage instrumentation, so
`make coverage` leaves them out. A run of `.ci/run` with an empty HOME on a
clean clone of commit 9f06429, on an 8-core machine that was also running
synthesis and layouts, took 14 s for lint, 29 s for elab, 314 s for the tests
(165 passed, no known failures), 327 s for coverage, 220 s for the 28 proofs
and cover runs and 382 s for the mutants, whose time is that of the `eqy`
proof of `env_01`, 22 minutes in all. It closed with 552 passed, 0 failed.
Later commits change the two README files only.

## Measured results

Each figure below names the make target and test that measured it.

| Figure | Value | Target | Measured by |
|---|---|---|---|
| First sample on its scheduled index, random eight-channel programs with one-cycle instructions, 24 seeds | 14,730 pulses, 0 misplaced | all | `make test` (`top_random`) |
| Feedback latency, last ADC sample to first DAC sample of the conditional pulse | 29 cycles at skew 0, 31 at skew 8 samples | 32 cycles | `make test` (`top_latency`) |
| Feedback latency with FIR taps and both IIR sections set | 29 cycles at skew 0, 31 at skew 8 samples | 32 cycles | `make test` (`top_latency_cond`) |
| L_OUT and L_RESULT against the stage tables of the specification | 19 and 10 cycles, sum 29 | sum at most 30 | `make test` (`top_latency`) |
| NCO worst spur over 50 frequencies, 64K samples, NCO testbench | -116.7 dBc | -90 dBc | `make test` (`nco_spur`) |
| NCO worst spur at `dac_i_o` and `dac_q_o`, identity conditioning, 50 frequencies, 64K samples | -116.7 dBc | -90 dBc | `make test` (`top_dac_spur`) |
| Same with real matrix, offset and FIR coefficients (matrix image and offset tone reported apart) | -114.5 dBc | -90 dBc | `make test` (`top_dac_spur`) |
| Discriminator agreement, reflectometry, 10,000 shots | 99.99 %, worst disagreement 0.198 LSB | 99.9 %, 1 LSB | `make test` (`readout_agreement`) |
| Discriminator agreement, charge sensing, 10,000 shots | 100 % | 99.9 %, 1 LSB | `make test` (`readout_agreement`) |
| IIR against SciPy `lfilter` on the same codes, time constants 64 and 2^20 samples | worst 0.503 LSB | 0.53125 LSB, the specification's tolerance | `make test` (`condchain_scipy`) |
| DAC stream of a DC pulse against SciPy `lfilter` | worst 0.5006 LSB | 0.53125 LSB | `make test` (`top_dac_lfilter`) |
| Line and branch coverage of the shipped RTL with the chip link, with no exclusions | 98.3 % of 1,663 line points, 97.8 % of 1,734 branch points | 90 % each | `make coverage` in the run of `.ci/run` under Running |
| Line and branch coverage of the chip link benches alone, over the shipped files they build | 97.4 % of 156 line points, 96.5 % of 226 branch points (`rtl/link` alone 148 of 152 and 204 of 212) | 90 % each | `scripts/coverage.py link_unit link_port` |
| Cover points of the chip link (`kq_cover_link_port`, `kq_link_chk`) in the same run | 11 of 11 hit | every point | `scripts/coverage.py link_unit link_port` |
| Cover points of the test plan (SVA cover statements and testbench counters) | every point hit | every point | `make coverage` in the same run |
| Proofs | 28 of 28 runs pass, proofs and the cover runs that reach the proved states. The memory port proofs are bounded at 22, 18 and 18 cycles | all | `make formal` in the same run |
| Mutants killed | 47 of 47 active rows, 1 row waived (`env_01`, its `eqy` proof passing in 382 s), 8 rows left, 24 control and 24 datapath by operator among the 48 live rows | every active row, at most 2 waived, half of the rows in control logic | `make mutants` in the run of `.ci/run` under Running |
| Time base of each follower against the master's, three chips, random hops, every cycle after lock, 3 seeds | largest difference 0 cycles | 0 cycles | `make test` (`chain_lock`) |
| Lock time, follower write to the first cycle on the master's time, ECHO_INTERVAL and BEACON_INTERVAL 256, ECHO_COUNT 4, 3 seeds | 986 to 1,005 cycles on chip 1, 1,036 to 1,078 cycles on chip 2 | none given | `make test` (`chain_lock`) |
| Link trigger firing across chips, random SYNC programs on 1 to 8 channels, 3 seeds | first sample at *T* + L_SYNC + L_OUT on every chip, DAC streams equal to the master's in every cycle | same cycle on every chip | `make test` (`chain_sync`) |
| Least L_LINK of a chain of two 20-cycle hops, edges on all lines in one cycle and bursts of TRIGGER commands | 115 cycles: no `LINK_LATE` at 115, none seen at 114, at 60 the last chip logs `LINK_LATE` and halts with no shifted pulse | 115 cycles from the specification | `make test` (`chain_least`, `chain_below`, `chain_late`) |

## Physical design

### Synthesis

`make synth` synthesizes the channel once and the top level around eight
empty channel shells, links them and times the linked netlist at the slow
corner (WC) before placement, with no wire load. The reset is timed from the
`rst_n` pin to the flops of `kq_reset_tree`, from its pin flop to its 21 leaf
flops, and from the pin through the port gates to the AXI ports and into the
units behind them. Only the leaf nets, from a leaf flop to the flops of its
unit, are left out, because they have no buffer tree before placement. The
layout of each unit times that net from its `rst_n` port (see Layout). The
table below lists the runs. The full-design run took the channel netlist of
the channel-alone row and a top-level netlist of the current RTL. The chip
link is timed inside the full design
and was also synthesized alone through its wrapper `kq_link_syn`, in which its
interface ports are flat ports.

| Run | Netlist | Cells | Worst setup slack | Endpoints below zero | Wall time, peak memory |
|---|---|---|---|---|---|
| `make synth` | full design, 8 channels linked, current RTL | 4,605,521 | +613.5 ps (IIR section 1 state loop) | 0 of 218,416 | 107 min on a loaded machine (channel 97 min, 1.9 GB; top level 71 min, 1.0 GB), 11.8 GB and 10 min in the timing run |
| `make synth` | worst path between a channel and a shared unit, same run | | +1198.4 ps (`kq_issue` RDO announcement to the arbitration) | | |
| `make synth` | reset tree, same run: 2,906 endpoints from the pin and the tree's flops | | +921.0 ps (`rst_n` through the port gate to `s_axil_arready`) | 0 | |
| `make synth SYN_TOP=kq_channel` | one channel, current RTL | 535,857 | +725.0 ps (FIR leaf partial sum) | 0 of 22,927 | 42 min, 1.9 GB |
| `make synth SYN_TOP=kq_link_syn` | chip link alone, current RTL | 11,293 | +1185.8 ps (time base into the master's trigger target) | 0 of 2,203 | 38 s, 0.2 GB |
| `make synth SYN_TOP=kq_env_interp` | envelope interpolator | 18,609 | +833.6 ps | 0 | 8 min, 0.2 GB |
| `make synth SYN_TOP=kq_env_mix` | envelope mixer and slew limiter | 24,679 | +596.6 ps | 0 | 18 min, 0.2 GB |
| `make synth SYN_TOP=kq_link_port` | one link port | 2,379 | +1610 ps (time base to the transmit CRC) | 0 | |

The per-unit figures below are of the earlier RTL, before the glue of the
conditioning chain and the readout moved into units of its own. The worst setup slack per unit of the full design was: cond +725.0, env
+1491.3, nco +1751.4, env_mem +2319.8, issue +2309.7, ch_regs +2436.9,
decode +1866.6, prog_fetch +2443.1, ro_demod +1373.7, stats +1745.9,
capture +1249.3, errlog +1635.6, mem_port +1608.1, meas +1198.4, timebase
+1999.8, barrier +2477.7, env_host +2641.3, trigger +1583.3, host_regs
+1764.6, reset_tree +2085.0 and link +1853.2 ps. The least slack at the
ports was +921.0 ps, on the gated AXI handshakes. The channel alone gave cond
+725.0, env +1491.3, nco +1694.8, env_mem +1796.6, issue +1550.0, ch_regs
+1653.1, decode +1658.2 and prog_fetch +1724.3 ps, with its ports at their
budgets.

### Layout

`make pnr` lays out every unit of `KQ_PNR_UNITS` in `syn/config.mk` on its
own with the OpenROAD flow scripts for ASAP7, all from that config and
`syn/constraint.sdc`. Units run side by side while the sum of their memory
peaks (`KQ_PNR_PEAK_GB`, measured peaks with about 10 % added) stays within
`PNR_MEMORY_GB`, 80 % of the machine's memory by default, and at most
`PNR_JOBS` run at once, half the cores by default. The largest peaks start
first, and a unit whose peak exceeds the budget runs alone. The clock is 3.125 ns, every port has a maximum and a
minimum delay, and the fakeram and fakeregfile macros are placed with a 2 um
halo. A unit passes when every net is routed, detailed routing leaves no DRC
violation, and no setup or hold slack is negative at the WC or BC corner on
the parasitics extracted from the routed unit. `scripts/pnr_report.py` prints
one row per unit and fails when a report is missing or has a line it cannot
read, which includes a corner run that stopped before its last check.

The corner run, `syn/pnr_corners.tcl`, also checks that the unit was timed as
stated above, and the unit fails otherwise. The checks are listed below.

| Check | Requirement |
|---|---|
| clock | one clock `clk` at the period above. In a unit with registers it comes from the `clk` port and is propagated through the clock tree. A unit without registers (`kq_reg_xbar`) is timed against a virtual clock |
| port delays | a minimum and a maximum delay on every port except `clk` |
| exceptions | no command in the constraints as loaded besides the clock, its propagation and the port delays, so no false path, multicycle path, path delay, disabled arc, case analysis, clock group, clock latency, uncertainty or derate, and no port delay taken from a falling edge or a reference pin or with the clock latency included |
| `check_setup` | no unconstrained endpoint, unclocked register, port without delay, combinational loop or clock conflict |
| parasitics | extracted parasitics on every net with a load |
| size | fewer than 40,000 cells, hold buffers included |

Slack is read to 1e-6 ps, because a report at one digit prints a slack
between -0.05 and 0 ps as 0.0.

Units with flat ports are synthesized from the RTL. Units with interface
ports are cut from the netlists of `make synth`, the channel units from the
channel netlist and the shared units from the top-level netlist. `make synth`
stamps each netlist with a hash of the RTL it was built from
(`rtl.sha256`), and a unit cut from a netlist without the stamp of the
current RTL fails.

The minimum input delay of 0 refers to the ideal clock, as if the driving
flop of the neighbouring unit had no clock tree. Once a unit has its own
tree, an input that reaches a flop or macro through a short path fails hold
by up to the insertion delay of that tree plus the hold time of the flop or
macro. These paths are closed with hold buffers, and `syn/pnr_repair.tcl`
lifts the flow's limit of buffers to 20 % of the instances, which `kq_skew`
exceeds (1,486 hold buffers, which added 14.7 % to its area).

Units over 40,000 cells are split or reduced as listed below.

| Unit | Cells | Layout |
|---|---|---|
| `kq_cond` | 414,173 | split into `kq_qmc`, `kq_fir_leaf` (eight per channel), `kq_iir` and `kq_skew` |
| `kq_iir` | 115,538 | `kq_iir_syn`, with every feed-forward gain held at one and the decay of section 2 held at zero, so that the feed-forward multipliers and the loop multipliers of section 2 drop out. The state loops of section 1 stay in full. With both sections in full it had 47,565 cells |
| `kq_ro_demod` | 80,202 | split into `kq_ro_nco`, `kq_ddc`, `kq_integrator`, `kq_discriminator`, `kq_charge_sense`, `kq_ro_schedule`, `kq_ro_stages`, `kq_ro_regs` and `kq_weight_mem` |
| `kq_stats` | 79,496 | `kq_stats_syn`, with counters and sums for 8 of the 32 result bits (`NumCountedBits`), 34,416 cells |
| `kq_env` | 42,589 | split into `kq_env_interp` (envelope position, window reads and interpolation) and `kq_env_mix` (slew limiter, amplitude scaling and mixing) |

The logic that `kq_cond`, `kq_fir`, `kq_ro_demod`, `kq_env`, `kq_channel`
and `kq_top` hold around their units is in units of its own (`kq_cond_mask`,
`kq_fir_window`, `kq_cond_merge`, `kq_cond_dac`, `kq_ro_schedule`,
`kq_ro_stages`, `kq_env_strap`, `kq_gate`), and the register block and weight
memory of the readout are cut from the top-level netlist. `kq_iir_syn` leaves
out the feed-forward products, whose path from the `coef_b` ports had the
least slack of the full `kq_iir` before placement (+97.2 ps).

The results below were measured with `make pnr PNR_UNIT=<unit>`, one unit
per call and three to five at a time on an 8-core machine that also ran
synthesis and the tests, so the run times are longer than on an idle one.
Cells include the hold buffers, slack is in ps and area in um2. The source
column names the commit of the RTL or of the netlist that was laid out, and
"current" marks the RTL of this release. `kq_issue` was cut from the
channel netlist of the current RTL and `kq_mem_port` from a top-level
netlist whose units are those of the current RTL, on a die of 150 by 150 um
that its 6,080 ports need (its first attempt at 40 % utilization failed at
pin placement). `kq_reg_xbar` is combinational and has no clock port, so its 1,824 ports are timed against a virtual clock of the same period, on a die of 50 by 50 um that its ports need. `kq_capture` was cut from a top-level netlist of the current
RTL and repairs hold against a margin of 40 ps (`syn/config.mk`), because
the read addresses of its record FIFO lose more than the usual 10 ps of BC
hold when the final parasitics replace the global-route estimate.
`kq_barrier`, `kq_skew` and `kq_fir_leaf` have not changed since their
commits. `kq_reset_tree` was laid out with its 21 leaves, each leaf output
held to 500 ps after the clock. Only `kq_reset_tree` and `kq_integrator`
were laid out with the timing checks of the corner run listed above, and
both passed them. The other rows were judged on slack, routing and DRC
alone.

| Unit | Source | Cells | Macros | Area | Setup WC | Hold WC | Setup BC | Hold BC | Unrouted | DRC | Time (min) | Peak (GB) | Result |
|---|---|---|---|---|---|---|---|---|---|---|---|---|---|
| `kq_sincos` | earlier RTL | 5,559 | 0 | 600.8 | +1333.9 | +25.1 | +1775.6 | +22.5 | 0 | 0 | 47.6 | 4.3 | pass |
| `kq_skew` | 0bae760 | 3,784 | 2 | 845.1 | +584.7 | +36.2 | +877.1 | +12.4 | 0 | 0 | 64.2 | 3.2 | pass |
| `kq_fir_leaf` | 0bae760 | 38,784 | 0 | 4520.3 | +280.0 | +135.9 | +1296.7 | +43.8 | 0 | 0 | 166.9 | 11.2 | pass |
| `kq_integrator` | current | 2,701 | 0 | 280.4 | +597.4 | +31.0 | +1432.2 | +10.7 | 0 | 0 | 15.6 | 1.6 | pass |
| `kq_barrier` | 0efcbf1 | 6,379 | 0 | 755.0 | +1664.1 | +43.4 | +1872.7 | +16.6 | 0 | 0 | 72.1 | 3.6 | pass |
| `kq_link_syn` | current | 13,264 | 0 | 1816.0 | +809.8 | +63.2 | +1546.8 | +30.5 | 0 | 0 | 21.5 | 6.0 | pass |
| `kq_discriminator` | current | 13,527 | 0 | 1568.4 | +654.9 | +58.5 | +1457.6 | +18.7 | 0 | 0 | 59.3 | 5.4 | pass |
| `kq_ro_nco` | current | 11,166 | 0 | 1226.3 | +623.3 | +46.9 | +1428.5 | +26.8 | 0 | 0 | 81.7 | 5.5 | pass |
| `kq_issue` | current (channel netlist) | 17,186 | 0 | 2262.7 | +788.6 | +68.2 | +970.0 | +36.3 | 0 | 0 | 61.8 | 6.5 | pass |
| `kq_reset_tree` | current | 90 | 0 | 11.8 | +290.8 | +36.8 | +404.4 | +44.5 | 0 | 0 | 5.8 | 0.9 | pass |
| `kq_mem_port` | current (top-level netlist) | 31,632 | 0 | 3365.6 | +566.1 | +49.5 | +872.7 | +26.1 | 0 | 0 | 142.1 | 15.4 | pass |
| `kq_capture` | current (top-level netlist) | 32,034 | 2 | 4231.1 | +195.2 | +94.6 | +981.2 | +26.0 | 0 | 0 | 47.4 | 10.4 | pass |
| `kq_qmc` | current | 34,095 | 0 | 3959.2 | +113.3 | +109.2 | +1211.0 | +48.3 | 0 | 0 | 58.4 | 11.0 | pass |
| `kq_ddc` | current | 17,936 | 0 | 2080.0 | +481.5 | +62.2 | +1372.8 | +29.1 | 0 | 0 | 24.1 | 6.6 | pass |
| `kq_decode` | current (channel netlist) | 8,860 | 0 | 777.8 | +724.1 | +22.1 | +998.1 | +11.5 | 0 | 0 | 33.1 | 4.0 | pass |
| `kq_reg_xbar` | current (top-level netlist) | 1,935 | 0 | 150.4 | +689.2 | +32.1 | +891.6 | +15.5 | 0 | 0 | 7.7 | 1.5 | pass |
| `kq_prog_fetch` | current (channel netlist), banks placed by `syn/kq_prog_fetch_macros.tcl` | 10,402 | 2 | 6618.0 | +1149.1 | +89.6 | +1651.5 | +38.8 | 0 | 0 | 27.9 | 6.1 | pass |
| `kq_env_interp` | current | 19,115 | 0 | 2118.4 | +724.9 | +40.5 | +944.2 | +27.6 | 0 | 0 | 30.7 | 7.0 | pass |
| `kq_env_mix` | current | 28,048 | 0 | 3326.9 | +338.6 | +60.3 | +1306.8 | +27.2 | 0 | 0 | 45.1 | 8.8 | pass |
| `kq_charge_sense` | current | 25,367 | 0 | 3520.8 | +701.6 | +91.2 | +1519.1 | +44.4 | 0 | 0 | 60.1 | 9.6 | pass |
| `kq_iir_syn` | current | 31,333 | 0 | 3624.1 | +826.3 | +72.6 | +1796.2 | +32.3 | 0 | 0 | 58.0 | 9.9 | pass |
| `kq_ro_regs` | current (top-level netlist) | 4,867 | 0 | 580.6 | +448.2 | +53.4 | +818.9 | +19.1 | 0 | 0 | 22.5 | 3.0 | pass |
| `kq_weight_mem` | current (top-level netlist) | 9,225 | 1 | 3747.5 | +573.3 | +59.4 | +871.4 | +38.6 | 0 | 0 | 38.3 | 4.0 | pass |
| `kq_ro_schedule` | current | 2,961 | 0 | 297.9 | +795.8 | +13.8 | +941.4 | +15.5 | 0 | 0 | 10.9 | 1.5 | pass |
| `kq_ro_stages` | current | 3,431 | 0 | 377.8 | +1005.1 | +16.9 | +1070.1 | +7.9 | 0 | 0 | 13.7 | 1.6 | pass |
| `kq_cond_mask` | current | 82 | 0 | 6.8 | +1936.6 | +41.7 | +2037.8 | +19.3 | 0 | 0 | 2.6 | 1.0 | pass |
| `kq_fir_window` | current | 1,777 | 0 | 216.2 | +782.6 | +31.2 | +968.5 | +14.9 | 0 | 0 | 8.2 | 1.3 | pass |
| `kq_cond_merge` | current | 5,325 | 0 | 595.2 | +1191.1 | +27.6 | +1711.5 | +9.1 | 0 | 0 | 15.5 | 1.9 | pass |
| `kq_cond_dac` | current | 1,537 | 0 | 147.8 | +1863.8 | +22.8 | +2003.8 | +13.2 | 0 | 0 | 5.8 | 1.3 | pass |
| `kq_env_strap` | current | 901 | 0 | 65.9 | +659.2 | +66.3 | +943.9 | +33.6 | 0 | 0 | 3.2 | 1.0 | pass |
| `kq_gate` | current | 82 | 0 | 4.9 | +997.2 | +64.9 | +1064.5 | +32.8 | 0 | 0 | 2.3 | 1.0 | pass |

`kq_sincos` is part of `kq_nco` and serves as the quick check of the flow. It
was routed on RTL from before the registered channel boundaries. The corner
step of `kq_fir_leaf` was run a second time alone, and its time includes both
runs.

The units below have no finished layout. Cell counts are those of the flat
synthesis for units from the RTL and of the netlists of `make synth` for the
channel and shared units. Slack before placement is the worst setup slack of
the flat synthesis at the slow corner without wire load.

| Unit | Cells | State |
|---|---|---|
| `kq_errlog` | 21,259 | miss. On the RTL of the earlier release the layout routed with setup -41.1 ps at WC (36,127 cells, hold +101.5/+50.3 ps, 0 DRC), the same figure on this machine and in an outside run. The time stamp of a log record is now taken from `now` and decremented once when the head is read, which takes the subtractor off the slot inputs. The layout of this RTL was started and did not finish before this release |
| `kq_stats_syn` | 34,416 | not run to its end. The one attempt was killed by the out-of-memory handler at 50 % of detailed routing (13.6 GB) beside the synthesis timing run |
| `kq_nco`, `kq_env_mem`, `kq_ch_regs`, `kq_host_regs`, `kq_mem_port`, `kq_timebase`, `kq_trigger`, `kq_barrier`, `kq_env_host`, `kq_meas`, `kq_capture` | | passed one outside run of `make pnr` on the RTL of the earlier release (same RTL for these units) with the earlier verdict, and were not laid out again here |

The layouts ran on a machine shared with synthesis, up to eight design and
verification jobs and the test runs, three to five layouts at a time.

### Gate level

`make gate` runs the netlists of `make synth` in Icarus. The reset check
starts every flop and net at X, holds `rst_n` low and names every output
that is still unknown afterwards. The directed test writes a program and a
START through the AXI ports and checks one pulse at the DAC ports of channel
0. The flow estimates the memory of the full linked netlist from the channel
run and, when it is over the cap (`GATE_MEMORY_GB`, 12 GB by default), runs
the top level with channel 0 linked and empty shells in the other seven
slots. A third run puts the full linked netlist into Verilator, where the
channel netlist is compiled once for the eight slots and the flops start
from random values. It writes a program and a START for all eight channels
and checks each channel's pulse at the DAC ports. The runs below used the
netlists of the full-design row under Synthesis, with a cap of 10 GB
(`GATE_MEMORY_GB=10 make gate`).

| Check | Netlist | Result | Time | Peak |
|---|---|---|---|---|
| reset | channel alone | pass, 0 of 29 outputs unknown | 73 s | 5.5 GB |
| reset | full linked netlist | not run, estimated at 47.8 GB | | |
| directed pulse | full linked netlist | not run, estimated at 47.8 GB | | |
| reset | top level with channel 0 | pass, 0 of 37 outputs unknown | 120 s | 8.8 GB |
| directed pulse | top level with channel 0 | pass, START accepted in cycle 47 and channel 0 active from cycle 81 to 92, 34 to 45 cycles after it as on the RTL | 138 s | 8.8 GB |
| directed pulse on eight channels, Verilator | full linked netlist | fail, out of memory in Verilator at the 10 GB cap before any code was built | 58 s | 10.2 GB |

The runs of the full netlist count as failed when they cannot run, so
`make gate` closed with 3 passed and 3 failed. The eight-channel testbench
passes on the RTL under Verilator.

## Known issues

* The chain tests compare the chips with each other and with the cycles the
  specification gives, not with the model, so an error common to every chip
  is caught only where a test checks a cycle (the first sample after a
  trigger, log times, the stop cycle). At L_LINK 114, one cycle below the
  least value, no trigger was late, because the test traffic does not force
  the full L_LINK_WAIT at both hops in one trigger. Lateness is shown at
  L_LINK 60 only. Most chain tests run on one or two seeds.
* `make pnr` has not passed in one run. Every unit of the release list but
  `kq_errlog` and `kq_stats_syn` has passed a layout (Layout section).
  `kq_errlog` misses setup by 41.1 ps at WC on the earlier RTL and its mended
  RTL has no finished layout; `kq_stats_syn` was not run to its end. Only
  `kq_reset_tree`, `kq_integrator`, `kq_qmc`, `kq_ddc`, `kq_env_interp`,
  `kq_charge_sense`, `kq_iir_syn`, `kq_decode` and `kq_reg_xbar` were judged
  with the timing checks of the corner run; the other rows were judged on
  slack, routing and DRC alone. So the requirement that a release passes
  `make pnr` is not met.
* `make gate` cannot run the full linked netlist of eight channels in
  Icarus on this 24 GB machine (estimated at 47.8 GB), and Verilator ran out
  of memory at a 10 GB cap while reading the same netlist. Channels 1 to 7
  have not run at gate level, and their straps were checked only by the
  netlist link. The chip link ran at gate level only inside the top level
  with channel 0, through the reset check, with no link traffic.
* The full-design timing of `make synth` is made before placement with no
  wire load, and the boundary paths of specification section 8.4 were not
  timed apart from it. The leaf nets of the reset tree are timed only in the
  layout of each unit, and the route from a leaf flop to its unit is covered
  by the port budgets alone (500 ps), because the whole chip has no layout.
* The proof that the issue queue is never empty at a decision assumes that
  the time base sends go once per prime and no earlier than 7 cycles after
  it. The time base is not proved to do so. The proof also rests on the word
  supply that `kq_fetch_supply` proves for fetch and decode, under that
  proof's memory port rules.
* A register target that refused a read would now be answered OKAY, because
  the port takes a refusal for writes only. No target refuses a read, and the
  bound checker of the port fails any simulation in which one does, but no
  proof covers the targets.
* The memory port proofs are bounded: 22 cycles for writes, 18 for reads and
  18 for the check that a write response waits until its burst has reached
  the target. No strengthening invariants for an unbounded k-induction of the
  port have been written. The wait check runs with reads idle and covers OKAY
  responses only.
* The top-level model checks the log in the lane arbiter's order, except the
  records of the memory port, of capture and of refused capture register
  writes, whose event cycle it can only bound. Those may pass other records
  within the oldest eight. A memory write that meets other accesses in the
  memory port is judged by its response.
* The model learns that a memory access was refused only from its response,
  some cycles after the memory port decided it and logged MEM_LOCKED. When
  the log FIFO is full or other lanes wait, the RTL and the model can then
  fill the FIFO from different lanes and drop different records. For the same
  reason the model places the records of several refused beats of one burst
  in its lane in one cycle and counts every one after the first as dropped,
  while the RTL may keep some of them. A LOG_STATUS, LOG_INFO or LOG_DROPS
  read after such an access can then differ from the model. `random_ro` seed
  158 (`top_random_ro_log_full`) failed this way with the direct reset. The
  registered reset moves every cycle of the run, and seed 158 and seeds 1 to
  560 now pass, so no test reproduces the difference at present.
* The failures once listed for `random_cap` seeds 22, 34 and 39 were not
  reproduced on this release, which passes all three before and after the
  changes that came with them, so their cause was not confirmed. A raw
  stream turned off while a record is open, which the specification now
  covers, gives exactly the two-sample record described for seeds 22 and 34,
  but the random test of that time never turned a stream off.
* The capture interrupt causes and a raw stream turned off in mid-window are
  checked by `top_cap_stream` and `random_cap` only. `random_cap` turns
  streams off and on, but its CTRL writes are mostly locked, and in seeds 100
  to 115 none of them cut an open record short (counter
  `capture_raw_stream_off` at zero), so that record is checked by
  `top_cap_stream` alone.
* The test script times a register write by the time base in which it is
  issued, so a write accepted in the first cycles after a time-base load
  cannot be placed on one chip. `top_link_align` checks a START four cycles
  after the load, and the first cycle after it is checked by
  `chain_start_align` only.
* A multi-line AXI4 write to the envelope memory or the descriptor table that
  meets the lock of a START is judged line by line: the lines that reached the
  copies before the lock keep their new contents while the response is
  SLVERR.
* The IIR takes time constants of 64 to 2^20 samples and positive poles only.
  It costs about 115,000 cells per channel.
* The weight memories track one open read-modify-write, so the memory port
  limits partial-line writes to one line every four cycles per target.
* The link unit testbench (`link_unit`) does not reach a follower's event
  queue full or a follower's DOWN trigger queue full, so `LINK_EVENT_FULL` and
  the follower's `LINK_TX_FULL` are checked only by the bound checker's lane
  rule.
* The master counts a TRIGGER frame in its DOWN queue until the frame's last
  word has left the port, so a trigger can be refused while the port has
  already freed the frame's slot (specification section 12.6).
* `random_link` seed 15, outside the test list, fails: a BEACON gap marks a
  link-sourced line broken in cycle *B*, a host clear of BROKEN acts in
  *B* + 1, and the RTL keeps the mark and halts a waiting SYNC in *B* + 3,
  where the model lets the clear remove it. Specification section 12.6 leaves
  a clear and a mark that meet in one cycle set, but does not say whether a
  clear acting in *B* + 1 meets the mark of *B*. Seeds 1 to 14 and 16 to 40
  pass. A chip that is made a follower and then a master again
  without locking numbers its triggers on from a stale expected number, which
  the link unit testbench shows as a LINK_GAP on the next chip and which no
  top-level test compares.
* A link edge from a trigger pin is judged as a master's in the cycles after
  the edge (*E* + 1 and *E* + 2), and a TRIGGER command also in the cycle it
  takes effect (*E*). An edge or command that meets a CTRL write changing the
  role in those cycles can therefore be taken or ignored where the other is
  not. Specification sections 12.6 and 12.10 do not say in which cycle the
  role of an edge is judged, and no test places a role change there.
* The error log proof counts records and drops only. The rule that a waiting
  record moves in the cycle of a pop is checked by the bound checker and the
  tests. The memory port proofs never reset the port in mid-run.
* The `eqy` proof of the waived mutant `env_01` took between 382 s and
  1,116 s of the 1,800 s limit of `make mutants` in five runs on a loaded
  machine, so a much slower machine can fail that target on the time limit
  alone.
