# Kembs-QCU

Kembs-QCU is an eight-channel, instruction-driven qubit control and readout
sequencer in SystemVerilog for ASAP7 at 320 MHz. Each channel runs its own
program and builds every pulse from the parameters of its instructions: a
four-frame NCO, an envelope with stretch and interpolation, amplitude scaling
and an output conditioning chain, at four 16-bit samples per cycle on its I
and Q DAC lanes. Two readout inputs demodulate ADC samples into single-shot
outcomes that steer conditional instructions on every channel.

The specification is `doc/specification.rst`, the ports and registers are in
`doc/interface.rst`, the test plan is `doc/test_plan.rst`, and the design
review table is `doc/design_review.rst`.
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
* Capture: raw window samples and integrated results written as 32-byte
  records into a host ring buffer over the AXI4 master, with drops counted,
  error stop and drain.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL by unit, file lists `kq_rtl.f` (synthesis) and `kq_sim.f` (with the macro models), lint waivers |
| `dv/` | bound checkers and cover modules (`sva/`), proofs (`formal/`), model (`model/`) and harness (`harness/`), unit testbenches (`unit/`), test inputs (`tests/cases/`), coverage exclusions and cover points (`coverage/`), mutant table (`mutants/`), gate-level checks (`gate/`) |
| `doc/` | specification, interface, test plan, design review |
| `syn/` | synthesis and layout configuration, constraints |
| `sw/` | register header for software and its check |
| `scripts/` | lint, elaboration, test runner, coverage, proofs, mutants, report readers, sine table generator |

### Place and route

`make pnr` lays out every unit of `KQ_PNR_UNITS` in `syn/config.mk` on its
own with the OpenROAD flow scripts for ASAP7, all from that config and
`syn/constraint.sdc`. The clock is 3.125 ns, every port has a maximum and a
minimum delay, and the fakeram and fakeregfile macros are placed with a 2 um
halo. A unit passes when every net is routed, detailed routing leaves no DRC
violation, and no setup or hold slack is negative at the WC or BC corner on
the parasitics extracted from the routed unit. `scripts/pnr_report.py` prints
one row per unit and fails when a report is missing.

Units with flat ports are synthesized from the RTL. Units with interface
ports are cut from the netlists of `make synth`, the channel units from the
channel netlist and the shared units from the top-level netlist.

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
| `kq_ro_demod` | 80,202 | split into `kq_ro_nco`, `kq_ddc`, `kq_integrator`, `kq_discriminator` and `kq_charge_sense`. The register block and the weight memory have interface ports and are not laid out |
| `kq_stats` | 79,496 | `kq_stats_syn`, with counters and sums for 8 of the 32 result bits (`NumCountedBits`), 34,416 cells |
| `kq_env` | 42,589 | not laid out, because it has no submodule with flat ports and no size parameter |

The window registers of `kq_fir` and the glue logic of `kq_cond` and
`kq_ro_demod` have no layout of their own. `kq_iir_syn` leaves out the
feed-forward products, whose path from the `coef_b` ports had the least
slack of the full `kq_iir` before placement (+97.2 ps).

The results below were measured with `make pnr PNR_UNIT=<unit>`, one unit
per call and up to three at a time on a shared 8-core machine, so the run
times are longer than on an idle one. Cells include the hold buffers, slack
is in ps and area in um2. The source column names the commit of the RTL or
of the netlist that was laid out.

| Unit | Source | Cells | Macros | Area | Setup WC | Hold WC | Setup BC | Hold BC | Unrouted | DRC | Time (min) | Peak (GB) | Result |
|---|---|---|---|---|---|---|---|---|---|---|---|---|---|
| `kq_sincos` | earlier RTL | 5,559 | 0 | 600.8 | +1333.9 | +25.1 | +1775.6 | +22.5 | 0 | 0 | 47.6 | 4.3 | pass |
| `kq_skew` | 0bae760 | 3,784 | 2 | 845.1 | +584.7 | +36.2 | +877.1 | +12.4 | 0 | 0 | 64.2 | 3.2 | pass |
| `kq_fir_leaf` | 0bae760 | 38,784 | 0 | 4520.3 | +280.0 | +135.9 | +1296.7 | +43.8 | 0 | 0 | 166.9 | 11.2 | pass |

`kq_sincos` is part of `kq_nco` and serves as the quick check of the flow. It
was routed on RTL from before the registered channel boundaries.

The units below have no finished layout. The cell counts are those of the
flat synthesis for units from the RTL, and those of the netlists of
`make synth` at commit 0bae760 for the channel and shared units. Slack
before placement is the worst setup slack of the flat synthesis at the slow
corner without wire load. The layouts wait for a machine that can run them, and the channel and shared
units should then be cut from netlists of the RTL that is released.

