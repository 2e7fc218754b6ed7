===========================
Kembs-QCU Specification
===========================

1 Design
========

Kembs-QCU is an eight-channel, instruction-driven qubit control and readout
sequencer. Every channel runs its own program from on-chip memory and builds
each pulse from the parameters of its instructions: a numerically controlled
oscillator (NCO) with four phase frames, an envelope read from the channel's
copy of the envelope memory with integer stretch and linear interpolation, amplitude
scaling, and an output conditioning chain. Each channel drives two DAC lanes
(I and Q) with four 16-bit samples per clock cycle. Two readout inputs take two
16-bit ADC samples per cycle each, and their single-shot outcomes are fed back
into the schedules of all channels.

The block runs on one clock (``clk``, 320 MHz, 3.125 ns) with one synchronous
active-low reset (``rst_n``). The only asynchronous inputs are the four trigger
lines. Host access uses three ports: AXI4-Lite (32-bit) for registers, an AXI4
slave (64-bit) for the program, envelope and weight memories, and an AXI4
master (128-bit) for capture.

The figure below shows the units and what passes between them.

.. code-block:: text

    AXI4-Lite --> kq_host_regs --register bus--> register block of every unit
    AXI4 slave -> kq_mem_port --memory bus--> program banks, envelope copies, weights
                                 +---------------- kq_channel x8 -----------------+
    trig_i ----> kq_trigger --+  | kq_prog_fetch -> kq_decode -> queue -> kq_issue |
    kq_timebase --------------+->|   kq_nco (4 frames) -+                          |
    kq_barrier <------------->+  |   kq_env ------------+-> mix -> kq_cond -> DAC  |
                                 +-------^--------------------------+-------------+
                                 outcomes|                 RDO requests|
    adc x2 -> kq_ro_demod x2 -> results -> kq_meas (outcomes, statistics) -> kq_capture -> AXI4 master
    every unit -> error events -> kq_errlog -> registers, irq_o
    rst_n -> kq_reset_tree -> reset of every unit, gate of the three AXI ports

Each channel is set at run time to RF mode (I/Q output) or DC mode (output on
I, Q held at zero). Each readout input is set at run time to reflectometry or
charge sensing.

1.1 Features
------------

The features of the block are listed below.

* Eight channels, each with two program banks of 1,024 64-bit instructions and
  an atomic bank swap while running.
* One instruction per cycle per channel sustained, with no dead time between
  instructions.
* A 48-bit global time base, START at once or at an absolute time, SYNC on
  filtered external triggers and cross-channel barriers.
* Four phase frames per channel with 32-bit accumulators, four phases per
  cycle and a quarter-wave sine table with first-order correction.
* A 16K-sample envelope memory, stretch from 1 to 16 with linear
  interpolation, amplitude scaling and a slew limiter for DC ramps.
* Output skew of 0 to 255 samples and saturating 16-bit outputs with clip
  counters.
* Readout by reflectometry or charge sensing with a 32-bit outcome register
  that steers conditional instructions within 32 cycles.
* A timestamped error log and an interrupt output.

2 Conventions
=============

A cycle is named by the value of the time base during it. The time base is a
48-bit counter that holds zero in the first cycle in which the units are out
of reset, L_RESET cycles after ``rst_n`` is released (section 11), and
increments at every rising edge of ``clk`` after that, wrapping at 2^48. An
input presented in cycle *t* is sampled at the edge that ends cycle *t*. An
output in cycle *t* is the value present at the port during cycle *t*.

The DAC lanes carry four samples per cycle. Lane *k* of cycle *t* is sample
number 4 *t* + *k*, so lane 0 is the earliest. The ADC inputs carry two samples
per cycle in the same order.

Each instruction has a start cycle *S*. The start of an instruction is the start
of the previous one plus the previous one's duration. An instruction takes
effect on the four samples of its start cycle, which reach the DAC ports in
cycle *S* + L_OUT when the skew is zero.

A register write is accepted in the cycle *C* in which its AXI4-Lite address and
data handshakes complete. It takes effect in cycle *C* + L_REG.

All arithmetic is two's complement. ``sat16(x)`` clamps *x* to
[-32768, 32767]. ``x >>> n`` is an arithmetic right shift, which rounds towards
minus infinity. Rounding is always done by adding half an LSB before the
shift, written ``rnd(x, n) = (x + 2^(n-1)) >>> n``.

3 Instruction set
=================

Instructions are 64 bits wide and are stored four to a 256-bit memory line.
Bits 63 to 60 hold the opcode. The opcodes are listed in the table below.
Opcode 0 and every opcode not listed are illegal, so a cleared bank halts
rather than running.

========  ======  ===============================================================
Opcode    Name    Action
========  ======  ===============================================================
``0x1``   STA     set the amplitude
``0x2``   STF     set the frequency of a frame
``0x3``   STP     set or add the phase offset of a frame
``0x4``   STAP    set the amplitude and the phase offset together
``0x5``   RDO     read out an input into a result bit, playing a pulse
``0x6``   WAIT    wait for a number of cycles
``0x7``   SYNC    wait for a filtered trigger edge
``0x8``   BAR     wait at a barrier with other channels
``0x9``   END     end the program or swap banks
========  ======  ===============================================================

3.1 Encoding
------------

The four pulse instructions STA, STF, STP and STAP share the layout below.

=========  ========  ===============================================================
Bits       Field     Meaning
=========  ========  ===============================================================
63:60      opcode
59         silent    1 turns the channel off, 0 turns it on and restarts the envelope
58:57      frame     phase frame used from this instruction on
56:55      cond      0 always, 1 if the result bit is set, 2 if clear, 3 illegal
54:50      bit       result bit tested by the condition, zero when cond is 0
49:44      env       envelope ID, 0 is the flat envelope
43:28      duration  cycles until the next instruction starts, 1 to 65,535
27:0       payload   as listed below
=========  ========  ===============================================================

The payloads of the pulse instructions are given in the next table. Payload bits
not listed are reserved.

========  =======  ==============================================================
Name      Bits     Payload
========  =======  ==============================================================
STA       15:0     amplitude *A*, signed, full scale 32,767
STF       27:0     frequency *F*, bits 31:4 of the per-sample phase increment
STP       16       0 sets the phase offset, 1 adds to it
STP       15:0     phase *P*, bits 31:16 of the phase offset
STAP      27:14    amplitude, signed, bits 15:2 of *A* (bits 1:0 zero)
STAP      13:0     phase, bits 31:18 of the phase offset, always set
========  =======  ==============================================================

RDO plays a pulse like the instructions above and opens a readout window. Its
duration is its window length.

=========  ========  ===============================================================
Bits       Field     Meaning
=========  ========  ===============================================================
63:60      opcode    ``0x5``
59         silent    as for the pulse instructions
58:57      frame     as for the pulse instructions
56:55      cond      reserved, must be 0
54:50      bit       result bit written by the readout
49:44      env       envelope ID
43         input     readout input
42:41      set       discrimination set
40:32      reserved
31:0       window    window length and duration in cycles, 1 to 2^32-1
=========  ========  ===============================================================

The control instructions use the fields below. Every bit not listed is
reserved.

========  =======  ==============================================================
Name      Bits     Field
========  =======  ==============================================================
WAIT      43:0     duration in cycles, 1 to 2^44-1
SYNC      33:32    trigger
SYNC      31:0     timeout in cycles, 0 selects the channel's default timeout
BAR       39:32    channel mask, must contain the channel itself
BAR       31:0     timeout in cycles, 0 selects the channel's default timeout
END       43:28    duration in cycles, at least L_SWAP
========  =======  ==============================================================

3.2 Illegal instructions
------------------------

An instruction is illegal when any of the following holds. The channel then
halts at the cycle in which the instruction would have started, and nothing
of the instruction takes effect.

* The opcode is not listed (code ``ILLEGAL_OPCODE``).
* A reserved bit is set, the condition field is 3, or a BAR mask does not
  contain the channel itself (code ``ILLEGAL_FIELD``).
* The duration, window or WAIT duration is zero (code ``ZERO_DURATION``).
* The envelope ID is not 0 and is above the envelope count, or its descriptor
  has zero length or runs past the end of the envelope memory (code
  ``ENV_RANGE``).
* The END duration is below L_SWAP (code ``SHORT_END``).

The checks are made in the order listed, and the first failing check gives
the code.

3.3 Pulse semantics
-------------------

A pulse instruction (STA, STF, STP, STAP, RDO) applies its parameters in its
start cycle and makes its frame the channel's current frame. Amplitude belongs
to the channel. Frequency and phase offset belong to the frame. With silent
clear it turns the channel on and restarts the envelope from its first sample.
With silent set it turns the channel off, so the pulse path outputs zero, while
the parameters still update.

WAIT, SYNC and BAR keep the channel on or off. With the channel on, the
envelope continues and then holds its last sample.

A conditional pulse instruction decides in its start cycle. When the decision
is false the instruction is skipped, and it behaves exactly as a WAIT of the
same duration. The channel's on or off state, its envelope and its offsets
carry on and no parameter changes.

Exact zero at the DAC ports is reserved for a channel that is idle, primed,
done, halted, stopped or in reset. A running channel that is off still passes the
output offsets of the conditioning chain.

4 Schedule and run control
==========================

4.1 Channel states
------------------

Each channel is in one of the states below. The state is read from the
channel's status register.

==========  =====  =====================================================================
State       Code   Meaning
==========  =====  =====================================================================
IDLE        0      after reset, output zero
PRIMED      1      START accepted, first instructions fetched, waiting for the start cycle
RUNNING     2      issuing instructions
DRAINING    3      stopped issuing, the last samples are still in the output pipeline
DONE        4      ended at END without a swap
HALTED      5      ended on an error, the halt code and address are recorded
STOPPED     6      ended by a host stop command
==========  =====  =====================================================================

A channel is busy while PRIMED, RUNNING or DRAINING. When a channel stops
issuing in cycle *H* (END without swap, halt or stop), its output is exact zero
from the samples of cycle *H* on. It stays in DRAINING until cycle
*H* + L_DRAIN, when it enters DONE, HALTED or STOPPED. L_DRAIN covers L_OUT and
the largest skew, so the final state is reported only once the last sample of
the run has left the DAC ports. The channel's skew, mode and slew settings stay
locked until then.

4.2 START
---------

The START command register names a channel mask and is accepted in cycle *C*.
An immediate START starts every selected channel in cycle *C* + L_START. An
absolute START uses the 48-bit start time *T* from the START_TIME registers. The
difference *T* - *t_C* (with *t_C* the time base in cycle *C*) is taken modulo
2^48 as a signed number. When it is below L_START (a time that has passed, is
too near or lies across the wrap), the command is refused. Otherwise the
selected channels are PRIMED and start in cycle *T*.

The command is refused, and no channel starts, when any selected channel is
busy (code ``START_BUSY``), when the absolute time is too near (code
``START_TIME``) or when the readout clear mask names an input with a window
scheduled or open (code ``START_RO_CLEAR``), and when it meets a time-base
load of the chip link (code ``START_ALIGN``, section 12.5). A refused command is logged with
the channel mask in the detail field. When several refusals apply, the code is
the first of ``START_ALIGN``, ``START_BUSY``, ``START_TIME`` and
``START_RO_CLEAR`` that applies. The busy and readout-clear conditions
are judged in cycle *C* + 1, and a window counts as scheduled from its RDO's
start cycle *S*, so a START with a readout clear accepted in *C* >= *S* - 1 is
refused. A window that starts later is covered by the check in the start cycle
(section 5.4). The register write of a refused command still completes with
OKAY, so software reads the log or SUMMARY to see the refusal.

