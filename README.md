# Kembs-QCU

Kembs-QCU is an eight-channel, instruction-driven qubit control and readout
sequencer in SystemVerilog for ASAP7 at 320 MHz. Each channel runs its own
program and builds every pulse from the parameters of its instructions: a
four-frame NCO, an envelope with stretch and interpolation, amplitude scaling
and an output stage, at four 16-bit samples per cycle on its I and Q DAC
lanes. Two readout inputs demodulate ADC samples into single-shot outcomes
that steer conditional instructions on every channel.

The specification is `doc/specification.rst`, the ports and registers are in
`doc/interface.rst`, and the design review table is `doc/design_review.rst`.

## Block diagram

```
 AXI4-Lite --> kq_host_regs --register bus--> register block of every unit
 AXI4 slave -> kq_mem_port --memory bus--> program banks, envelope copies, weights
                              +---------------- kq_channel x8 -----------------+
 trig_i ----> kq_trigger --+  | kq_prog_fetch -> kq_decode -> queue -> kq_issue |
 kq_timebase --------------+->|   kq_nco (4 frames) -+                          |
 kq_barrier <------------->+  |   kq_env ------------+-> mix -> kq_cond -> DAC  |
                              +-------^--------------------------+-------------+
                              outcomes|                 RDO requests|
 adc x2 -> kq_ro_demod x2 -> results -> kq_meas (outcome register) -> channels
 every unit -> error events -> kq_errlog -> registers, irq_o
```

## Features

The features below are built and tested at the top level or in a unit
testbench, as the results table shows.

* Program store: two banks of 1,024 instructions per channel in SRAM macros,
  one instruction per cycle, decode of every illegal instruction into a halt,
  END with an atomic bank swap whose arm waits for accepted host writes.
* Timed issue engine: 48-bit time base, START at once or at an absolute time
  with the refusal rule, WAIT, SYNC on filtered triggers, barriers with
  identical masks and timeouts, stop, halts with exact zero at the DAC.
* NCO bank: four frames with 32-bit accumulators, four phases per cycle, a
  quarter-wave table with first-order correction, per-frame feedback rules.
* Envelope engine: 16K-sample memory replicated per channel, stretch 1 to 16
  with linear interpolation, amplitude scaling, RF mixing, DC slew limiter.
* Output stage: saturation with clip counters, skew of 0 to 255 samples,
  exact-zero mask.
* Readout demodulators in reflectometry and charge-sensing modes, and the
  measurement unit with the outcome register, RDO arbitration and deadline
  rule.
* Host: AXI4-Lite registers with locks, AXI4 memory port with INCR and FIXED
  bursts, byte strobes and read-modify-write, timestamped error log, `irq_o`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL by unit, file lists `kq_rtl.f` (synthesis) and `kq_sim.f` (with the macro models), lint waivers |
| `dv/` | bound checkers (`sva/`), model and harness, unit testbenches, test inputs (`tests/cases/`), mutant table |
| `doc/` | specification, interface, design review |
| `syn/` | synthesis configuration and constraints |
| `sw/` | register header for software |
| `scripts/` | lint, elaboration, test runner, mutants, table generator |

## Running

The test command is `make ci`. It runs `make lint` (Verilator `-Wall` and
slang), `make elab` (Yosys with `read_slang`: latches, loops, drivers),
`make test` (every test in `dv/tests/tests.list`) and `make mutants`, and
prints a closing line `N passed, N failed`. `.ci/run` installs what is missing
and calls it.

## Measured results

Each figure below names the make target that measured it.

| Figure | Value | Target | Measured by |
|---|---|---|---|
| NCO worst spur over 50 frequencies, 64K samples | -116.7 dBc | -90 dBc | `make test` (test `nco_spur`) |
| Discriminator agreement, reflectometry, 10,000 shots | 99.99 %, worst disagreement 0.198 LSB | 99.9 %, 1 LSB | `make test` (test `readout_agreement`) |
| Discriminator agreement, charge sensing, 10,000 shots | 100 % | 99.9 %, 1 LSB | `make test` (test `readout_agreement`) |

## Known issues

* The quadrature-correction matrix, FIR, IIR, statistics and capture engine
  are not built. Their pipeline stages pass samples unchanged.
* Timing has not been closed: `make synth` has not been run on the full design.