| Unit | Cells | Reason |
|---|---|---|
| `kq_qmc` | 32,047 | stopped in detailed routing at 7 GB to leave memory for other jobs. After global routing the flow reported setup +65.0 ps and hold +36.5 ps |
| `kq_iir_syn` | 27,804 | not run. The first build, with both state loops in full, was over the limit at 47,565 cells and was stopped. The state loop had +1487.0 ps before placement |
| `kq_ddc` | 17,466 | not run, +607.4 ps before placement |
| `kq_ro_nco` | 10,698 | not run, +1002.4 ps before placement |
| `kq_integrator` | 2,206 | not run, +920.9 ps before placement |
| `kq_discriminator` | 13,075 | not run, +810.1 ps before placement |
| `kq_charge_sense` | 25,075 | not run, +1163.1 ps before placement |
| `kq_stats_syn` | 34,416 | not run, +1245.9 ps before placement |
| `kq_prog_fetch`, `kq_nco`, `kq_env_mem`, `kq_ch_regs` | 4,782, 27,232, 22,281, 8,154 | not run |
| `kq_decode`, `kq_issue` | 5,343, 13,282 | not run, and their RTL was still changing |
| `kq_trigger`, `kq_env_host`, `kq_barrier`, `kq_timebase`, `kq_meas`, `kq_errlog`, `kq_capture` | 1,742, 2,519, 4,034, 4,190, 10,247, 18,351, 20,701 | not run |
| `kq_host_regs`, `kq_reg_xbar`, `kq_mem_port` | 643, 1,463, 16,517 | not run, and their RTL was still changing |

Every "not run" unit waited in a queue behind the runs above, because the
shared machine allowed three layouts at a time and none while a full-design
timing or gate-level run needed the memory.

## Running

The test command is `make ci`. It runs six targets and prints the time of
each and a closing line `N passed, N failed`:

* `make lint`: Verilator `-Wall` and slang.
* `make elab`: Yosys with `read_slang` (latches, loops, drivers).
* `make test`: every test in `dv/tests/tests.list`.
* `make coverage`: the test list again on coverage builds in a copy of the
  tree, line and branch coverage of the shipped RTL and every cover point of
  the test plan.
* `make formal`: every SymbiYosys proof in `dv/formal`.
* `make mutants`: every active row of the mutant table.

The physical targets use the OpenROAD flow scripts for ASAP7 and are not part
of `make ci`. They are listed below.

| Target | Action |
|---|---|
| `make synth` | synthesizes one `kq_channel`, then `kq_top` around eight empty channel shells, links the two netlists and times the result at the slow corner before placement |
| `make synth SYN_TOP=kq_channel` | the channel alone, or any flat unit by its module name |
| `make pnr` | lays out every unit of `KQ_PNR_UNITS` in `syn/config.mk` on its own, `PNR_UNIT=<module>` picks one |
| `make gate` | runs the netlists of `make synth` in Icarus from unknown values, then a directed pulse through the top-level ports |

Every unit that is laid out must stay under 40,000 cells, and `syn/config.mk`
lists how the larger units are split.

`.ci/run` installs what is missing and calls it. On an 8-core machine the six
targets took 16 s, 37 s, 246 s, 432 s, 349 s and 369 s, about 24 minutes in
all, and `make ci` closed with 347 passed, 0 failed.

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
| Line and branch coverage of the shipped RTL, with no exclusions | 96.6 % of 2,136 line points, 97.6 % of 2,044 branch points | 90 % each | `make coverage` |
| Cover points of the test plan (SVA cover statements and testbench counters) | 202 of 208 hit, the other 6 listed as unreachable | every point | `make coverage` |
| Proofs | 15 of 15 runs pass: 9 proofs (7 unbounded, the memory port bounded at 22 and 18 cycles) and 6 cover runs that reach the proved states | all | `make formal` |
| Mutants killed | 28 of 28 active rows, 2 rows waived, 4 rows left | every active row, at most 2 waived | `make mutants` |
| Layout of `kq_sincos` at 320 MHz: every net routed, no DRC violation | setup +1333.9 ps (WC) and +1775.6 ps (BC), hold +25.1 ps (WC) and +22.5 ps (BC), 5,559 cells, 600.8 um2 | no negative slack | `make pnr PNR_UNIT=kq_sincos` |

## Known issues