When a channel starts, it fetches from address 0 of its active bank and its
run context is reset: amplitude 0, current frame 0, channel off, slew limiter
level 0. The frames keep running unless the clear bit is set. With the clear
bit set, the accumulator, frequency and phase offset of all four frames of
every selected channel are zero in the start cycle, before the first
instruction applies its parameters, so repeated runs are phase-repeatable and
channels started together are coherent. The frames are cleared in that cycle
even when a stop takes effect in it. The readout clear mask selects readout
NCOs that are cleared in the same cycle.

4.3 Timing of instructions
--------------------------

An instruction with duration *d* that starts in cycle *S* is followed by the
next instruction in cycle *S* + *d*. One-cycle instructions can follow each
other in every cycle. An RDO's duration is its window length. The next
instruction after a SYNC or BAR starts at the time given in sections 4.4
and 4.5.

The issue engine works out its schedule L_ANN + 1 cycles ahead of the start
cycles, so an RDO that starts in cycle *S* is announced to the measurement unit
in cycle *S* - L_ANN whatever instructions come before it. L_START, L_SYNC,
L_BAR and L_SWAP are long enough for this, and no program can make an
announcement late. A conditional instruction still decides in its own start
cycle (section 5.2).

4.4 SYNC
--------

Each trigger line passes a two-flop synchronizer and a glitch filter of width
*W* (1 to 255 cycles per trigger, a register value of 0 acts as 1). When
``trig_i[n]`` is sampled high in cycles *t0* to *t1*, the synchronized level is
high in cycles *t0* + 2 to *t1* + 2. The filter's output rises in cycle
*E* = *t0* + 2 + *W* when the level has been high for *W* consecutive cycles,
and falls after it has been low for *W* consecutive cycles. A change of level
that does not last *W* cycles is rejected, counted in the trigger's glitch
counter and logged (code ``TRIGGER_GLITCH``). The event of a rejected high
pulse sampled in cycles *t0* to *t1* takes place in cycle *t1* + 3, the first
cycle in which the synchronized level is low again, and a rejected low pulse
is handled the same way.

A SYNC that starts in cycle *S* waits for a rising filter edge in a cycle
*E* >= *S*. The next instruction starts in cycle *E* + L_SYNC, so every channel
waiting on one trigger resumes in the same cycle. When no edge comes before
cycle *S* + *timeout*, the channel halts in that cycle (code ``SYNC_TIMEOUT``).
An edge in cycle *S* + *timeout* - 1 is still taken. The edges of a
link-sourced line come from the chip link (section 12.6), and a SYNC on a line
marked broken halts with code ``SYNC_BROKEN``.

4.5 BAR
-------

A BAR that starts in cycle *A* arrives at the barrier in that cycle and waits
until every channel in its mask is waiting at a BAR with an identical mask. The
barrier completes in the cycle *X* in which the last member arrives, and every
member starts its next instruction in cycle *X* + L_BAR. A channel waiting at a
BAR with a different, overlapping mask is not counted, because pairwise and
then wider barriers are normal programs. Arrivals are cleared when the barrier
completes, so a later BAR always starts a new barrier.

A waiting channel halts with code ``BAR_TIMEOUT`` in cycle *A* + *timeout* + 3
if the barrier has not completed by cycle *A* + *timeout*. A completion in
cycle *A* + *timeout* still wins, so a barrier releases all its members or
none. A waiting channel halts with code ``BAR_MEMBER_HALTED`` in cycle *Y* + 3,
where *Y* is the first cycle from *A* on in which a member of its mask is
halted or stopped. A member that halted or stopped before the BAR started gives
*Y* = *A*. A member counts as halted or stopped from the cycle in which it
halts or stops (section 4.7). When *Y* = *A* + *timeout*, the code is
``BAR_MEMBER_HALTED``.

4.6 END and bank swap
---------------------

Each channel has two program banks, the active bank and the shadow bank. The
host arms a swap through the channel command register. From the cycle the arm
takes effect, host accesses to the shadow bank complete with SLVERR. The arm
completes when every host write that already reached the bank has been written
to the macro. The status register shows both the arm and its completion.

An END that starts in cycle *S* takes a completed arm. The active bank toggles,
the arm clears, fetch restarts at address 0 of the new active bank and the
first new instruction starts in cycle *S* + *d* (the END duration). The channel
state carries on during the END as during a WAIT. An END with no completed arm
stops the channel as done in cycle *S*. A pending arm can be withdrawn by the
disarm command as long as no END has taken it.

4.7 Halts and stop
------------------

A halt ends the run in the cycle in which it occurs, and the output is exact
zero from the samples of that cycle. The halt code and the address of the
halting instruction are kept in the status register and logged. The halt
causes are the illegal instructions of section 3.2 (at the instruction's start
cycle), fetch past the last address of a bank (at the cycle in which
instruction 1,024 would start, code ``FETCH_PAST_END``), and the SYNC and BAR
cases of sections 4.4, 4.5 and 12.6. Fetch delivers one instruction per cycle,
and L_START and L_SWAP cover its restart, so the next instruction is always in
the instruction queue when it is due. A follower of the chip link can stop its
busy channels when it loses lock (section 12.9), as the stop command does.

The stop command stops a channel in cycle *C* + L_REG. A channel that is
PRIMED or RUNNING then drains and ends STOPPED, and a channel that is not busy
enters STOPPED at once. A stop that takes effect while the channel is DRAINING,
or in the cycle in which it enters its final state, has no effect.
Stop holds no logic in reset, so the channel's registers and program banks
accept host accesses in the next cycle.

When a channel halts or stops in cycle *H*, an RDO that starts in cycle
*H* + L_ANN or later is never announced. Neither is an RDO that is itself
illegal or that follows a halting instruction, because the schedule ends at
that instruction. Announced RDOs that the halt or stop cuts are completed as
section 5.4 describes.

5 Conditions and the outcome register
=====================================

5.1 Outcome register
--------------------

The measurement unit holds a 32-bit outcome register. Each bit has a value, a
valid flag, an invalid flag, a pending flag and the tag of the RDO that owns it.
After reset every bit is not valid, not invalid and not pending, with value 0.

An RDO that starts in cycle *S* is announced in cycle *S* - L_ANN. The
measurement unit arbitrates all announcements of one cycle together
(section 7.1) and registers the decision in cycle *S* - 2. The RDO that owns
bit *b* sets its pending flag in its start cycle *S* and gives the bit a new
tag. Its result is written by the readout in cycle *W* + L_RESULT - L_DELIVER
and delivered L_DELIVER cycles later, in every channel at once. In the delivery
cycle the bit becomes valid, its value and invalid flag take the result's, and
its pending flag clears. A result is stale when a later RDO owns the bit by the
result's delivery cycle. A stale result is dropped, so nothing is delivered and
the bit stays pending for the later RDO, and it is logged (``STALE_RESULT``)
in its write cycle. A rejected RDO that owns its bit writes it invalid in its
start cycle, so that result is delivered in cycle *S* + L_DELIVER. Such a
write is dropped without a log when a later RDO owns the bit by its delivery
cycle.

The channels decide on the outcome view, a register at the output of the
measurement unit. In every cycle *t* the view holds exactly the outcome
register of cycle *t* + 1, so the decision for an instruction that starts in
*S* is taken in *S* - 1 on the register of cycle *S*. The delivery strobes of
the feedback rules come from the same view. Host reads return the outcome
register itself.

The default register holds one default value per bit. It reaches the
decisions from its own flop, so an instruction that starts in *S* takes a
default bit from the default register of cycle *S* - 1. Unlike most registers
(section 2), a DEFAULT write accepted in cycle *C* is in the default register
from cycle *C* + 2, so it decides the instructions that start from cycle
*C* + 3.

5.2 Conditional decision
------------------------

A conditional instruction decides in its start cycle *S*. It uses bit *b* only
if *b* is valid, not pending and not invalid in that cycle. Otherwise it takes
bit *b* of the default register (as it stands in cycle *S* - 1), sets the channel's violation flag and logs the
event: ``COND_INVALID`` when the bit is invalid and not pending, and
``COND_LATE`` in every other case (pending, or never measured). The schedule is
unchanged. Because a pending flag covers the whole time from the RDO's start to
the delivery of its result, a decision never uses a bit whose window has not
closed.

5.3 Feedback rules
------------------

Each frame of every channel has one feedback rule (enable, bit, polarity, phase
step *P*). In a cycle in which bit *b* is delivered valid, not invalid and with
the value equal to the polarity, the rule adds ``P << 16`` to the frame's phase
offset, effective for the samples of that delivery cycle. When an STP and a
rule update one frame in the same cycle, the STP is applied first and the
rule's step is added to the result.

5.4 Committed RDOs
------------------

The announcement commits an RDO. An RDO that owns its bit always completes
under its own tag, with a result, an invalid write or a stale drop, so the
pending marks that other channels have already seen stay consistent. An
accepted RDO is cancelled when its channel halts or stops in a cycle *H* before
its pulse has ended (*S* + *window* - 1 >= *H*), or when a readout reset of its
input takes effect before its window has closed. A cancelled RDO writes its bit
invalid under its own tag and is logged once with code ``RDO_CUT`` and the bit
number as detail. The cycles depend on how far the RDO has come, as listed
below. *R* is the first cycle in which the input is in reset, which is
L_REG cycles after the reset command is accepted.

===================  ====================  ================  ===========  ===================
Cancelled by         RDO                   Window            Bit written  Logged by, in cycle
===================  ====================  ================  ===========  ===================
halt or stop in *H*  *S* >= *H* + 2        never opened      *S*          measurement, *S*
halt or stop in *H*  *S* <= *H* + 1        ended in *H* + 3  *H* + 11     readout, *H* + 3
readout reset        *S* = *R* or *R* + 1  never opened      *S*          measurement, *S*
readout reset        *S* < *R* <= *W*      ended in *R*      *R* + 8      readout, *R*
===================  ====================  ================  ===========  ===================

Every invalid write is delivered L_DELIVER cycles after it. A window that is
ended yields one result through the normal result path, with its invalid flag
set and value 0, so a result whose window had already closed is not affected.
A cancelled RDO still sets its pending flag and takes its tag in *S*. An RDO
that was rejected has already written its bit and is not cancelled again.

An RDO hit by both a cut and a readout reset is written and logged once, with
``RDO_CUT``, by the cancellation that reaches it first. When either of them
matches a row of the table in which the window never opened, that row applies
and the measurement unit logs the RDO in *S*. Otherwise the window ends in the
earlier of cycles *H* + 3 and *R*, the readout logs the RDO in that cycle and
writes the bit eight cycles later, and the later cancellation finds the window
closed. The readout reset still holds the input in reset for its 16 cycles.

A cut RDO stops making its input busy for RDOs announced from cycle *H* + 2
on. While the input is in reset, RDOs are rejected as section 7.1 describes.
The channel announces no RDO from cycle *H* on.

A START that clears the readout NCO of an input (section 4.2) takes effect in
its first start cycle *S0*. Every RDO on that input that started before *S0*
and whose window has not closed by then (*W* >= *S0*) gets an invalid result,
wherever the RDO was in its announcement, arbitration or schedule when the
START was accepted. Its window runs to its end, its result is written in the
normal cycle, and the readout logs ``RO_CLEAR_IN_WINDOW`` in *S0* with the
input as detail. An RDO that starts in *S0* or later opens its window on the
cleared phase and is not affected. A window that a readout reset or a cut ends
in *S0* is logged only as ``RDO_CUT``.

6 Pulse datapath
================

The datapath of a channel handles four samples per cycle with a fixed depth in
both modes. The stages below are defined bit-exactly. Sample *k* (0 to 3) of
cycle *t* uses the channel's state in cycle *t*.

6.1 NCO
-------

Each frame *f* holds a 32-bit accumulator ``acc``, a 32-bit phase increment
``inc`` and a 32-bit phase offset ``off``. STF sets ``inc = F << 4``. STP sets
``off = P << 16`` or adds ``P << 16`` modulo 2^32. STAP sets
``off = P14 << 18``. Every frame advances in every cycle, whether used or not:

.. code-block:: text

    acc(t+1) = acc(t) + 4 * inc(t)           (mod 2^32)
    phase(t, k) = acc(t) + k * inc(t) + off(t)  (mod 2^32)

Here ``inc(t)`` and ``off(t)`` are the values after the instructions of cycle
*t* have been applied, so a frequency change takes effect on sample 0 of its
start cycle without a phase step. The accumulators, increments and offsets are
zero after reset and after a START with the clear bit. The current frame's
phases feed the sine and cosine stage.

6.2 Sine and cosine
-------------------

``kq_sincos`` maps a 32-bit phase *p* to 18-bit sine and cosine values. The
phase is split into a quadrant ``q = p[31:30]``, a table index
``i = p[29:22]`` and a signed residual ``d = p[21:11] - 1024`` (range -1,024
to 1,023). The table holds, for ``theta_i = (i + 0.5) * pi / 512`` and
``K = 131071``:

.. code-block:: text

    S[i]  = round(K * sin(theta_i))
    C[i]  = round(K * cos(theta_i))
    SD[i] = round(2 * pi * K * sin(theta_i) / 128)
    CD[i] = round(2 * pi * K * cos(theta_i) / 128)

with round to nearest, ties away from zero. The first-quadrant values are

.. code-block:: text

    s = clamp(S[i] + rnd(CD[i] * d, 14), -131071, 131071)
    c = clamp(C[i] - rnd(SD[i] * d, 14), -131071, 131071)

and the quadrant gives the result:

=====  ==========  ==========
q      sin         cos
=====  ==========  ==========
0      s           c
1      c           -s
2      -s          -c
3      -c          s
=====  ==========  ==========

The table is the only generated source of the design. Its generator is
committed beside it.

6.3 Envelope
------------

The envelope memory holds 16,384 signed 16-bit samples. Envelope IDs 1 to 63
index a descriptor table, each entry holding a start address, a length from 1
to 16,384 and a stretch *s* from 1 to 16. ID 0 is the flat envelope, which reads
no memory and has the value *E* = 32768 (exactly one).

A pulse instruction with silent clear restarts the envelope in its start cycle
*S*. Output sample *n* of the envelope, counted from 0 at lane 0 of cycle *S*,
is computed with ``idx = n / s`` and ``r = n mod s`` (integer division) as

.. code-block:: text

    a     = E[start + min(idx, length - 1)]
    b     = E[start + min(idx + 1, length - 1)]
    frac  = r * R(s)
    e(n)  = a + rnd((b - a) * frac, 16)

where ``R(s) = round(65536 / s)`` with ties rounded up:

=====  ======  =====  ======  =====  ======  =====  ======
s      R(s)    s      R(s)    s      R(s)    s      R(s)
=====  ======  =====  ======  =====  ======  =====  ======
1      65536   5      13107   9      7282    13     5041
2      32768   6      10923   10     6554    14     4681
3      21845   7      9362    11     5958    15     4369
4      16384   8      8192    12     5461    16     4096
=====  ======  =====  ======  =====  ======  =====  ======

After the last sample the envelope holds ``E[start + length - 1]``. The result
is signed 17-bit.

6.4 Amplitude and mixing
------------------------

In RF mode each sample is scaled and mixed as follows, with *A* the channel's
amplitude and sin and cos from section 6.2:

.. code-block:: text

    m = sat16(rnd(A * e, 15))
    I = sat16(rnd(m * cos, 17))
    Q = sat16(rnd(m * sin, 17))