* `make synth` synthesizes `kq_channel` once, the top level with the channels
  as black boxes, and times the linked netlist, but it has not yet completed on
  the current RTL. The synthesis of one channel alone ran for more than an
  hour on this machine, most of it in the conditioning chain. So there is no
  slack figure for the design with the registered channel boundaries and the
  wider IIR, and no measured slack for the DC slew loop or for the paths
  between a channel and a shared unit. The figures so far were all taken on
  RTL before the boundary change and the new IIR. `make synth` on that RTL,
  with the full conditioning chain, gave -97.8 ps before placement (944 of
  185,313 endpoints below zero, 4,049,193 cells, 1 h 48 min and 10.5 GB). Its
  worst path was the single-cycle RDO loop from `kq_issue` through `kq_meas`
  back into the condition decision, which the boundary change replaces with
  flops. Earlier runs gave +775.7 ps for one channel
  (`make synth SYN_TOP=kq_channel`) and +156.4 ps for the full design without
  the matrix, FIR and IIR.
* `make pnr` has routed one unit, `kq_sincos` (47.6 min, 4.3 GB). No other
  unit of the channel or of the top level has been through layout, so the FIR
  leaves and the other units of the layout plan are still open. `kq_env`
  (43,054 cells) is above the 40,000-cell limit of a layout unit and has no
  split yet.
* `make gate` has run only on netlists of the RTL before the boundary change.
  The directed pulse passed in Icarus on the top-level netlist with channel 0
  and seven empty channel shells (first and last non-zero DAC cycle 31 and 42
  cycles after the START write, as on the RTL). The full linked netlist was
  not run, because the channel alone needed 4.8 GB in Icarus. After reset,
  the data fields that travel with a valid flag stay unknown until their
  first load, because their flops are not reset: at the ports the AXI4-Lite
  BRESP, RRESP and RDATA, the AXI4 slave BID, BRESP, RID, RDATA, RRESP and
  RLAST and the capture WDATA, and inside the payloads of the barrier and RDO
  requests. The valid flags are known, but the reset check counts every
  output and fails. The linked netlist also holds the channel-0 netlist in all
  eight slots, so a barrier on channels 1 to 7 decodes against the wrong mask
  bit there.
* The mutant table holds 18 control and 12 datapath rows among its 30 live
  rows, against the requirement of half in control logic, because earlier
  rows may not leave the table. Rows `env_01` and `readout_01` are waived: the
  first as equivalent by reasoning only (no `eqy` proof was made), the second
  because it only changes the sums of a shot that is already invalid.
* The memory port proofs are bounded (22 cycles for writes, 18 for reads) and
  do not check that a write response waits until its burst has reached the
  target. The barrier proof assumes that a channel never arrives and halts in
  the same cycle, the RDO arbitration proof does not cover the window and tag
  values handed to the readout, and the error log proof leaves out host writes
  (a clear of the drop counter).
* Six cover points are listed as unreachable with their reasons: a halt or log
  record with code `QUEUE_UNDERRUN` (four points) and an AXI4-Lite read with
  SLVERR (two points).
* An input can enter host-update mode while an RDO on it is between its
  arbitration and its start. That shot is then invalid but not logged.
* The RDO arbitration stage and several issue-engine inputs at the channel
  boundary (trigger edges, barrier release and failure flags) pass more than a
  short decode before their flops. Their timing after placement is not known,
  because no channel has been placed.
* A partial write to the envelope descriptor table that straddles a START can
  land up to two cycles after a decoder has read the old entry.
* The specification leaves open the numbering of capture record tags, the SI
  and SQ fields of a charge-sensing record, whether the invalid write of a
  rejected or cancelled RDO makes a capture record, and which of a cut and a
  readout reset logs an RDO hit by both. The model's choices are listed in the
  testbench's README and those cases are not compared.
* The top-level model accepts a shift of -1 to +2 cycles for a coefficient
  written during a pulse and then holds the design to the shift it shows. It
  judges the readout-setting locks in the cycle the write takes effect, so the
  edge cycle of those locks is not tested, and its log check accepts any order
  among the oldest eight records, so the lane arbiter's order is not enforced.
* Capture drops are checked against a floor of 28 queued records, and WPTR and
  the idle status are compared with a settling allowance (16 cycles for WPTR,
  64 quiet cycles for idle).
* The IIR takes time constants of 64 to 2^20 samples and positive poles only.
  It costs about 115,000 cells per channel.
* The envelope memory tracks one open read-modify-write, so the memory port
  limits partial-line writes to one line every four cycles per target.
* The model-only (loopback) build of the harness fails `random_cond` on 7 of
  16 seeds on clip-counter reads. That build is not part of `make test`.