In DC mode the amplitude is a level target that passes a slew limiter with rate
*r* per sample (the channel's slew register, 0 for no limit). With *y* the
limited level at the end of the previous cycle, lane *k* takes

.. code-block:: text

    y_k = clamp(A, y - (k + 1) * r, y + (k + 1) * r)     (r > 0)
    y_k = A                                               (r = 0)
    I   = sat16(rnd(y_k * e, 15))
    Q   = 0

and *y* becomes ``y_3``. The level *y* is 0 while the channel is off and at the
start of a run, so a DC pulse ramps up from zero. A channel that is off
produces I = Q = 0 at this point in both modes.

6.5 Output conditioning
-----------------------

The conditioning chain holds the quadrature-correction matrix with offsets,
the 16-tap predistortion FIR and the two-pole bias-tee IIR, then the output
saturation and the skew delay. Every coefficient can be written at any time.
The reset values make every stage an identity. In RF mode the IIR states are
held at zero.

A coefficient write accepted in cycle *C* takes effect in cycle
*E* = *C* + L_REG. The samples of start cycle *S* use the new value when
*E* <= *S* + *n*, with *n* listed below, and the old value otherwise. At skew 0
the samples of start cycle *S* reach the DAC ports in cycle *S* + L_OUT, so the
first DAC cycle with the new value is *E* + L_OUT - *n*. A skew of *k_s* samples
moves that change *k_s* samples later. Both values that share a register
change together, and every product of one output sample within a class uses
the same coefficient set. A change between pulses is therefore exact, and a
change during a pulse takes effect at a fixed sample of the pulse.

=========================  =====  ==========================
Coefficients               *n*    First DAC cycle at skew 0
=========================  =====  ==========================
matrix and offsets         10     *C* + 12
FIR taps                   12     *C* + 10
IIR decays and gains       15     *C* + 7
=========================  =====  ==========================

The quadrature-correction stage takes the I and Q samples of section 6.4.
With the signed Q2.14 coefficients ``m11``, ``m12``, ``m21``, ``m22`` and the
signed 16-bit offsets ``oI`` and ``oQ`` it forms

.. code-block:: text

    RF mode:  x1I = rnd(m11 * I + m12 * Q, 14) + oI
              x1Q = rnd(m21 * I + m22 * Q, 14) + oQ
    DC mode:  x1I = I + oI
              x1Q = 0

The results are signed 19-bit. A running channel that is off still outputs the
offsets here.

The FIR filters each lane with its own 16 signed Q2.14 taps ``h[0]`` to
``h[15]`` (``hI`` for I, ``hQ`` for Q). With *n* the sample index of the lane,

.. code-block:: text

    x2[n] = sat20(rnd(h[0] * x1[n] + h[1] * x1[n-1] + ... + h[15] * x1[n-15], 14))

where ``sat20`` clamps to the signed 20-bit range and ``x1[m]`` is zero for
every sample whose exact-zero mask is set, so the filter history clears while
the channel is halted, stopped or idle.

The IIR corrects the bias-tee droop of DC channels. In DC mode it acts on the
I lane and adds the outputs of two first-order sections to ``x2``, giving
``x3`` (section 6.5.1). In RF mode it is bypassed with the same latency. In RF
mode and on the Q lane ``x3 = x2``.

The saturation stage clamps each ``x3`` to 16 bits. Every sample whose value
was outside that range, and whose mask (section 6.6) is clear, increments the
clip counter of its lane (I or Q). The counters are 32 bits wide and saturate.

The skew delay *k_s* (0 to 255 samples) follows the saturation and delays
every sample of the channel, so output sample *n* is the saturated sample
*n* - *k_s*. Samples from before the first START after reset are zero.

6.5.1 IIR arithmetic
--------------------

Each section *k* (1 and 2) realizes ``s[n] = a_k s[n-1] + g_k x[n]`` with a
pole ``a_k = exp(-1/tau_k)`` and a gain ``g_k``. It works in look-ahead form on
the four samples ``x_0`` to ``x_3`` of cycle *t* (``x_i = x2[4t + i]``), so the
recursive loop holds one multiply and one add per cycle. The pole enters as a
decay ``D = 1 - A`` rather than as ``A`` itself, because the decay of a long
time constant is a small number that needs few bits, while ``A`` would need
all of them. Software computes the coefficients for p and m from 0 to 3 as

.. code-block:: text

    D_k[p] = 1 - a_k^(p+1)
    B_k[m] = g_k * a_k^m

and rounds them to the codes below. Each value is its code times the scale.

===========  ==================  ==========  =========================
Value        Code                Scale       Range
===========  ==================  ==========  =========================
``D_k[p]``   unsigned 22-bit d   2^-26       0 to 1/16
``B_k[m]``   signed 30-bit b     2^-32       -1/8 to 1/8
state        signed 56-bit S     2^-32       -2^23 to 2^23
===========  ==================  ==========  =========================

In codes, with ``x_i`` the integer samples, the section computes

.. code-block:: text

    M_k(t)    = 2 * (S_k(t-1) >>> 27) + 1
    V_k,p(t)  = sat56(S_k(t-1) - d_k[p] * M_k(t) + b_k[p] * x_0 + ... + b_k[0] * x_p)
    S_k(t)    = V_k,3(t)
    x3[4t+p]  = x_p + rnd(V_1,p(t) + V_2,p(t), 32)

where ``sat56`` clamps to [-2^55, 2^55 - 1]. ``M_k`` is the state cut to five
fraction bits with a one appended (scale 2^-6), so the decay product is
22 by 30 bits and its LSB is the state LSB. Every product and sum is exact.
The states are zero after reset, while the mask is set and in RF mode.

The supported time constants run from 64 to 2^20 samples (50 ns to 819 us at
1.28 GS/s). At 64 samples ``D_k[3] = 1 - exp(-1/16)`` is 0.0606, just inside
its range. At 2^20 samples ``D_k[0]`` has the code 64, so the time constant is
set to within 0.8 %, and more finely for shorter ones. A section with all
``D_k[p] = 0`` is an integrator, and with ``B_k[m] = 1/alpha - 1`` for every m
it is the exact inverse of a one-pole bias tee ``alpha (1 - z^-1) / (1 - alpha
z^-1)`` with ``alpha = exp(-1/tau)``. That gain has the code 4,096 at
tau = 2^20, so it is set to within 0.012 %.

The reference for the IIR is the same look-ahead recursion in real arithmetic
on the programmed coefficients, with ``A_k[p] = 1 - D_k[p]`` and ``B_k[m]``
taken as exact numbers. Its state follows a first-order recursion at the cycle
rate with the pole ``A_k[3]``. The only inexact step of the hardware is the
multiplicand, which differs from the state by at most 2^-6. The state error
*e* therefore obeys ``e(t) = A_k[3] e(t-1) + D_k[3] delta`` with
``|delta| <= 2^-6`` and starts at zero, so ``|e|`` stays below 2^-6 for every
time constant and pulse length, and it stays zero for an integrator. Each
section output carries ``A_k[p] e + D_k[p] delta``, which is at most 2^-6.
The final rounding adds at most half an LSB. The output therefore differs from
``x_p`` plus both reference section outputs by at most
0.5 + 2 * 2^-6 = 0.53125 LSB, as long as no state reaches its clamp and
``x3`` stays inside 16 bits.

6.6 Exact zero
--------------

A mask travels with the samples through the pipeline. It is set for the
samples of every cycle in which the channel is idle, done, halted, stopped, in
reset, or has stopped issuing (section 4.1), and it forces exact zero on both
lanes after the saturation stage. The filter states of the conditioning chain
are cleared while the mask is set.

7 Readout
=========

7.1 Windows
-----------

An RDO names an input, a result bit and a discrimination set. It opens a window
on its input from ADC cycle *S* + RO_DELAY for *window* cycles, where *S* is the
RDO's start cycle and RO_DELAY is the input's delay register (MIN_RO_DELAY to
65,535). The window holds the 2 *window* samples of ADC cycles *S* + RO_DELAY to
*W* = *S* + RO_DELAY + *window* - 1, numbered *n* = 0, 1, ... in arrival order.
The result is written in cycle *W* + L_RESULT - L_DELIVER and can steer an
instruction that starts in cycle *W* + L_RESULT.

An input is busy from the start cycle of an accepted RDO to the window's last
cycle *W*, and its window counts as scheduled or open for the refusal of a
readout clear (section 4.2) and for the locks of section 9.3 in the same
cycles. The MODE register is locked from cycle *S* - 2 (section 7.5). An RDO is rejected when its input is busy in its start cycle or in
reset in cycle *S* - 2 (``RDO_BUSY``), when a lower channel announces an RDO
for the same input in the same cycle (``RDO_COLLISION``), or when the input is
in host-update mode in cycle *S* - 2 (``RDO_UPDATE_MODE``). A collision is
reported ahead of the other two causes, and a busy input ahead of host-update
mode. A rejected RDO writes its bit invalid in its start cycle, so the bit is
delivered invalid in cycle *S* + L_DELIVER. When RDOs of several channels name
the same result bit in one cycle, the lowest of them owns the bit and every
other one is rejected (``RDO_COLLISION``) without writing the bit. Every
rejection is logged by the measurement unit in cycle *S* with the bit number
as detail.

The discrimination set selects the rotation, threshold, shifts and weight base
of reflectometry and the filter length, dwell and polarity of charge sensing.
The input's mode (reflectometry or charge sensing) is a register of the input.

An RDO takes the values of its set in its start cycle *S*. Unlike most
registers (section 2), a set register takes a write in the cycle *C* + 1 in
which the write reaches it, so an RDO that starts in cycle *S* uses every set
value written in cycle *S* - 2 or earlier. A write accepted from *S* - 1 to
*W* - 1 is refused by the lock (section 9.3) and leaves the old value, and a
later write is used by later RDOs only. The readout NCO advances by the new 2
``rinc`` from cycle *C* + L_REG on, so a frequency written in *S* - 3 is used
from cycle *S* and one written in *S* - 2 from cycle *S* + 1, both before the
window opens.

7.2 Reflectometry
-----------------

Each input has a readout NCO with a 32-bit accumulator ``racc`` and a 32-bit
increment ``rinc`` (the NCO_FREQ register). It advances by 2 ``rinc`` every
cycle. Sample *j* (0 or 1) of cycle *t* has phase ``racc(t) + j * rinc`` and
takes sine and cosine from section 6.2. A START with the input in its readout
clear mask sets ``racc`` to zero in the channels' first start cycle.

The weight and the NCO phase of each sample are known before the sample
arrives, so they are combined into a complex reference first. Each sample *x*
(signed 16-bit) of the window is then weighted and integrated as follows, with
*W_n* the weight of sample *n*, *h* the set's input shift (0 to 16) and
``rnd(x, 0) = x``:

.. code-block:: text

    ci  = rnd(W_n * cos, 16)                      (signed 18-bit)
    cq  = rnd(W_n * -sin, 16)                     (signed 18-bit)
    wi  = rnd(x * ci, h)
    wq  = rnd(x * cq, h)
    SI  = sum of wi over the window               (signed 48-bit)
    SQ  = sum of wq over the window               (signed 48-bit)

*W_n* is entry ``min(base + n, 4095)`` of the input's weight memory, with *base*
the set's weight base, so samples past the table use its last entry. The sums
start at zero at window open. A sum that leaves the signed 48-bit range
saturates and marks the shot invalid.

The discriminator rotates the full sums by the set's coefficients *c* and *s*
(signed 16-bit, Q1.15), shifts the result right by 15 plus the set's output
shift *g* (0 to 31) without rounding and compares it with the signed 32-bit
threshold *T*:

.. code-block:: text

    u       = SI * c - SQ * s                     (exact)
    r       = u >>> (15 + g)
    outcome = 1 if r >= T, otherwise 0

A value *r* outside the signed 32-bit range marks the shot invalid. Because
*T* is an integer, the decision equals the exact comparison
``u / 2^(15 + g) >= T`` of the same sums. Every disagreement with a
double-precision model therefore comes from the sums alone.

7.3 Charge sensing
------------------

Charge sensing uses the raw samples. With *k* the set's filter length (0 to 8)
the moving sum over the last 2^k samples of the window and the filtered value
are

.. code-block:: text

    A_n = x_n + x_(n-1) + ... + x_(n-2^k+1)       (samples of this window only)
    f_n = A_n >>> k

The sum and its history are cleared at window open, and *f_n* is evaluated only
for *n* >= 2^k - 1, once a full average has entered. A sample is past the
threshold when ``f_n > T`` with polarity 0, or ``f_n < T`` with polarity 1 (*T*
is the set's threshold). A blip is seen when at least *dwell* consecutive
evaluated samples are past the threshold (*dwell* from 1 to 65,535, 0 acts as
1), and the outcome is 1 if a blip was seen in the window. A window of fewer
than 2^k samples gives an invalid shot.

7.4 Invalid shots
-----------------

A shot is invalid when, inside its window, a sample is at full scale (-32768 or
32767), the input's out-of-range flag is set in a cycle of the window, a sum
saturates or the discriminator value leaves its range. A readout NCO clear from
a START that takes effect while a window on that input is scheduled or open
marks that shot invalid and is logged (``RO_CLEAR_IN_WINDOW``). A window
whose RDO starts in the first start cycle of that START is not affected,
because it opens on the cleared phase. An invalid shot is delivered with its invalid flag set and its value 0.

7.5 Host-update mode and readout reset
--------------------------------------

The weight memory of an input can be written only while the input is in
host-update mode, which is bit 1 of the input's MODE register. An RDO for an
input in the mode is rejected (section 7.1). The arbitration sees a MODE
write in the cycle *C* + 1 in which it reaches its register, so the input is
in the mode in cycle *S* - 2 when the last MODE write accepted up to cycle
*S* - 4 set bit 1.

Once the arbitration has accepted an RDO, the MODE register of its input is
locked from cycle *S* - 2 to cycle *S*, even when the RDO is cancelled later,
and then for as long as the input is busy. A MODE write refused by the lock
completes with SLVERR, changes neither bit and is logged (``REG_LOCKED``), and
the RDO runs normally. The table below gives the outcome of a MODE write that
sets bit 1, accepted in cycle *C*, against an RDO that the input would
otherwise accept and that starts in cycle *S*.

=========================  ======================================  ========================
Write accepted in *C*      MODE write                              RDO
=========================  ======================================  ========================
*C* <= *S* - 4             takes effect                            rejected
                                                                   (``RDO_UPDATE_MODE``)
*S* - 3 <= *C* <= *W* - 1  refused (``REG_LOCKED``)                accepted, runs normally
*C* >= *W*                 takes effect                            accepted, runs normally
=========================  ======================================  ========================

The readout reset command ends a scheduled or open window with an invalid result and holds
the input in reset for 16 cycles, during which every weight access, in
host-update mode or not, completes with SLVERR (``SOFT_RESET``) and an RDO for
the input is rejected (``RDO_BUSY``).

8 Timing
========

8.1 Constants
-------------

The fixed latencies of the block are listed below.

==============  ======  ====================================================================
Constant        Cycles  From, to
==============  ======  ====================================================================
L_OUT           19      instruction start cycle to its first sample at the DAC ports (skew 0)
L_RESULT        10      last ADC sample of a window to the first start that can use its result
L_DELIVER       2       discriminator write to the result being usable (part of L_RESULT)
L_ANN           3       RDO announcement to its start cycle
L_START         15      START accepted to the first start
L_SYNC          5       rising filter edge to the next start
L_BAR           7       last arrival to the next start
L_SWAP          9       minimum END duration, covers the fetch restart
L_REG           3       register write accepted to its effect
L_RESET         2       ``rst_n`` at the pin to the reset of every unit
L_DRAIN         84      last issue cycle to the final channel state
MIN_RO_DELAY    4       smallest RO_DELAY value
==============  ======  ====================================================================

Feedback from the last ADC sample of a window to the first DAC sample of a
conditional pulse takes L_RESULT + L_OUT = 29 cycles at skew 0. Skew adds its
own delay to every sample of the channel, so the 32-cycle target holds for
skews up to 12 samples.

8.2 Pulse pipeline
------------------

The table below lists the register stages of the pulse path. Stage *n* holds
values for the samples of start cycle *S* in cycle *S* + *n*.

=====  ===========================================================================
Stage  Register contents
=====  ===========================================================================
0      control word of the issue engine (parameters, on, envelope restart, mask)
1      frame update, base phase ``acc + off``, envelope index and memory address
2      four sample phases, envelope memory read
3      sine table read, five-sample envelope window
4      correction products, interpolation products
5      sine and cosine, envelope samples, DC levels
6      amplitude products
7      scaled amplitude *m*, rounded and saturated
8      mixing products
9      rounded and saturated I and Q
10     quadrature-correction products
11     quadrature-correction sums and offsets (x1)
12     FIR products
13     FIR partial sums
14     FIR sums, rounded and saturated (x2)
15     IIR feed-forward products
16     IIR states and section outputs
17     merged sum (x3), saturation, clip count, skew ring write
18     skew ring read, lane rotate, exact-zero mask
19     DAC port registers
=====  ===========================================================================

8.3 Result pipeline
-------------------

The table below lists the stages of the result path. Stage *n* holds values
for the last ADC sample of a window, taken in cycle *W*, in cycle *W* + *n*.
Charge sensing uses the same stage count.

=====  ===========================================================================
Stage  Register contents
=====  ===========================================================================
1      ADC input register, complex reference of the sample
2      weighted products (reflectometry), moving sum (charge sensing)
3      integrator sums, filtered value
4      rotation partial products, threshold compare
5      rotation sum
6      shifted discriminator value and range check, dwell count
7      threshold compare, blip decision
8      result to the measurement unit, outcome register write
9      outcome view, read by the decision for an instruction starting in *W* + 10
10     delivered outcome, usable by an instruction starting in this cycle
=====  ===========================================================================

The announcement of an RDO passes the stages below on its way to the readout.
Stage *n* holds values for an RDO that starts in cycle *S* in cycle *S* + *n*.

=====  ===========================================================================
Stage  Register contents
=====  ===========================================================================
-3     announcement at the channel boundary
-2     arbitration (owner, acceptance, rejection code, tag)
-1     outcome view with the pending flag, window request
0      window start at the readout input, invalid write of a rejected RDO
=====  ===========================================================================

8.4 Channel boundaries
----------------------

Every signal between a channel and a shared unit leaves a flop on its way
out, so that no path runs from one channel through a shared unit into another
channel in one cycle. Most such signals pass only a short decode before the
next flop. Two groups of paths do more, by design:

* the RDO arbitration of the measurement unit, which compares the bit and
  input of each announcement with those of every lower channel and reads the
  busy and update-mode state of the inputs before its stage -2 register;
* the issue engine's inputs for trigger edges, barrier release and barrier
  failure, which feed the error-code priority and the ownership decodes in the
  cycle they arrive.

Splitting either would add a cycle to L_ANN, L_SYNC or L_BAR and so to the
feedback latency or the trigger response. They hold the least setup slack of
any path that crosses a channel boundary.

9 Memories
==========

9.1 Organization
----------------

The arrays that map to macros are listed below. The ``fakeram7_256x256``
macros are single-port and the ``fakeregfile_64x64`` macros are 1R1W. Neither
has a write mask.

=================  ===========================================  ====================
Array              Organization                                 Macros
=================  ===========================================  ====================
Program banks      2 per channel, 256 lines of 4 instructions   16 x 256x256
Envelope memory    one copy per channel, line L in macro L%4    32 x 256x256
Readout weights    4K x 16 per input                            2 x 256x256
Skew rings         64 x 128 per channel                         16 x 64x64
Capture FIFO       64 x 128                                     2 x 64x64
=================  ===========================================  ====================

Instruction *a* of a bank is held in line *a* / 4 at bits 64 (*a* mod 4) + 63
to 64 (*a* mod 4). Envelope sample *x* is held in line *x* / 16 at bits
16 (*x* mod 16) + 15 to 16 (*x* mod 16).

Every channel holds a copy of the envelope memory, of the descriptor table and
of the envelope count inside its own ``kq_channel``, as it holds its program
banks. Eight channels can therefore each start a new envelope in every cycle,
and no envelope read or descriptor lookup leaves the channel. A host access to
the envelope memory or the descriptor table leaves the memory port registers
and reaches all eight copies in the same cycle, so every write, including the
write half of a read-modify-write, lands in all copies together. Host reads
are answered by the copy of channel 0. The copies take the envelope count from
the ENV_COUNT register one cycle after it is written.

9.2 Host access rules
---------------------

The host reaches the memories through the AXI4 slave. Every memory, the
descriptor table included, is organized in lines of 256 bits at 32-byte aligned
addresses. The macros have no write mask, so a host write of less than a line
is a read-modify-write, and beats that fill a whole line are combined into one
write.

The rules below decide whether a host access reaches a memory. Any other
access completes with SLVERR and is logged (``MEM_LOCKED``). Every rule acts
at the macro port, and from the cycle a lock is taken no new host operation
reaches the macro. In the program banks and the weight memories a
read-modify-write already under way completes within the time that L_SWAP,
L_START and MIN_RO_DELAY allow for. The envelope memory and the descriptor
table judge its write half on its own, as described below.

=======================  ======================================================
Memory                   Host access allowed
=======================  ======================================================
shadow program bank      while no swap is armed for the channel
active program bank      while the channel is not busy
envelope memory          while no channel is busy
descriptor table         while no channel is busy
weight memory            while its input is in host-update mode (writes)
=======================  ======================================================

The envelope lock is registered at the top level from the busy states and the
prime pulses of the time base, and the copies judge every line operation
against it in the cycle the operation reaches them. A prime counts as busy,
so the lock is taken at the copies in the cycle the first channel becomes
busy. For a START accepted in cycle *C* that is cycle *C* + L_REG + 1, the
cycle in which the first decode of the run reads the descriptor table. A line
operation that reaches the copies in cycle *H* + L_DRAIN, in which the last
channel leaves busy (section 4.1), completes with SLVERR, and the lock is
released from the next cycle.

The write half of a read-modify-write is judged like any other write. When
the lock is taken between its read and its write half, the write half is
dropped, the line keeps its old contents in every copy, and the burst
completes with SLVERR (``MEM_LOCKED``). A write to the envelope memory or the
descriptor table therefore either lands in every copy before the first decode
of a run, or changes nothing.

The cycles in which a line operation reaches the copies are listed below, for
a write burst that fits in one line and meets no other access in the memory
port. *A* is the AW handshake cycle and *W_i* the W handshake cycle of beat
*i*. Beat 0 is taken into the line in cycle *T_0* = max(*A* + 2, *W_0* + 1),
and every later beat in *T_i* = max(*T_(i-1)* + 1, *W_i* + 1). *T* is the
cycle in which the last beat is taken.

=====================================  ============================
Operation                              Reaches the copies in cycle
=====================================  ============================
write of a whole line                  *T* + 2
read half of a read-modify-write       *T* + 2
write half of a read-modify-write      *T* + 5
=====================================  ============================

The write lands when its write, or its write half, reaches the copies in
cycle *C* + L_REG or earlier. It completes with SLVERR and changes nothing
when it reaches them in a later cycle while the lock is held. For example, a
burst of one beat whose AW and W handshakes fall in one cycle *B* is a
read-modify-write whose write half reaches the copies in *B* + 7, so it lands
for *B* <= *C* - 4 and is refused for *B* >= *C* - 3. A burst over several lines is judged line by line, and a
later line can be delayed by the arbitration of the memory port, so the
lines that reached the copies before the lock keep their new contents while
BRESP is SLVERR.

9.3 Locked settings
-------------------

Settings that shape timing or a window are locked while in use. A write to a
locked setting completes with SLVERR, changes nothing and is logged
(``REG_LOCKED``). A lock is judged in cycle *C* + 1, when the write reaches
its register. The locks are listed below.

=======================================  ==============================================
Setting                                  Locked while
=======================================  ==============================================
skew, RF/DC mode, slew rate              the channel is busy
active bank select                       the channel is busy or a swap is armed
envelope count                           any channel is busy or being primed
trigger filter width                     a channel waits in SYNC on the trigger
RO_DELAY, readout NCO frequency,
discrimination sets                      the input has a window scheduled or open
input MODE (mode and host-update bits)   from cycle *S* - 2 of every RDO the
                                         arbitration accepts on the input, and
                                         while the input has a window scheduled
                                         or open (section 7.5)
=======================================  ==============================================

Coefficients of the matrix, offsets, FIR and IIR are never locked. The sample
at which a write takes effect is given in section 6.5.

9.4 Capture
-----------

The capture engine writes records into a ring buffer in host memory through
the AXI4 master. A record is 32 bytes (two 128-bit beats) and is written at
byte offset WPTR from the ring base, so the ring holds SIZE / 32 records. The
ring base is aligned to the ring size, which is a power of two from 4 KB to
4 GB. The host frees space by advancing RPTR. The ring is full when
``(WPTR + 32 - RPTR) mod SIZE`` is 0, so one record slot always stays empty.

9.4.1 Records
~~~~~~~~~~~~~

Beat 0 of a record (the lower address) holds the header listed below.

=======  ==========  =====================================================================
Bits     Field       Description
=======  ==========  =====================================================================
47:0     time        raw: ADC cycle of the record's first sample; result: cycle *W* of
                     the window's last sample, or the cycle in which a cut or a readout
                     reset ended the window (section 5.4)
49:48    kind        1 raw samples, 2 integrated result
50       input       readout input
55:51    bit         result bit of the window
59:56    tag         tag of the owning RDO
63:60    count       raw: number of valid samples in the payload (2 to 8)
96:64    index       raw: index of the record's first sample in the window
97       value       result: outcome
98       invalid     result: invalid flag
=======  ==========  =====================================================================

Beat 1 holds the payload. A raw record carries up to eight consecutive samples
of one window, the first in bits 15:0, with unused samples zero. An integrated
record carries SI sign-extended to 64 bits in bits 63:0 and SQ in bits
127:64. SI and SQ are the sums of section 7.2 over the samples that the window
took in, saturated as there, so they are zero for a window that ended before
its first sample. A charge-sensing record carries SI and SQ of zero.

With raw capture enabled for an input, every window of that input is cut into
records of eight samples (four ADC cycles), and a final partial record carries
fewer. A window that a cut or a readout reset ends in cycle *E* takes in the
samples of ADC cycles up to *E* (section 5.4), and its last raw record carries
the samples left over. A window ended before its first sample makes no raw
record. Raw capture enabled by a CTRL write accepted in cycle *C* while a
window is open starts with the sample of ADC cycle *C* + 1, with its index.
Raw capture turned off by a CTRL write accepted in cycle *C* takes no sample
after ADC cycle *C*. A record left open then completes in cycle *C* + 2 with
the samples it holds and is admitted or dropped like any other record. CTRL
is locked while a raw record is open (section 9.4.3), so a record cut short
this way holds the two samples of ADC cycle *C*, its first cycle. Turning the
stream on again in the same window starts a new record as above.

With integrated capture enabled, every result that a readout input writes
produces one record in its write cycle. A CTRL write accepted in cycle *C*
sets or clears bit 2 for the results written from cycle *C* + 2. That
includes the invalid result of a window that a cut or a readout reset ended,
even before the window opened. The
invalid write that the measurement unit makes itself, for a rejected RDO or an
RDO cancelled before its start (the rows of section 5.4 with the bit written
in *S*), produces no record, because no input ran that RDO.

Every result bit has a 4-bit tag, 0 after ``rst_n``. Each RDO that owns a bit
(section 7.1) adds one to the bit's tag, modulo 16, in its start cycle and
carries the new value, so the first RDO on a bit after reset has tag 1.
Rejected and cancelled owners count as well, and a collision that leaves an
RDO without the bit does not. Every record of one window carries the tag of
its RDO. START, the readout reset and the capture reset leave the tags alone.
A gap in the tags of the integrated records of one bit therefore marks an RDO
that no input ran, or a dropped record.

9.4.2 Admission and drops
~~~~~~~~~~~~~~~~~~~~~~~~~

A raw record completes one cycle after the ADC cycle of its last sample, and
an integrated record in the result's write cycle. Records that complete in one
cycle are admitted in source order (raw input 0, raw input 1, result input 0,
result input 1), and that is their order in the ring. Admitted records wait
in a staging queue of eight records for the write port of a 64-entry FIFO of
128-bit beats. The queue writes the header of its oldest record in a cycle in
which it holds a record, did not write a header in the cycle before and no
drain is in progress, and the payload in the next cycle. A record admitted in
cycle *t* can be written from cycle *t* + 1. A beat leaves the FIFO in the
cycle before it is first offered on the W channel.

A record that completes in cycle *t* is admitted only if every condition below
holds, counting the records of cycle *t* ahead of it in source order.
Otherwise it is dropped whole, and DROPS and STATUS bit 2 show the drop from
cycle *t* + 2. The first drop after capture was enabled or DROPS was cleared
is logged (``CAPTURE_OVERFLOW``) with time *t* + 1. A DROPS write or a CTRL
write that sets an enable while none was set, accepted in cycle *C*, clears
bit 2 in cycle *C* + 2, unless a record that completes in cycle *C* is
dropped. A record that completes in cycle *C* is already after the write, so
its drop is logged even when an earlier drop was. The readout never waits
for capture.

* The engine accepts records: no drain is in progress, the engine is not
  stopped, and a drain did not end in cycle *t* - 1. A capture reset accepted
  in cycle *C* stops admission from cycle *C* + 3, and an error response
  accepted in cycle *e* from cycle *e* + 1.
* Fewer than 32 records are held in the staging queue and the FIFO together.
  A record is held from its admission until the cycle in which its second beat
  is first offered on the W channel, which frees it for admission in that same
  cycle.
* Fewer than eight records are in the staging queue. A record counts there
  from the cycle after its admission up to the cycle its header is written.
* A free slot stays in the ring after the record, with the ring size of
  cycle *t*, every record admitted before it counted as written and RPTR as
  it stood in cycle *t* - 2, all offsets taken modulo that size. An RPTR
  write accepted in cycle *C* therefore counts from cycle *C* + 4. The clear
  of RPTR by a capture reset whose drain ends in cycle *D* (section 9.4.4)
  already counts in cycle *D* + 2, the first cycle in which records are
  admitted again, so those records see an empty ring.

9.4.3 Bursts, WPTR and status
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The engine writes INCR bursts of 16-byte beats of up to 16 beats that never
cross a 4 KB boundary and keeps up to four bursts in flight. A burst always
holds whole records, in ring order. Every burst uses ID 0, so its responses
come back in order. WPTR advances by the burst's length (16 (AWLEN + 1)
bytes) in the cycle after the B handshake of a response OKAY, unless a drain
is in progress or the engine is stopped. Since a register read returns the
value of cycle *C* + 1, a WPTR read accepted in *C* covers every B handshake
up to cycle *C*. How records are grouped into bursts, and so the steps of
WPTR, depends on the arrival of records and the slave's timing. The host can
rely on WPTR moving only over whole records whose every beat was answered
OKAY, in ring order.

STATUS bit 0 (idle) is set in cycle *t* when all of the following hold. A
STATUS read accepted in *C* returns the state of cycle *C* + 1.

* No drain is in progress, and no capture reset was accepted in cycle *t* - 2.
* No raw record is open. A raw record is open from two cycles after the ADC
  cycle of its first sample up to and including the cycle in which it
  completes.
* Every record admitted before cycle *t* has been written and the B handshake
  of its burst took place before cycle *t*.

BASE and SIZE are locked in every cycle in which STATUS bit 0 is clear, and
CTRL in every such cycle while any CTRL enable is set. A write to them is
judged in cycle *C* + 1. Records admitted before the enables are cleared are
therefore written into the ring they were admitted to.

A SIZE write accepted in cycle *C* counts for admission from cycle *C* + 2.
WPTR is taken modulo the new ring size, and a WPTR read accepted in cycle
*C* + 2 or later returns it so. RPTR keeps the value written and counts
modulo the ring size. The records that the ring holds when SIZE is written
are undefined until the next capture reset.

9.4.4 Drain and errors
~~~~~~~~~~~~~~~~~~~~~~

A write response other than OKAY stops the engine, and ``CAPTURE_WRITE`` is
logged with the cycle of that response's handshake as its time. STATUS bit 1
is set from cycle *e* + 1 of the response, accepted in *e*, that stops the
engine. It stays set until a CMD write with bit 1 clears it, and records are
admitted again from cycle *C* + 3 of that write once the drain has ended. That
write ends the stops of the responses accepted up to cycle *C* + 1. A response
other than OKAY accepted from cycle *C* + 2 on stops the engine again, so no
newer error is cleared by an older command. A capture reset also clears the error stop when
its drain ends in cycle *D*, and records are admitted again from *D* + 2 as
after any capture reset. The capture reset command and the error stop both
drain the engine: no new address is issued, every burst whose address was
accepted is completed with WSTRB zero for the beats not yet sent, and every
outstanding response is accepted before the status reports the engine idle.
The drain is in progress from cycle *C* + 3 of a capture reset accepted in
cycle *C*, or from cycle *e* + 1 of an error response accepted in cycle *e*,
to the cycle in which its last address, beat and response handshakes are
complete. That is the first cycle of the drain when nothing is outstanding,
and a second capture reset accepted two cycles before that cycle extends the
drain by one cycle. A response accepted during the drain never moves WPTR. The
drain ends by discarding every record still staged or in the FIFO, without
counting it as a drop. A capture reset whose drain ends in cycle *D* then
empties the ring. WPTR and RPTR are both zero from cycle *D* + 1, so a read of
either accepted in cycle *D* returns zero, and the next record admitted is
written at offset 0 of the ring. After an error stop WPTR and RPTR keep their
values, and once the stop is cleared the engine writes the next record at
WPTR. While the drain is in progress a write to a capture register other than
CMD completes with SLVERR (``SOFT_RESET``).

9.4.5 Interrupt causes
~~~~~~~~~~~~~~~~~~~~~~

The engine drives causes 3 to 5 of IRQ_STATUS. The cycles in which each cause
is set and cleared are listed below. RPTR and THRESHOLD written in cycle *C*
hold their new value from cycle *C* + 2, and WPTR is taken as it stands in
each cycle.

==========  ==================================================  ==============================
Cause       Set in cycle *t*                                    Cleared
==========  ==================================================  ==============================
threshold   THRESHOLD of cycle *t* - 1 is not zero and the      in every other cycle
            bytes held in cycle *t* - 2, (WPTR - RPTR) mod
            SIZE, are at least THRESHOLD of cycle *t* - 1
overflow    *t* = *d* + 3 for a record that completes in        by a write of IRQ_STATUS
            cycle *d* and is dropped                            with bit 4 set
error       *t* = *e* + 2 for the response whose handshake      by a write of IRQ_STATUS
            in cycle *e* stops the engine                       with bit 5 set
==========  ==================================================  ==============================

An IRQ_STATUS write accepted in cycle *C* clears its causes from cycle *C* + 2,
unless the cause is set again in that cycle. Writing bit 3 has no effect. A
response other than OKAY that comes while the engine is already stopped sets
no cause.

10 Errors
=========

10.1 Responses
--------------

Every abnormal event ends in a defined output and a log entry, as listed
below.

==============================================  ============================================
Event                                           Response
==============================================  ============================================
illegal instruction, short END                  halt at the instruction's start, zero output
fetch past the end of a bank                    halt, zero output
SYNC or BAR timeout, halted barrier member      halt, zero output
result late or invalid at a conditional start   default bit used, violation flag set
stale result, rejected RDO                      result dropped or written invalid
trigger glitch shorter than the filter          ignored and counted
ADC saturation, out-of-range flag, overflow     shot invalid
DAC clipping                                    saturated sample, clip counter
locked access, write to a locked setting        SLVERR
unmapped access                                 DECERR, not logged
START refused                                   no channel starts
capture overflow, capture write error           records dropped, or capture stopped
link frame with a bad CRC or unexpected type    frame dropped, counted or logged
link lock lost                                  time base untouched, lines broken, optional stop
link trigger late, unlocked or queue full       trigger dropped, lines broken
gap in the link trigger numbers                 lines broken
SYNC on a broken line                           halt, zero output
START that meets a time-base load               START refused
==============================================  ============================================

10.2 Codes
----------

The error codes are listed below. Halt codes use the same values.

=======  =====================  ==============================================
Code     Name                   Detail field
=======  =====================  ==============================================
0x01     ILLEGAL_OPCODE         instruction address
0x02     ILLEGAL_FIELD          instruction address
0x03     ZERO_DURATION          instruction address
0x04     ENV_RANGE              instruction address
0x05     SHORT_END              instruction address
0x06     FETCH_PAST_END         1024
0x07     reserved               none
0x08     SYNC_TIMEOUT           instruction address
0x09     BAR_TIMEOUT            instruction address
0x0a     BAR_MEMBER_HALTED      instruction address
0x0b     SYNC_BROKEN            instruction address
0x10     COND_LATE              bit number and instruction address (10.3)
0x11     COND_INVALID           as COND_LATE
0x12     STALE_RESULT           bit number
0x13     RDO_BUSY               bit number
0x14     RDO_COLLISION          bit number
0x15     RDO_UPDATE_MODE        bit number
0x16     RO_CLEAR_IN_WINDOW     input
0x17     RDO_CUT                bit number
0x18     TRIGGER_GLITCH         trigger number
0x20     START_TIME             channel mask
0x21     START_BUSY             channel mask
0x22     START_RO_CLEAR         channel mask
0x23     START_ALIGN            channel mask
0x28     REG_LOCKED             register address
0x29     REG_VALUE              register address
0x2a     MEM_LOCKED             byte address bits 19:4
0x2b     MEM_BURST              byte address bits 19:4
0x2c     SOFT_RESET             byte address bits 19:4
0x30     CAPTURE_OVERFLOW       none
0x31     CAPTURE_WRITE          none
0x38     LINK_CRC               port (0 UP, 1 DOWN)
0x39     LINK_FRAME             3:0 frame type, 8 port
0x3a     LINK_ECHO              7:0 echo sequence number, 8 set for a saturated hold
0x3b     LINK_RX_LOST           none
0x3c     LINK_BEACON            arrival time minus expected time, bits 15:0
0x3d     LINK_TIMEOUT           none
0x3e     LINK_RTT               new RTT
0x3f     LINK_LATE              7:0 trigger sequence number, 11:8 lines
0x40     LINK_UNLOCKED          as LINK_LATE
0x41     LINK_EVENT_FULL        as LINK_LATE
0x42     LINK_TX_FULL           as LINK_LATE, 15 set on a follower (master: 11:8 lines only)
0x43     LINK_GAP               7:0 expected, 15:8 received sequence number
0x44     LINK_STOP              none
=======  =====================  ==============================================

10.3 Log record
---------------

Each record holds the time, source, code and a 16-bit detail. The time is the
time base in the cycle of the event: the halt cycle for a halt, the cycle
*C* + L_REG for a refused START, and the cycle in which a host access was
decided for a host error. For COND_LATE and COND_INVALID the detail holds the
bit number in bits 4:0 and the instruction address in bits 14:5.

The sources are numbered as follows: channels 0 to 7 are sources 0 to 7, the
time base and START logic is 8, the triggers 9, the register port 10, the
memory port 11, readout inputs 0 and 1 are 12 and 13, the measurement unit 14,
capture 15 and the chip link 16.

Events are collected in lanes, and each lane holds one pending record. An
event enters its lane in the cycle after the cycle of the event. Every
source has one lane, except the triggers, which have one lane per trigger, and
the measurement unit, which has one lane per channel for the rejected and
cancelled RDOs of that channel and one lane per input for its stale results,
and the chip link, which has one lane per kind of event. When several lock
events of the link meet in one cycle, one record is made, in the order
LINK_RX_LOST, LINK_RTT, LINK_BEACON, LINK_TIMEOUT.
The lanes are numbered as listed below.

========  ======  ==============================================
Lane      Source  Events
========  ======  ==============================================
0 to 7    0 to 7  channels 0 to 7
8         8       time base and START logic
9 to 12   9       triggers 0 to 3
13        10      register port
14        11      memory port
15, 16    12, 13  readout inputs 0 and 1
17 to 24  14      rejected and cancelled RDOs of channels 0 to 7
25, 26    14      stale results of readout inputs 0 and 1
27        15      capture
28        16      link UP receive (LINK_CRC, LINK_FRAME, LINK_ECHO)
29        16      link DOWN receive (LINK_CRC, LINK_FRAME)
30        16      link lock (LINK_RX_LOST, LINK_RTT, LINK_BEACON, LINK_TIMEOUT)
31        16      link trigger drops (LINK_LATE, LINK_UNLOCKED, LINK_EVENT_FULL)
32        16      link transmit (LINK_TX_FULL)
33        16      link gaps (LINK_GAP)
34        16      link stop (LINK_STOP)
========  ======  ==============================================

A round-robin arbiter moves one pending record per cycle into a 16-entry log
FIFO while the FIFO has room. It takes the lowest occupied lane above the lane it took last, or the
lowest occupied lane when there is none above. A record that entered its lane
in cycle *t* + 1 can be moved from cycle *t* + 2, and a record moved in cycle
*m* is held in the FIFO from cycle *m* + 1. LOG_STATUS, LOG_INFO and the log
cause count it from then on, so the record of an event in cycle *t* is read
from cycle *t* + 3 at the earliest. An event of cycle *t* that finds its lane
still occupied increments the drop counter instead, which shows the drop from
cycle *t* + 3. Every event is therefore either recorded or counted. A lane
that is emptied in a cycle takes a new event in that same cycle. A sticky
flag per source records that the source reported any event.

11 Reset
========

``rst_n`` is synchronous and active low. It resets every control register, the
time base, every channel to IDLE, the frames to zero, the error log and the
registers to their reset values. Memory contents are not reset.

``rst_n`` is registered twice on its way to the units, once at the pin and
once per unit. A unit is held in reset in cycle *t* when ``rst_n`` was low in
cycle *t* - L_RESET, and it works on until then. A reset of one cycle is
enough.

The three AXI ports are closed in cycle *t* when ``rst_n`` is low in any of
the cycles *t* - L_RESET to *t*, which is from the first cycle in which
``rst_n`` is low until the units are out of reset. A closed port holds its
handshake outputs low and ignores its handshake inputs, so no transfer is
made in either direction, whatever the other side drives. The gated signals
are listed below.

================  ==========================================  ==========================================
Port              Outputs held low                            Inputs ignored
================  ==========================================  ==========================================
AXI4-Lite slave   AWREADY, WREADY, BVALID, ARREADY, RVALID    AWVALID, WVALID, BREADY, ARVALID, RREADY
AXI4 slave        AWREADY, WREADY, BVALID, ARREADY, RVALID    AWVALID, WVALID, BREADY, ARVALID, RREADY
AXI4 master       AWVALID, WVALID, BREADY                     AWREADY, WREADY, BVALID
================  ==========================================  ==========================================

BREADY of the capture master is high in every cycle in which its port is open.

The soft resets are commands. Channel stop (section 4.7) holds nothing in reset.
Readout reset and capture reset are described with their units. A transfer that
reaches a target still held in a soft reset completes at once with SLVERR and is
logged (``SOFT_RESET``), so no soft reset ever withholds a ready signal.

12 Chip link
============

Several chips in one cryostat act as one sequencer through the chip link
(``kq_link``): they share one 48-bit time, and a link trigger takes effect on
every chip in the same cycle. Every chip's ``clk`` comes from one reference, so
the chips are frequency-locked with an unknown but fixed phase. The
serializers, deserializers, word alignment and receive elastic buffer are
outside the block.

Each chip has two link ports, UP (towards the time master) and DOWN (away from
it). Chips form a chain: the master's DOWN port drives the first follower's UP
port, that follower's DOWN port the next follower's UP port, and so on. A chip
used alone is a master with nothing connected, and its link-sourced trigger
lines still work through its own event queue.

12.1 Ports and delays
---------------------

Each port has a 16-bit transmit word that the block drives in every cycle, a
16-bit receive word with a valid flag, and the PHY's receive latency in cycles
(the part that can change with every relock of the PHY, and by one cycle with a
slip of the elastic buffer while valid is high).
Words received while valid is low are ignored, and a frame that valid cuts is
discarded.

The delay *D* of a hop is the number of cycles from the cycle in which a start
word is on the sender's transmit port to the cycle in which it is on the
receiver's receive port. The serializers and the cable are taken as equal in
both directions, so the delay of a direction is a fixed part *s* plus the
receive latency *r* of its receiver.

When an elastic buffer slips, the delay and the reported latency change in
the same cycle, and the follower finds the slip by its next BEACON or echo
result, as it finds a relock.

12.2 Frames
-----------

Between frames the transmitter sends the idle word 0x0000. A frame has six
words, sent in consecutive cycles, as listed below.

====  ================================================
Word  Contents
====  ================================================
0     start word, 15:4 mark 0xd5c, 3:0 frame type
1     field, bits 47:32
2     field, bits 31:16
3     field, bits 15:0
4     payload
5     CRC
====  ================================================

The CRC is CRC-16 with polynomial 0x1021 and initial value 0xffff, computed
over words 0 to 4, most significant bit first, with no reflection and no final
inversion. A receiver that is not inside a frame takes a word whose bits 15:4
hold the mark as a start word and the next five words as the rest of the frame,
whatever they hold. Any other word outside a frame is ignored.

The frame types are listed below. Bits not listed are sent as zero and ignored
on receipt.

====  ==========  ====================================================  ============================================
Type  Name        Field                                                 Payload
====  ==========  ====================================================  ============================================
1     BEACON      sender's time base in the cycle its start word is     15:8 next trigger sequence number
                  on the transmit port
2     ECHO_REQ    7:0 echo sequence number                              zero
3     ECHO_RSP    7:0 echo sequence number of the request,              hold
                  15:8 responder's receive latency
4     TRIGGER     target cycle *T*                                      3:0 lines, 15:8 trigger sequence number
====  ==========  ====================================================  ============================================

A frame with a bad CRC is dropped, counted in CRC_ERRORS and logged
(``LINK_CRC``). A frame with a good CRC of a type that the port does not expect
is dropped and logged (``LINK_FRAME``). The UP port of a follower expects
BEACON, ECHO_RSP and TRIGGER, and the DOWN port of every chip expects ECHO_REQ.
The UP port of a master is not used: its received words are ignored and it
sends idle words.

12.3 Roles and states
---------------------

CTRL.follower selects the role, and a chip is a master after reset. The
master's time base runs free, and its state reads LOCKED. A follower is in one
of the states below.

===========  =====  ==========================================================
State        Code   Meaning
===========  =====  ==========================================================
DOWN         0      UP receive valid is low
MEASURING    1      measuring the UP link by echo
ALIGNING     2      delay known, waiting for a BEACON to align the time base
LOCKED       3      time base aligned, every BEACON checked
===========  =====  ==========================================================

The state changes are listed below. Each takes effect in the event cycle of
its cause (section 12.10).

===========  ==========================================================  ===========  ================
From         Event                                                       To           Logged
===========  ==========================================================  ===========  ================
DOWN         UP receive valid rises                                      MEASURING
not DOWN     UP receive valid falls                                      DOWN         ``LINK_RX_LOST``
MEASURING    ECHO_COUNT equal echo results in a row                      ALIGNING
ALIGNING     good BEACON and the time-base load is taken                 LOCKED
ALIGNING     an echo result differs                                      MEASURING    ``LINK_RTT``
LOCKED       an echo result differs                                      MEASURING    ``LINK_RTT``
LOCKED       a BEACON arrives off its expected cycle                     MEASURING    ``LINK_BEACON``
LOCKED       no good BEACON for BEACON_TIMEOUT cycles                    MEASURING    ``LINK_TIMEOUT``
not DOWN     restart command, or CTRL.follower changed to one            MEASURING
DOWN         restart command, or CTRL.follower changed to one            DOWN
any          CTRL.follower changed to zero                               master
===========  ==========================================================  ===========  ================

A CTRL write that leaves CTRL.follower unchanged only sets CTRL.stop. A
master reads LOCKED, so a master that is made a follower leaves LOCKED.

Leaving LOCKED never changes the time base. It marks every link-sourced
trigger line broken (section 12.6), because a trigger can have been missed
while the chip was not locked. When CTRL.stop is set and a follower leaves
LOCKED by one of the logged events, it also stops its channels (section 12.9).

A chip that becomes master drops an ECHO_REQ still waiting on UP, and a follower that
leaves LOCKED drops a BEACON still waiting on DOWN. A frame whose start word
went out before the event cycle of the change is sent whole. Every frame of
the UP port is handled with the role and state of its event cycle.

12.4 Delay measurement
----------------------

A follower measures its UP link by echo. While it is not DOWN, an ECHO_REQ is
ready on UP in every cycle *m* + L_LINK_PUSH + *k* ECHO_INTERVAL (*k* = 0, 1,
...), where *m* is the later of the cycle in which the follower entered
MEASURING and the cycle *C* + L_REG of the last write to ECHO_INTERVAL. Each
request carries the next echo sequence number, counting modulo 256. A request
that is still unsent when the next one is ready is replaced by it. A request
that is still unanswered when the next one is sent is abandoned. The requester
counts the cycles from the cycle in which its request's start word is on the
UP transmit port to the cycle in which the reply's start word is on the UP
receive port, and it counts rather than reads its time base, so that a time
base loaded during an echo cannot corrupt the count.

The DOWN port of every chip answers each ECHO_REQ with an ECHO_RSP that carries
the request's sequence number, the port's own receive latency and the hold.
The hold is the number of cycles from the arrival of the request's start word
to the departure of the reply's start word, saturating at 0xffff. The reply is
ready L_LINK_ECHO cycles after the request's start word arrived, and a reply
that is still unsent when the next one is ready is replaced by it. The latency
and the hold are taken in the cycle the reply's start word is sent.

A reply to the outstanding request gives RTT = count - hold. With *r_up* the
follower's UP receive latency in the cycle the reply arrives and *r_down* the
latency in the reply, the echo result is the triple (RTT, *r_up*, *r_down*)
and the delay is

   *D* = floor((RTT - *r_up* - *r_down*) / 2) + *r_up* + TRIM

modulo 2^16, with TRIM signed. STATUS.odd is set when RTT - *r_up* - *r_down*
is odd. A relock that moves one elastic buffer changes *D* by exactly that
move, and TRIM holds only a fixed asymmetry of the two directions. A reply
with no request outstanding, with another sequence number, with a saturated
hold or echo count, or with RTT below *r_up* + *r_down* is dropped and logged
(``LINK_ECHO``).

The requester takes a request as sent in the cycle in which it hands it to the
port, L_LINK_PORT_TX cycles before its ready cycle. A reply that arrives
after the next request was handed over is therefore dropped, even while that
request still waits in the port. TRIM is added when the delay is taken, so a
TRIM write counts from the next delay taken.

In MEASURING the follower counts equal results in a row. An abandoned request
sets the count to zero, and a result that differs from the previous one sets
it to one. When the count reaches ECHO_COUNT (0 acts as 1), *D* is taken into
the DELAY register and the follower goes to ALIGNING. In ALIGNING and LOCKED
every accepted result is compared with the one that *D* was taken from, and a
difference returns the follower to MEASURING with the count at one.

The count is compared with ECHO_COUNT only when a result is accepted, so a
follower that returns to MEASURING with the count at one takes *D* on a later
result even when ECHO_COUNT is 1. STATUS.odd, DELAY and RX_LATENCY all
describe the result that *D* was taken from. A reply is matched with the
outstanding request in its event cycle. The first request after ``rst_n``
carries echo sequence number 0, and the numbers run on through restarts and
role changes. The latency in a reply is the DOWN receive latency presented in
the cycle before its start word is sent.

12.5 Alignment and lock
-----------------------

A master and a LOCKED follower send a BEACON on DOWN, ready in every cycle
*b* + L_LINK_PUSH + *k* BEACON_INTERVAL. For both, *b* is the later of the
cycle *C* + L_REG of the last write to BEACON_INTERVAL and the last cycle in
which the chip entered LOCKED as a follower. A value of zero sends no BEACON.
The field of a BEACON is the sender's time base in the cycle in which
its start word is on the transmit port. An unlocked follower sends no BEACON,
so the chips further down lose lock in turn.

In ALIGNING, a good BEACON whose start word arrives in cycle *a* with field
*t* requests a time-base load in cycle *L* = *a* + L_LINK_LOAD, so that the
time base would have read *t* + *D* in cycle *a*. It reads *t* + *D* +
L_LINK_LOAD + 1 in cycle *L* + 1. The request is made only while the link's
event queue is empty. The time base judges the load in cycle *L* from its own
state and takes it only when the chip is idle in that cycle: no channel busy,
no prime in flight, no accepted START waiting for its start cycle and no
readout window open. A START whose write is accepted in cycle *C* = *L* - 2 or
*L* - 1 was timed against the old time base and is refused when the load is
taken (code ``START_ALIGN``, logged in *C* + L_REG like every refusal), and
that code is logged even when another refusal applies as well. A
START accepted in *C* = *L* - 3 or earlier makes the chip busy, so the load is
refused, and a START accepted in *C* >= *L* is judged against the new time
base. When the load is taken, the follower is LOCKED from cycle *L* + 1 and
takes its expected trigger sequence number from the BEACON's payload. When it
is refused, the follower stays in ALIGNING and uses the next good BEACON, so a
running schedule never sees its time base jump. The event queue must be empty
in the event cycle of the BEACON, and a request is dropped when the follower
leaves ALIGNING before cycle *L*.

A good BEACON that arrives while a requested load is still unanswered is
ignored. A follower that leaves ALIGNING in cycle *L* - 2 or earlier withdraws
its request. A load that is taken after the follower has left ALIGNING does not
lock it, and the time base then holds the loaded value, which is the value it
would have held when locked.

In LOCKED, the start word of every good BEACON must arrive in the cycle in
which the time base reads *t* + *D*. Otherwise the lock is lost (code
``LINK_BEACON``, detail the low 16 bits of the time at arrival minus *t* -
*D*). The lock is also lost (code ``LINK_TIMEOUT``) in the cycle in which
BEACON_TIMEOUT cycles have passed since the event cycle of the last good
BEACON, or since the cycle the follower entered LOCKED, without a good BEACON.

12.6 Triggers
-------------

Each of the four trigger lines has a source, its pin or the link, set in the
trigger SOURCE register. The channels see the edges of a link-sourced line
only from the link. The pin's filter of such a line still runs, and its
glitches are counted and logged as before.

On the master, a rising filter edge of a link-sourced line in cycle *E*
(section 4.4), or a TRIGGER command that takes effect in cycle *E* = *C* +
L_REG, is a link edge in cycle *E*. The link edges of one cycle form one
trigger with the OR of their lines and the target *T* = *E* + L_LINK, with
L_LINK the TRIG_LATENCY register. In cycle *E* + L_LINK_EDGE the trigger is
accepted if the master's DOWN trigger queue (two frames) and its event queue
both have room. It then takes the next trigger sequence number (modulo 256,
the first after reset is 0), is put in the event queue and is sent as a
TRIGGER frame that is ready on DOWN in cycle *E* + L_LINK_TX. Otherwise it is
dropped before it is numbered, so that no chip fires it, and logged
(``LINK_TX_FULL``). A follower ignores the TRIGGER command and the pin edges of
its link-sourced lines. A follower that becomes master numbers on from the trigger sequence
number it expected, so the chips below it see no gap.

A follower handles a good TRIGGER frame whose start word arrives in cycle *a*
in cycle *a* + L_LINK_CHECK as follows.

* A follower that is not LOCKED drops the frame, logs it (``LINK_UNLOCKED``)
  and marks its link-sourced lines broken. The frame is not sent on.
* A LOCKED follower compares the frame's sequence number with the expected
  one. A difference means that a frame was lost upstream or on this chip's
  receiver, so it is logged (``LINK_GAP``) and the lines are marked broken.
  The expected number becomes the received number plus one.
* A LOCKED follower sends the frame on DOWN unchanged, ready in cycle *a* +
  L_LINK_FWD. When the DOWN trigger queue is full, the frame is not sent on
  and is logged (``LINK_TX_FULL``). The lines are not marked, because the
  chips further down see the gap.
* A LOCKED follower then puts the trigger into its event queue. When *T* -
  *t_a*, with *t_a* the time base in cycle *a* and the difference taken as a
  signed 48-bit number, is below L_LINK_DELIVER, the trigger is dropped as
  late (``LINK_LATE``). When the event queue is full it is dropped
  (``LINK_EVENT_FULL``). A dropped trigger marks the lines broken.

The time *t_a* is taken as the time base in cycle *a* + L_LINK_CHECK - 1
minus (L_LINK_CHECK - 1). Without a load in between this is the time base in cycle
*a*, and for a TRIGGER that arrived before the alignment load it is the time
that the loaded time base gives for cycle *a*.

A DOWN trigger queue has room when the port does not report it full and fewer
than two TRIGGER frames are counted in it. A frame is counted from the cycle in
which it is accepted or forwarded until its last word has left the port, so a
frame accepted in the cycle after another is judged correctly although the
port has not yet seen the first. While a frame is on the line, a trigger can
therefore be refused although the port has already freed the frame's slot.

A good BEACON that arrives while the follower is LOCKED also carries the
sender's next trigger sequence number. When it differs from the expected one,
the gap is logged (``LINK_GAP``), the lines are marked broken and the expected
number is taken from the BEACON. A BEACON off its expected cycle is not
checked for a gap, because the lock is lost. So a lost TRIGGER is found even when no later
TRIGGER follows it.

The event queue holds four entries, each with a target *T* and a line mask.
Every entry fires in the cycle in which the time base equals its *T*, as a
rising filter edge in cycle *T* of each of its lines that is link-sourced, so
that a SYNC waiting on the line resumes in cycle *T* + L_SYNC on every chip.
Entries fire independently of each other and of the order in which they were
put in, each exactly once, and two entries with the same *T* fire together.
Because the time base is loaded only while the queue is empty, no entry can be
passed over.

Marking the lines broken in event cycle *B* sets the BROKEN bit of every line
that is link-sourced in that cycle. A SYNC on a broken line halts its channel
(code ``SYNC_BROKEN``) in cycle max(*S*, *B* + L_LINK_BREAK), with *S* the
SYNC's start cycle, unless it took an edge before that cycle. A SYNC that
starts later on a line that is still marked halts in its start cycle *S*. A
mark stays until the host writes one to its bit. A clear and a new mark in the
same cycle leave the bit set. The mark reaches the trigger unit in *B* + 1 and
the channels see the BROKEN bit from *B* + 2, which sets L_LINK_BREAK to 3.
When the halt falls in the cycle of the SYNC's timeout, the code is
``SYNC_BROKEN``. A BROKEN bit halts a SYNC on its line whatever the line's
source, so the host clears it when it returns a line to its pin. So a chip that lost a trigger never resumes on a
later one, which would leave it one trigger period behind the other chips.

An event queue entry is free from the cycle in which it fires, on the master
and on a follower, so a trigger judged in that cycle is accepted when the
other entries leave room.

12.7 Transmit order
-------------------

Each port sends whole frames only. A frame can start in the cycle after the
last word of the previous frame. A frame is ready from its ready cycle, given
in the sections above, and in a cycle in which no frame is being sent the
port starts the first of the following that applies.

1. When the last frame sent was a TRIGGER, a ready ECHO_RSP, ECHO_REQ or BEACON,
   in this order.
2. The oldest ready TRIGGER.
3. A ready ECHO_RSP, ECHO_REQ or BEACON, in this order.
4. Otherwise the idle word.

No frame counts as sent after ``rst_n``. ECHO_RSP, ECHO_REQ and BEACON have
one waiting place each, so a frame of one of them that is still unsent when
the next one is ready is replaced by it. A stream of triggers can therefore
delay the other frames by one frame slot and never starve them.

A BEACON's payload is the sequence number of the last TRIGGER sent on the port
plus one. On a follower, the value from its expected number is used until it
sends its first TRIGGER after entering LOCKED. A follower made master likewise
announces the number it expected until it sends its first TRIGGER. A
TRIGGER whose start word is sent in the cycle after the expected number is
taken counts as sent after it.
So a BEACON never announces a number whose TRIGGER has not yet left the port.

With BEACON_INTERVAL and ECHO_INTERVAL at least 256 cycles, at most one
BEACON and one ECHO_RSP can pass a TRIGGER on a DOWN port, and at most one
TRIGGER is ahead of it in its queue. A TRIGGER that is ready in cycle *r*
therefore starts by cycle *r* + L_LINK_WAIT, with L_LINK_WAIT = 4 x 6 - 1 =
23: the rest of a frame already on the line, an ECHO_RSP or BEACON, the
TRIGGER ahead and one more ECHO_RSP or BEACON.

12.8 Least L_LINK
-----------------

For a chain of a master and *n* followers with hop delays *D_1* to *D_n*
(*D_1* from the master), a trigger accepted by the master reaches every
follower in time when

   L_LINK >= L_LINK_TX + *n* L_LINK_WAIT + (*n* - 1) L_LINK_FWD + *D_1* + ... +
   *D_n* + L_LINK_DELIVER

It counts the master's transmit pipeline, the wait at each sending port (the
full master queue, the reserved slots and one frame in flight), the forward
path of each follower between two hops, every hop delay and the delivery
margin of the last follower. A TRIG_LATENCY write below L_LINK_MIN completes
with SLVERR and is logged (``REG_VALUE``). For three chips with two hops of 20
cycles, the least L_LINK is 5 + 46 + 12 + 40 + 12 = 115 cycles.

12.9 Stop on lock loss
----------------------

When CTRL.stop is set and a follower leaves LOCKED by a logged event in cycle
*X*, it logs ``LINK_STOP`` in cycle *X*, and every channel that is busy in
cycle *X* + L_LINK_STOP is stopped in that cycle as by its stop command
(section 4.7). A channel that is PRIMED or RUNNING drains and ends STOPPED,
with exact zero at the DAC from the samples of that cycle.

12.10 Constants and event cycles
--------------------------------

The fixed latencies of the link are listed below. *a* is the cycle in which a
frame's start word is on a receive port.

==============  ======  ===================================================================
Constant        Cycles  From, to
==============  ======  ===================================================================
L_LINK_CHECK    8       *a* to the event cycle of the frame
L_LINK_TX       5       master link edge *E* to the ready cycle of its TRIGGER
L_LINK_FWD      12      *a* of a TRIGGER to the ready cycle of the forwarded frame
L_LINK_ECHO     10      *a* of an ECHO_REQ to the ready cycle of its ECHO_RSP
L_LINK_DELIVER  12      least *T* - *t_a* of a TRIGGER that is delivered
L_LINK_LOAD     10      *a* of the aligning BEACON to the load cycle *L*
L_LINK_VALID    2       change of a receive valid to its event cycle
L_LINK_PUSH     2       BEACON or ECHO_REQ interval point to its ready cycle
L_LINK_PORT_TX  2       frame handed to a transmit port to its ready cycle
L_LINK_EDGE     2       master link edge *E* to its accept or drop
L_LINK_STOP     3       lock-loss event to the stop of the channels
L_LINK_BREAK    3       broken mark to the first SYNC halt it causes
L_LINK_WAIT     23      ready cycle of a TRIGGER to its latest start
L_LINK_MIN      16      least TRIG_LATENCY value
==============  ======  ===================================================================

The event cycle of each link event, which is also the time of its log record,
is listed below.

===========================================================  ===================================
Event                                                        Event cycle
===========================================================  ===================================
frame received (CRC, type, echo, BEACON, TRIGGER, gap)       *a* + L_LINK_CHECK
receive valid rises or falls, first cycle *v* at the port     *v* + L_LINK_VALID
beacon timeout                                               as in section 12.5
master link edge in cycle *E*, accepted or dropped           *E* + L_LINK_EDGE
restart command or CTRL write in cycle *C*                   *C* + L_REG
===========================================================  ===================================

A state change acts on the events of its event cycle, and the state field of
STATUS shows it from the next cycle. The sequence number and the queued-event
count of STATUS also show an event from the cycle after its event cycle, and
an entry leaves the count in the cycle in which it fires. A follower whose
load is taken in cycle *L* handles the frames of event cycle *L* + 1 as
LOCKED.

12.11 Restart and reset
-----------------------

The restart command takes effect in cycle *C* + L_REG. A follower returns to
MEASURING (or DOWN while its UP receive valid is low) with its echo count at
zero and its lines marked broken if it was LOCKED. The DELAY register keeps its
value until a new delay is taken, nothing is logged, no channel is stopped, and
the time base is not touched until the next alignment. Entries in the event
queue and frames in the transmit queues stay. On a master the command has no
effect.

``rst_n`` resets the link with the rest of the block: the chip becomes a master
with empty queues, BEACON_INTERVAL is zero and the time base is zero. In a
running chain, a reset follower stops answering the chain until its host sets
it to follower again. Its DOWN neighbour receives no BEACON and leaves LOCKED
with ``LINK_TIMEOUT``, which marks its lines broken and, with CTRL.stop set,
stops its channels. The chips further down follow in the same way. A SYNC
waiting on a link-sourced line on those chips therefore halts rather than
resuming on a trigger sent after the chain is aligned again. Once the reset
chip is a LOCKED follower again and sends BEACONs, the chips below it measure,
align when idle and lock again. Their time bases were never stepped, so the
alignment loads the value they already hold.

The host of the reset chip must write CTRL.follower before BEACON_INTERVAL.
As a master, the chip would send BEACONs with its own time base, and an
aligning chip below it would load that time.

A chip that becomes a follower leaves LOCKED, because a master reads LOCKED,
so its link-sourced lines come up marked broken. The host clears BROKEN once
the chain is locked and before it starts programs that wait on those lines.
