==========================
Kembs-QCU Test Plan
==========================

1 Design
========

Kembs-QCU is checked at four levels. Unit testbenches drive the hardest units
against their own reference code. The top-level testbench runs ``kq_top``
cycle by cycle against the C++ transaction-level model. Bound checkers in
``dv/sva`` hold the concurrent assertions of every unit and stop any
simulation in which one fails. SymbiYosys proofs in ``dv/formal`` cover what
simulation misses most easily: ordering, exclusive ownership, nothing lost
and progress within a bound.

Every test is a line of ``dv/tests/tests.list`` and runs with ``make test``.
``make formal`` runs every proof file, and only an explicit pass counts, so an
undecided or cut proof fails. ``make coverage`` runs the test list on coverage
builds and checks the line and branch figures of the shipped RTL and every
cover point of section 4.

2 Tests
=======

The tests and what each one checks are listed below. A top-level test
(``top_*``) compares every DAC sample, every host response, ``irq_o`` and the
log records with the model, and fails on any assertion of the bound checkers.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Checks
   * - ``common_fifo``, ``common_ram_sp``, ``common_ram_1r1w``, ``common_sync2``
     - Random push and pop, random access and the synchronizer latency of the
       shared blocks.
   * - ``fetch_decode``
     - Program banks, host access rules, fetch and decode of every field.
   * - ``nco_exact``, ``nco_spur``
     - NCO phasors against an exact model, and the spur level over a set of
       frequencies.
   * - ``periph_timebase``, ``periph_trigger``, ``periph_errlog``
     - START timing and refusals, link time-base loads with STARTs in the
       cycles around them and the link stop, the glitch filters and their
       counters, link-sourced lines, broken marks and the SOURCE lock, the log
       slots of all 35 lanes, drops, drain order and registers.
   * - ``link_unit``
     - Three link units in a chain through delay lines, with a fixed delay
       drawn per seed, an odd round trip and TRIM on the second hop, and a
       time-base model per chip. The BEACON and ECHO_REQ cadence with the
       BEACON stamp and echo numbers, lock order from reset, a refused load, equal
       time bases after every lock, DELAY, RTT, RX_LATENCY and STATUS.odd
       against the delay formula, master triggers from the command and from
       pin edges in consecutive cycles firing in one cycle on every chip, a
       gap after a corrupted frame, unlocked drops, late drops on both sides
       of the limit, frames of a type a port does not expect, dropped echo
       replies, a DOWN CRC error, relock after a
       change of receive latency, a BEACON off its cycle, the beacon timeout
       with the stop, restart, register refusals and the log records with
       their lanes, codes, details and event cycles. A TRIM write in LOCKED
       must leave DELAY unchanged, and a third master trigger is swept across
       the last word of the first TRIGGER frame to check the room of the DOWN
       queue in each cycle. A gap found by a BEACON, an echo result change in
       LOCKED with DELAY kept, a restart without UP valid and a lock with
       ECHO_COUNT at 15 follow. A follower then leaves LOCKED by restart, a
       fall of UP valid and a BEACON timeout, and the master is made a
       follower, each in the first and in the second cycle after a BEACON
       interval point. A measuring follower is made master in the same two
       cycles after an ECHO_REQ interval point. The BEACON or ECHO_REQ of
       that point must not be sent, and a port with no other frame must send
       idle words. A TRIGGER, a BEACON with a gap and an ECHO_RSP are then
       placed in the event cycle of each way of leaving LOCKED and of a role
       change, and one cycle before and after: in that cycle the frame meets
       the state after the change. A written ECHO_RSP meets a restart in the
       same three cycles with ECHO_COUNT 1 and 2, where in the event cycle
       it is the first result after the cleared count. An unmapped register
       offset closes the run.
   * - ``cond_cond``, ``cond_ch_regs``, ``cond_channel``
     - Conditioning chain with skew, exact zero and clip counts, the channel
       registers, program-to-DAC timing of one channel, and its link stop and
       SYNC_BROKEN halts.
   * - ``condchain_exact``, ``condchain_scipy``
     - FIR and IIR output against an exact model and against SciPy.
   * - ``env_engine``
     - Envelope engines and memory against a reference.
   * - ``host_regs``, ``host_mem_port``
     - Register port and crossbar, and random AXI4 bursts on the memory port.
   * - ``issue_engine``
     - Start timing, waits, barriers and halts of the issue engine, SYNC_BROKEN
       halts at and one cycle around max(*S*, *B* + L_LINK_BREAK), and the
       link stop of busy and idle channels.
   * - ``readout_exact``, ``readout_agreement``
     - Demodulator and discriminator against an exact model and against
       NumPy.
   * - ``readout_agreement_threshold``
     - Decisions against NumPy on both inputs at 0.0517 cycles per sample
       under half-sine weights of 24 samples, with 2,000 shots in each of
       four sets (input shift 11 or 12, output shift 12 to 14) whose rotation
       puts one state on the threshold. With the discriminator value
       rounded, 0.3 to 2.7 % of the shots of a set disagree.
   * - ``readout_end``
     - A window ended by a readout reset or a cut in every cycle from *S* + 1
       to *W* + 2: samples taken in up to the end cycle, one invalid result
       eight cycles later, zero sums before the window opens, one ``RDO_CUT``.
   * - ``meas_unit``, ``stats_model``
     - RDO arbitration, the outcome register and the readout statistics.
   * - ``meas_update_lock``
     - A MODE write entering host-update mode in every cycle from *S* - 6 to
       *W* + 2 of one RDO, against the measurement unit and a readout input.
   * - ``capture_exact``, ``capture_drain``
     - Capture records against a ring model, and the drain after a reset. A
       bound checker compares every admission, WPTR step and idle status with
       the rules of the specification, here and in the top-level tests.
   * - ``top_instr_pulse``, ``top_stap``, ``top_stp_wrap``, ``top_freq_change``
     - Every pulse instruction, amplitude and phase together, phase wraps and
       a frequency change mid-pulse on a wrapping frame.
   * - ``top_env_stretch``, ``top_dc_slew``, ``top_skew``, ``top_clip``,
       ``top_tone``
     - Envelope stretch, DC slew, output skew, clipping and a long tone.
   * - ``top_start_abs``, ``top_start_clear``, ``top_trig_glitch``,
       ``top_sync_timeout``, ``top_bar_masks``, ``top_bar_timeout``
     - START, frame clear, trigger filters, SYNC and BAR with their timeouts.
   * - ``top_halt_opcode``, ``top_halt_field``, ``top_halt_duration``,
       ``top_halt_env``, ``top_halt_fetch``
     - Every halt of an illegal instruction and of a fetch past the end.
   * - ``top_cond_skip``, ``top_bank_swap``, ``top_stop``, ``top_locks``
     - Late conditionals, bank swaps with racing arms, channel stop and every
       locked setting.
   * - ``top_reset``, ``top_reset_ports``, ``top_reset_traffic``,
       ``top_regs``, ``top_mem_port``, ``top_ro_meas_regs``
     - Reset in mid-traffic with the kept banks running again, a reset of one
       cycle while a channel drains, the ports in resets of one and three
       cycles, a reset with every port busy followed at once by accesses,
       the register map, the memory port and the readout and measurement
       reset values. Every top-level test checks each AXI ready and valid in
       every cycle from the first in which ``rst_n`` is low until the units
       are out of reset, and the capture master's BREADY in every other
       cycle.
   * - ``top_reset_window``, ``top_reset_widths``
     - A reset of one cycle swept over an open readout window on each input,
       followed by a new RDO and a conditional pulse on the same bit. Resets
       of one to three cycles with a window open, link frames, capture
       bursts, host bursts and register accesses in flight, and an access on
       every port in the first cycle in which the units are out of reset.
   * - ``top_reset_handshakes``
     - Resets of one to three cycles with capture bursts in flight, their
       write responses held back, and host accesses outstanding. While
       ``rst_n`` is low every VALID and READY input is high, with a write of
       all ones to SCRATCH and to memory word 0, and AWREADY, WREADY and a
       BVALID for a dropped capture burst. No handshake may complete, memory
       word 0 keeps its value, the first accesses on the register and memory
       ports after the reset complete, and the first capture burst after it
       starts at the ring base with no drop.
   * - ``top_reset_release``, ``top_reset_inflight``, ``top_reset_first``,
       ``top_reset_first_random``
     - Accesses on both slave ports presented in the first open cycle after
       resets of one to three cycles and in each of the two closed cycles
       before it, where an early access must be taken in the cycle of its
       twin, followed by a time base read and an absolute START. The fall of
       ``rst_n`` swept over a DC staircase of one-cycle steps and a TRIGGER
       frame on DOWN, with an RF pulse playing, a readout window open and
       ``irq_o`` high, so that every output is compared in the L_RESET
       cycles before the units are reset and after the release. A power-up
       reset of one cycle followed by register, memory, pulse and readout
       traffic, and by the random test.
   * - ``top_ro_reflect``, ``top_ro_charge``, ``top_ro_saturate``,
       ``top_ro_clear``, ``top_ro_locks``
     - Reflectometry and charge-sensing shots, full scale in and around a
       window, readout NCO clears, readout locks and the readout reset.
   * - ``top_ro_threshold``
     - 1,024 reflectometry shots on both inputs, half of them of a state
       that lies at the threshold, each checked against the model in its
       integrated capture record.
   * - ``top_lock_edges``
     - Skew, slew rate, mode and bank select and the envelope count written
       in the last busy cycle of a drain (refused) and in the cycle the
       channel is done (taken), judged in *C* + 1.
   * - ``top_ro_lock_edges``
     - Every readout setting written in the cycles around its lock, judged in
       *C* + 1: the cycle before a window is scheduled (before *S* - 2 for
       MODE) and the cycle after it closes are taken, its first and last
       cycle refused, with the REG_LOCKED record and its time.
   * - ``top_env_start_race``
     - A partial descriptor write and a partial envelope write swept cycle by
       cycle across a START. BRESP, the pulse samples and the MEM_LOCKED
       record follow the cycle at which the write half reaches the copies.
   * - ``top_ro_deadline``, ``top_ro_arbiter``, ``top_ro_stale``,
       ``top_ro_feedback``, ``top_latency``
     - Results at and after the deadline, RDO collisions, stale results,
       feedback rules and the measured latencies.
   * - ``top_cap_rejected``, ``top_cap_cancel``, ``top_cap_cut_reset``
     - Capture records of rejected RDOs, of cancelled RDOs without a window
       and of RDOs hit by both a stop and a readout reset. The two commands
       come five cycles apart, the closest that two register writes can be
       accepted.
   * - ``top_cap_cut_sums``
     - SI and SQ in the integrated records of reflectometry windows on both
       inputs that a stop, a readout reset, or both in one cycle end while
       open, and of windows that run to their end past a halt that follows
       the RDO pulse. A halt falls on an instruction boundary, so it cannot
       cut a window while its RDO pulse plays.
   * - ``top_cap_charge``, ``top_cap_tags``
     - Integrated records of charge-sensing shots of every filter class, and
       the tags of 68 RDOs on both inputs with collisions and busy rejections.
   * - ``top_cap_reset_rptr``
     - Capture resets that empty the ring, with RPTR away from zero and with
       records the host has not freed.
   * - ``top_ro_update_edge``, ``top_ro_setting_edge``
     - Host-update mode entered in each cycle from eight cycles before an
       RDO's start to two after it and around the end of its window, and
       RO_DELAY written at the edges of the window's lock.
   * - ``top_ro_set_edge``
     - The readout NCO frequency, a rotation, threshold, output shift, weight
       base and charge set written three, two and one cycle before an RDO's
       start. The first two are used by the RDO, the third is refused and
       the RDO runs on the old value.
   * - ``top_cap_stream``
     - A raw stream turned off around the first sample of a window (no record,
       a record of two samples, then the lock), turned on at the first sample
       and in the last cycles of a window, and turned off between two records
       of a window while a full ring drops every record, the short record
       counted as a drop.
   * - ``top_cap_window_edges``
     - Raw and integrated records of windows that a stop or a readout reset
       ends in the cycles around their first and their last cycle, and of an
       RDO that starts right after a window closes and is ended by a readout
       reset before it opens, while the result of that window is still in
       the result pipeline.
   * - ``top_log_pop_push``
     - Eight channels keep the log FIFO full with ``COND_LATE`` records while
       LOG_INFO is read at spacings of 0 to 7 cycles. Every pop moves a
       waiting record in its own cycle, and the records and drops follow the
       model.
   * - ``top_cap_drain_payload``, ``top_cap_rptr_ahead``
     - A capture reset swept around a record whose payload is staged in the
       first drain cycle, with the record of *D* + 2 at offset 0. RPTR
       written ahead of WPTR on an empty ring, and swept around an
       admission, with the records admitted and dropped as counted from RPTR.
   * - ``top_cap_rptr_near``
     - RPTR written among the records admitted in the two cycles before it
       counts (at the allocation of *t* - 2, *t* - 1 and *t*, and one slot
       beyond), raw records one and two cycles apart, with drops, the log,
       WPTR and every record compared.
   * - ``top_cap_size_held``, ``top_cap_size_admit``
     - SIZE written from 64 KB to 4 KB with 113 to 126 unread records and the
       engine idle, then a capture reset and a capture in the new ring.
       SIZE written while capture is enabled and idle, with records that
       complete from *C* + 1 to *C* + 5 against a ring that the new size
       makes nearly full.
   * - ``top_cap_lock_idle``
     - CTRL clearing the enables in the cycle before, of and after the
       admission of an integrated record, with its burst held on AWREADY or
       on its response. BASE and SIZE writes are refused until the record is
       written, and the next capture lands at the new base.
   * - ``top_log_drops_cycle``
     - LOG_DROPS read with its sample cycle swept from *t* to *t* + 4, where
       a ``COND_LATE`` in cycle *t* finds its lane held by a full log FIFO.
       Reads that sample up to *t* + 2 return the count without the drop,
       and reads from *t* + 3 include it.
   * - ``top_log_cycles``
     - The error log registers and ``irq_o`` on both sides of every edge,
       against fixed cycles as well as the model. For an event in *t* the
       sticky flag shows from *t* + 2 and LOG_STATUS, LOG_TIME_LO and LOG_INFO
       from *t* + 3, three lanes filled in one cycle leave in round-robin
       order one per cycle, and ``irq_o`` rises in *t* + 4. A LOG_INFO pop
       accepted in *C* drops ``irq_o`` in *C* + 3, and an IRQ_ENABLE write
       acts from *C* + 3. The halted and done causes show in *H* + L_DRAIN + 1
       and ``irq_o`` a cycle later, an IRQ_STATUS clear takes ``irq_o`` down
       in *C* + 3 and loses to a cause set in *C* + 2. LOG_DROPS and
       LOG_STICKY clears accepted in *C* keep a drop counted or a flag set in
       *C* + 1 and clear one a cycle earlier. Register responses come 3
       cycles after the accept, a figure the specification does not give.
   * - ``top_prog_cycles``
     - Program bank accesses through the memory port. A read-modify-write
       beat is answered 10 cycles after its W handshake, a whole line 7
       cycles after its last beat and a read 7 cycles after AR, figures
       the specification does not give, which the test holds. A partial
       beat to the active bank whose W handshake falls in the cycle of an
       immediate START is written and plays in the run, and one a cycle
       later is refused. A beat to the shadow bank a cycle ahead of the swap
       arm is written and taken by the END, and one in the cycle of the arm
       is refused.
   * - ``top_random``, ``top_random_ro``, ``top_random_cond``,
       ``top_random_cap``
     - Random programs on eight channels with host traffic, with readout,
       with conditioning coefficients, and with readout and capture. The
       capture runs read and clear the interrupt causes, enable them on
       ``irq_o`` and turn raw streams on and off.
   * - ``top_random_ro_edges``, ``top_random_ro_log_full``,
       ``top_random_cap_edges``
     - Further seeds of ``random_ro`` (30, which reads LOG_STATUS in the cycle
       a trigger glitch record is moved into the log FIFO, and 158, in which
       a refused memory access met a full log FIFO with the direct reset) and of
       ``random_cap`` (22, 34 and 39).
   * - ``sw_header``
     - The register header against the register map.
   * - ``link_port``
     - Two chip link ports back to back through a line with bit flips and
       receive valid drops (section 2.1).
   * - ``top_link_*``, ``top_random_link*``
     - The chip link of one chip against the model, with a link peer on both
       ports (section 2.2).
   * - ``chain_lock``
     - Three chips lock from staggered resets over random hop delays and
       receive latencies, DELAY equals the hop delay and every time base
       equals the master's in every cycle (section 2.3).
   * - ``chain_sync``
     - Random programs that wait in SYNC on link-sourced lines, triggered by
       master pins and the TRIGGER command. Every chip's DAC stream equals
       the master's, and the first sample is at *T* + L_SYNC + L_OUT.
   * - ``chain_least``, ``chain_below``, ``chain_late``
     - Edges on every line in one cycle and bursts of TRIGGER commands at the
       least L_LINK of the chain, one cycle below it and far below it. Below
       the least value a late trigger ends in ``LINK_LATE`` and a halt.
   * - ``chain_crc_last``, ``chain_drop_last``, ``chain_restart_middle``,
       ``chain_reset_middle``
     - Periodic triggers with a bit error or a valid drop on the last hop's
       TRIGGER frame, a restart and a reset of the middle chip. Every chip
       resumes with the master or halts, never a period late.
   * - ``chain_relock``, ``chain_slip``
     - Each receiver relocks with another latency, and one direction slips by
       a cycle while channels run. The time bases never leave the master's.
   * - ``chain_start_align``, ``chain_align_busy``
     - START accepted from *L* - 3 to *L* + 1 of a follower's load, and a
       load requested while a channel runs.
   * - ``chain_edge_storm``
     - A link-sourced line edged every few cycles on the master. Lock holds
       and the excess triggers are dropped and logged.
   * - ``chain_odd``
     - Odd RTT on both hops, with and without TRIM.

2.1 Link port
-------------

The link port bench connects an UP port and a DOWN port through a delay line
of 1 to 39 cycles in each direction. The line flips single bits and drops the
receive valid for runs of 1 to 20 cycles, and the receive latency changes only
while valid is low. Both ports get TRIGGER, BEACON and ECHO_REQ pushes and
sequence loads at rates that change every 4,096 cycles, with a quarter of the
phases pushing a TRIGGER whenever the queue has room. The time base steps by
one and is now and then loaded with a random value.

The bench holds its own model of the port, written from the frame format, the
echo rules and the transmit order of the specification. In every cycle it
compares the transmit word of each port, ``trig_full``, the registered receive
valid and latency, and every frame report in its cycle *a* + L_LINK_CHECK - 1
with type, field, payload, arrival time and echo count. The checks include
the ready cycles of every frame kind, the ECHO_RSP hold and latency, the
BEACON stamp and sequence number, and CRC errors and cut frames at the
receiver. A stretch of 70,000 cycles without ECHO_REQ saturates the echo
count. Each seed runs 400,000 cycles with rare resets, and the bench fails
when any of its counters of frame kinds, faults and order cases stays below
20.

A reply waits at most two frame slots, so the hold never saturates at 0xffff
in this bench, and its saturation is checked by neither simulation nor proof.

2.2 Chip link at the top
------------------------

The link tests run one chip against the model with the link peer of the
testbench (its README describes the peer). The model predicts both transmit
words in every cycle, so every frame, its ready cycle and its order are
compared, and each test also checks the frames it expects in writing. The
tests and what each one checks are listed below.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Checks
   * - ``top_link_frames``
     - Every frame type on DOWN (``LINK_FRAME``), bad CRCs and flipped bits
       (``LINK_CRC``, CRC_ERRORS), ECHO_RSP after L_LINK_ECHO with the hold, a
       reply held by a BEACON, a reply replaced behind a BEACON and a TRIGGER
       and sent first after the TRIGGER, cut frames, stray words, a start mark
       inside a frame, and the unused UP port of a master.
   * - ``top_link_lock``
     - DOWN to MEASURING to ALIGNING to LOCKED, the delay and latencies taken,
       the time base equal to the upstream master's after the load, and the
       BEACONs of a LOCKED follower with the number they announce before and
       after its first TRIGGER.
   * - ``top_link_states``
     - Every state change of the specification's table with its record
       (``LINK_RTT`` from ALIGNING and LOCKED, ``LINK_BEACON``,
       ``LINK_TIMEOUT``, ``LINK_RX_LOST``), restarts in DOWN and MEASURING,
       role changes, and on UP ``LINK_FRAME``, ``LINK_CRC`` and
       ``LINK_UNLOCKED`` with its broken marks.
   * - ``top_link_delay``
     - Each ``LINK_ECHO`` case (other number, saturated hold, RTT below the
       latencies, nothing outstanding), an abandoned request, the delay from
       odd and even RTT - *r_up* - *r_down*, with TRIM of -3 and +5.
   * - ``top_link_triggers``
     - A TRIGGER at T = *t_a* + L_LINK_DELIVER resuming a SYNC in the last
       cycle before its timeout, and one cycle later ``LINK_LATE`` with a
       SYNC already waiting (halt at *B* + L_LINK_BREAK) and one reached later
       (halt at *S*), ``LINK_GAP`` from a TRIGGER and from a BEACON,
       ``LINK_EVENT_FULL``, forwarding after L_LINK_FWD and ``LINK_TX_FULL``
       of a follower whose DOWN line is shared with echo replies.
   * - ``top_link_master``
     - TRIGGER command and pin edges of link-sourced lines sent after
       L_LINK_TX with T = *E* + L_LINK, channels resuming at *T* and not at
       the pin edge, edges on every line in one cycle as one frame, a pin
       edged every two cycles filling the DOWN queue (``LINK_TX_FULL``), a
       full event queue, and a pin ringing for 300 cycles with BEACONs and
       echo replies leaving within two frame slots.
   * - ``top_link_align``
     - START accepted in *L* - 3, *L* - 2, *L* - 1, *L* and *L* + 4 of a
       time-base load (``START_ALIGN`` in *L* - 2 and *L* - 1, the load refused
       in *L* - 3), and a BEACON that arrives while a channel runs. The script
       cannot place a write in *L* + 1, which ``chain_start_align`` covers.
   * - ``top_link_stop``
     - ``LINK_STOP`` with the busy channel stopped in *X* + L_LINK_STOP and a
       waiting SYNC halted, a restart from LOCKED that stops nothing, a stop
       on a timeout, and CTRL.stop clear.
   * - ``top_link_restart``
     - A restart with entries in the event queue and frames on DOWN, which
       stay, a register access right after it, and ``rst_n`` with frames on
       both lines followed by an access in the first cycle after it.
   * - ``top_link_regs``
     - Reset values, every range refusal, SOURCE locked by a waiting SYNC,
       BROKEN W1C, source 16 in LOG_INFO and LOG_STICKY, and a DROPS clear
       in the cycle of an increment.
   * - ``top_link_beacon_drop``
     - A restart of a LOCKED follower taking effect in *p* to *p* + 3 of a
       BEACON interval point *p* with DOWN idle. The BEACON ready in *p* + 2
       is dropped unless its start word left before the event cycle, and
       then it is sent whole.
   * - ``top_link_echo_drop``
     - A CTRL write that makes a MEASURING follower master, taking effect in
       *q* to *q* + 3 of an ECHO_REQ interval point *q*. The request is
       dropped unless its start word left before the event cycle, and UP
       then sends idle words.
   * - ``top_link_beacon_wait``
     - A BEACON waiting behind an ECHO_RSP or a TRIGGER when LOCKED ends by a
       master made follower, a restart, ``LINK_RX_LOST``, ``LINK_RTT``,
       ``LINK_BEACON`` and ``LINK_TIMEOUT``. It is dropped in every event
       cycle up to the one in which it would start, and sent whole after it.
       A LOCKED follower made master then keeps the BEACON phase of its lock.
   * - ``top_link_trigger_lost``
     - A TRIGGER in the event cycle of each way a follower leaves LOCKED (a
       fall of UP valid, a restart, a BEACON timeout, a master made
       follower) and of a follower made master, and one a cycle before and
       after. The DOWN words, the log, DROPS and whether a SYNC on the line
       fires are checked.
   * - ``top_random_link``, ``top_random_link_down_trigger``
     - Random link traffic, SYNCs on link-sourced lines and host accesses, on
       a follower or a master. Seeds 1 and 3 to 8 form the first entry, and
       seed 2, which places a TRIGGER in the event cycle of a fall of UP
       valid, the second.

The link tests pass on seeds 1 and 2, and ``top_random_link`` on its seven
seeds. The model leaves the STATUS sequence number of a
follower unchecked from its change to follower until it locks, because the
interface leaves it free. The
model counters ``link_align_queue_busy``
(a BEACON in ALIGNING while the event queue holds an entry) and
``link_request_replaced`` (an ECHO_REQ replaced before it left) are not
reached by any test, so they are not in the cover list.
2.3 Chip chain
--------------

The chain testbench (``dv/chain``) holds three ``kq_top`` instances. Chip 0
is the master, and the DOWN port of chip *k* drives the UP port of chip
*k* + 1 through a wire model per direction. The delay of a direction is a
fixed part plus the receiver's receive latency, which the model also drives
on the latency port. The model can drop the receive valid and relock with a
new latency, flip bits at chosen cycles, at a rate or in a chosen frame, and
slip one direction by a cycle with the reported latency following it. The
ADC inputs are idle, and every chip has its own AXI4-Lite and AXI4 driver.

The chips leave reset at random cycles up to 3,000 apart, so the time bases
differ before the first alignment. Every chip runs with ECHO_INTERVAL and
BEACON_INTERVAL at 256 cycles, ECHO_COUNT at 4 and BEACON_TIMEOUT at 1,024
cycles. Random hops have fixed parts of 1 to 30 cycles, equal in both
directions unless a test sets them apart, and receive latencies of 0 to 39
cycles.

The bench reads the time base of every chip in every cycle. It checks the
AXI readies and valids that the chain top brings out against the port gate
of each chip, as the top-level testbench does. Once the followers are
LOCKED, each time base must equal the master's, or differ by the offset that
the test predicts from TRIM or an odd RTT. It compares the DAC samples of the
watched channels of every chip with the master's in the same cycle.
A follower that only lacks the master's output has missed a trigger and must
end HALTED, and any other difference is a shifted pulse and fails. The same
program is loaded on every chip and started at one absolute master time with
the frames cleared, so the streams are equal sample for sample.

The tests and their stimulus are listed below.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Stimulus and checks
   * - ``chain_lock``
     - Random hops. DELAY, STATUS.odd, the lock time of each follower from its
       follower write, and 4,000 cycles of time-base comparison without a link
       event.
   * - ``chain_sync``
     - One to eight channels with six SYNC sections of random pulses, one
       trigger per section by pin or command. The first sample of every
       channel on every chip is at *T* + L_SYNC + L_OUT in master time, and
       every channel ends DONE.
   * - ``chain_least``
     - Hops of 20 cycles (fixed part 15, latency 5), L_LINK 115. Four rounds of
       edges on all four lines in one cycle followed by four TRIGGER commands.
       No ``LINK_LATE`` on any chip.
   * - ``chain_below``
     - As ``chain_least`` at L_LINK 114. Every chip fires with the master, or
       logs ``LINK_LATE`` or ``LINK_GAP`` and halts with ``SYNC_BROKEN``.
   * - ``chain_late``
     - As ``chain_below`` at L_LINK 60, where the last chip must be late.
   * - ``chain_crc_last``
     - Twelve triggers 400 cycles apart, a bit flipped in the field of the
       fifth TRIGGER frame on the last hop. Chip 1 ends DONE and chip 2
       halts without a shifted pulse.
   * - ``chain_drop_last``
     - As ``chain_crc_last`` with the UP receive valid of chip 2 dropped for
       30 cycles inside that frame.
   * - ``chain_restart_middle``
     - As ``chain_crc_last`` with a restart command on chip 1 before the fifth
       trigger. The chain locks again afterwards.
   * - ``chain_reset_middle``
     - As ``chain_restart_middle`` with ``rst_n`` of chip 1 low for 8 cycles.
       Chip 2 must not step its time base. The host then sets chip 1 to
       follower again and the chain locks.
   * - ``chain_relock``
     - The four receivers in turn drop valid for 40 cycles and relock with a
       latency moved by 1 to 8 cycles. ``LINK_RX_LOST`` or ``LINK_RTT`` is
       logged, DELAY follows the hop, and the time bases match in every cycle.
   * - ``chain_slip``
     - A slip of one cycle on the last hop while a 3,000-cycle pulse runs with
       CTRL.stop set. Chip 2 logs the lock loss and ``LINK_STOP`` in one
       cycle, its output stops at *X* + L_LINK_STOP + L_OUT and the channel
       ends STOPPED. It locks again with DELAY moved by the slip.
   * - ``chain_start_align``
     - A restart on chip 1, and an immediate START accepted in *L* - 3 to
       *L* + 1 of the next load. The load is refused at *L* - 3, the START is
       refused with ``START_ALIGN`` logged in *C* + L_REG at *L* - 2 and
       *L* - 1, and both are taken from *L* on.
   * - ``chain_align_busy``
     - Chip 2 runs a 5,000-cycle WAIT and restarts with TRIM 5. It must not
       lock while the channel runs and must lock 5 cycles ahead afterwards.
   * - ``chain_edge_storm``
     - A master line edged every 4 to 8 cycles for 6,000 cycles. The
       followers stay LOCKED without a link event, the master logs
       ``LINK_TX_FULL`` and counts DROPS, and every chip shows the same
       sequence number.
   * - ``chain_odd``
     - Hop 1 with the return path one cycle longer (exact delay) and hop 2
       with the forward path one cycle longer (one short). STATUS.odd is set
       on both, chip 2 runs one cycle behind until TRIM 1 is written and the
       chip restarted.

3 Formal proofs
===============

Every proof starts from reset and places the unit in a wrapper with free
inputs. The environment rules that a proof assumes are stated in the header of
its proof file. Each property is also written as a concurrent assertion in the
unit's bound checker, which runs in every simulation of the unit. Each proof
has a cover run beside it, which must reach every cover statement of the
wrapper to show that the assumptions leave the interesting states open.

The proofs are listed below with their last result.

.. list-table::
   :header-rows: 1
   :widths: 16 40 26 10 8

   * - Proof
     - Property
     - Size and assumptions
     - Depth
     - Result
   * - ``kq_fifo``
     - Nothing lost, duplicated or reordered, full and empty exact.
     - Width 4, depth 4.
     - unbounded
     - PASS
   * - ``kq_cap_admit``
     - No record is allocated over unread ring data, the FIFO and staging
       queue never overflow, and every completed record is admitted or counted
       as dropped.
     - Ring sizes 4 KB to 64 KB, four record sources.
     - unbounded (k-induction, 6)
     - PASS
   * - ``kq_mem_port_writes``
     - One B per accepted AW, in AW order, with its own ID. B held until
       taken.
     - Package sizes, AWLEN up to 3, IDs 0 to 3, bursts in two lines of each
       region or an unmapped hole, W after its AW, targets answering
       MemRspLatency cycles after each request with a free error bit.
     - 22 cycles
     - PASS
   * - ``kq_mem_port_b_wait``
     - An OKAY B comes only after every beat of its burst has been written to
       the target and answered.
     - As above with reads idle. W data is reduced to bit 0, which marks one
       beat of one freely chosen burst, and no later beat of that burst
       writes the marked byte again.
     - 18 cycles
     - PASS
   * - ``kq_mem_port_reads``
     - One R burst per accepted AR, in AR order, with its own ID and RLAST on
       beat ARLEN + 1. R held until taken.
     - As above, ARLEN up to 1.
     - 18 cycles
     - PASS
   * - ``kq_prog_fetch``
     - No new host access reaches the shadow bank while a swap is armed, nor
       the active bank while the channel is busy. Only the write half of a
       read-modify-write accepted before the lock passes.
     - Package sizes. The memory port sends each write half in the cycle after
       its accepted read half answers, swaps are taken only when ready, and
       the bank select is written only while idle and disarmed.
     - unbounded
     - PASS
   * - ``kq_fetch_supply``
     - While the channel stays busy, decode offers a word in every cycle from
       2 cycles after a swap restart and from 6 cycles after the prime of a
       START until a halting word is taken. A word without the halt flag has
       a known opcode, a nonzero duration where it has one and an END of at
       least L_SWAP cycles.
     - Package sizes, any bank contents and descriptors. Memory port and bank
       select as for ``kq_prog_fetch``. A START restarts an idle channel and
       a swap restart comes from a busy one.
     - unbounded (k-induction, 10)
     - PASS
   * - ``kq_issue_queue``
     - The instruction queue is never empty when the issue engine takes a
       decision.
     - Package sizes. Decode behaves as ``kq_fetch_supply`` proves, and the
       time base primes an idle channel only and sends one go per prime, no
       earlier than 7 cycles after it.
     - unbounded
     - PASS
   * - ``kq_host_regs``
     - No AXI4-Lite read is answered with SLVERR.
     - Free AXI4-Lite inputs and free target answers, a refused read
       included.
     - unbounded
     - PASS
   * - ``kq_rdo_arb``
     - The lowest announcer of a bit owns it and no other channel does. An
       accepted window has the lowest announcer of its input and of its bit,
       at most one window is accepted per input, and every other announcement
       is rejected three cycles later. A granted window reaches the readout in
       its start cycle with the bit, set, length and tag of its own request,
       or is refused as cut when its channel or input was cut on the way. No
       window starts without a grant, and no other window is granted on its
       input while it is on its way and uncut.
     - Package sizes, windows up to 15 cycles.
     - unbounded (k-induction, 7)
     - PASS
   * - ``kq_outcome``
     - A bit is pending from its owner until the delivery of its newest tag
       and is never usable while its window is open. A result with an old tag
       is stale and writes nothing, and a bit changes only on its own
       delivery.
     - Package sizes. An invalid write comes only from the owner that starts
       in its cycle.
     - unbounded
     - PASS
   * - ``kq_barrier``
     - Every member of a released barrier is released in the same cycle. A
       waiting channel that is not halted itself is released, halted or timed
       out within timeout + 2 cycles of its arrival, and a timeout comes
       exactly then. A member halted while a channel waits, or in its arrival
       cycle, ends the wait with a member failure two cycles later and never
       with a release.
     - Eight channels, timeouts 1 to 7. A channel arrives only with its own
       bit in the mask, not while it waits and not in the three cycles after
       a halt. It can halt in its arrival cycle.
     - unbounded
     - FAIL
   * - ``kq_link_events``
     - Every accepted entry of the link event queue fires its lines once, in
       the cycle in which the time base equals its target, and no line fires
       otherwise. Count, full and empty exact.
     - Four entries, a 6-bit time base that counts up by one or is loaded
       while the queue is empty, targets at least two cycles ahead.
     - unbounded (k-induction, 4)
     - PASS
   * - ``kq_errlog``
     - Every event on every lane is logged as a record, counted as a drop or
       still held, and the drop counter adds every drop until it saturates,
       also in the cycle of a clear. Every record pushed is read through
       LOG_INFO or still held, and every drop is in LOG_DROPS or was cleared
       from it.
     - Package sizes, host reads and writes of every log register.
     - unbounded (k-induction, 2)
     - PASS

   * - ``kq_link_tx``
     - Frames leave whole with the right CRC, idle words between them, and a
       start word only after the last word of the frame before. A waiting
       BEACON, ECHO_REQ or ECHO_RSP starts within 2 x 6 cycles of its ready
       cycle and never before it. A dropped BEACON or ECHO_REQ never starts.
     - Package sizes. The trigger queue is never pushed while full, and a
       slot is pushed only while the other two are empty.
     - unbounded
     - PASS
   * - ``kq_link_tx_crc``
     - Word 5 of every frame is the CRC of words 0 to 4.
     - As ``kq_link_tx``. The proof computes its CRC with the same step
       module as the transmitter, so the link port bench checks the step
       against its own reference.
     - unbounded (k-induction, 10)
     - PASS

The memory port proofs are bounded because neither engine closed the
unbounded proof of the whole port, and no strengthening invariants for a
k-induction have been written yet. The check that a B waits for its burst
covers OKAY responses only, so a refused burst can still be answered before
its last line operation has left the pipeline. It fails on a copy of the port
whose B ignores the line operations still in flight. The marker exists only
in the proof, so the bound checker asks for a weaker rule in simulation: an
OKAY B needs some line write answered after the WLAST of its burst.

The queue proof is split in two. ``kq_fetch_supply`` proves the word supply
of fetch and decode, and ``kq_issue_queue`` takes it as the behaviour of its
instruction port, so the two hold together only while both environments
hold. The time base rule that go comes no earlier than 7 cycles after the
prime and once per prime is assumed and not proved. The bound checker of the
issue engine asserts that the queue is not empty at a decision in every
simulation, and the decode checker asserts the legality part of
``kq_fetch_supply``.

The barrier proof fails on this RTL. A channel that arrives in the cycle in
which it halts completes its group, so every member gets a release and a
member failure in the same cycle. The issue engine never arrives while it
halts and gives the halt priority, so no channel is released, but the barrier
breaks its own rule. The barrier change that counts such a member as absent
passes the same proof.

4 Cover points
==============

The cover points are listed in ``dv/coverage/cover_points.tsv``. A point is
met when ``make coverage`` sees it hit at least once over the test list. A
name of the form *module*/*label* is an SVA ``cover property`` in one of the
bound modules ``dv/sva/kq_cover_*.sv``. Verilator merges the instances of one
module, so such a label counts over every channel or input. Any other name is
a counter of the top-level testbench, kept for the cases that the model sees
more easily than the RTL.

4.1 Cover statements
--------------------

The groups of cover statements are listed below with the result of the last
full run.

.. list-table::
   :header-rows: 1
   :widths: 24 40 10 26

   * - Module
     - Points
     - Count
     - Unhit
   * - ``kq_cover_issue``
     - STA, STF, STP and STAP with every condition mode and the other opcodes
       unconditional at their issue decision, a full and an empty instruction
       queue, the deadline corners and a swap in a skipped conditional.
     - 26
     - none
   * - ``kq_cover_issue`` (link)
     - SYNC_BROKEN halts while waiting, at the start and at the timeout, an
       edge beside a new mark, and a link stop of a busy channel.
     - 5
     - none in a coverage build of ``issue_engine`` with seed 1 (``make
       coverage`` not yet run with them)
   * - ``kq_cover_decode``
     - RDO, WAIT, SYNC, BAR and END with condition 1, 2 or 3 at decode.
     - 15
     - none
   * - ``kq_cover_ch_regs``
     - Every halt class, and a channel stop while busy.
     - 10
     - none
   * - ``kq_cover_errlog``
     - Every error code pushed into the log.
     - 43
     - The 15 link codes were hit in a coverage build of ``periph_errlog``
       with seed 1 only.
   * - ``kq_cover_cond``
     - RF and DC samples in the quadrature correction, FIR, IIR, saturation
       and skew stages.
     - 10
     - none
   * - ``kq_cover_readout``
     - Reflectometry and charge-sensing windows, a full-scale ADC sample in a
       window, and a readout reset with a window scheduled or open.
     - 4
     - none
   * - ``kq_cover_top``
     - OKAY, SLVERR and DECERR on B of the register port, on B and R of the
       memory port and on B of the capture master, OKAY and DECERR on R of
       the register port, and W valid without ready on the capture master.
     - 15
     - none
   * - ``kq_cover_capture``
     - A capture reset while capture is busy.
     - 1
     - none
   * - ``kq_cover_nco``
     - A frequency change on a frame that wraps its phase while a pulse plays.
     - 1
     - none
   * - ``kq_cover_trigger``
     - A trigger glitch one cycle shorter than the filter, link edges, pin
       edges passed to the link, broken marks alone and beside a clear, and a
       locked SOURCE write.
     - 6
     - none. The 5 link points were hit in a coverage build of
       ``periph_trigger`` with seed 1 only.
   * - ``kq_cover_timebase``
     - Time-base loads taken and refused, STARTs requested in the cycle
       before, in and after a taken load, and a link stop with a busy
       channel.
     - 6
     - none in a coverage build of ``periph_timebase`` with seed 1 (``make
       coverage`` not yet run with them)
   * - ``kq_cover_link_port``
     - A CRC error, a frame cut by the receive valid, a saturated echo count,
       a full trigger queue, a BEACON, ECHO_REQ or ECHO_RSP sent ahead of a
       ready TRIGGER, a BEACON right after a TRIGGER, a replaced ECHO_RSP and
       a waiting BEACON and ECHO_REQ dropped.
     - 9
     - none in a coverage run of ``link_port`` and ``link_unit`` with seeds
       1 to 4 (section 4.3). ``make coverage`` not yet run with them
   * - ``kq_link_chk``
     - A time-base load of the link, a stop on lock loss, a full event queue
       and an event that fires two lines.
     - 4
     - none in the same run as ``kq_cover_link_port``

Condition 3 is illegal and halts at the issue decision. A condition field on
RDO, WAIT, SYNC, BAR or END is a reserved bit, so the decoder halts the word
and passes it on as unconditional, and those points are taken at decode.

The chip-link points of the time base, triggers, issue engine and log were
added after the last full run, and their unit testbenches hit all 32 of them.
At the top level they stay unhit until the testbench drives the link ports.

A full run of ``make coverage`` with 94 tests reached 96.6 % of lines and
97.6 % of branches. Condition 3 on STF, STP and STAP and a swap that becomes
ready in a skipped conditional were not hit in that run, and the third run of
``top_halt_field`` and the test ``top_swap_skip`` were added for them. A
coverage run of those two tests hit all four points. The counts above were
reduced by the points of a QUEUE_UNDERRUN halt and of a register read with
SLVERR, which the ``kq_issue_queue`` and ``kq_host_regs`` proofs show cannot
occur, so the table no longer lists those points. No full coverage run has
been made since.

4.2 Testbench counters
----------------------

The groups of testbench counters are listed below with the result of the
same run. The counter ``capture_raw_stream_off`` was added after that run and
has not been through ``make coverage``. ``top_cap_stream`` hits it.

.. list-table::
   :header-rows: 1
   :widths: 24 40 10 26

   * - Prefix
     - Points
     - Count
     - Unhit
   * - ``op_``
     - Every opcode at issue, conditionals taken and skipped, END with and
       without a swap.
     - 26
     - none
   * - ``halt_``
     - Every halt code.
     - 9
     - none
   * - ``log_``
     - Every error code entering the log FIFO.
     - 27
     - none
   * - ``axil_``, ``axi_``
     - Every response code on B and R of the register and memory ports,
       except SLVERR on R of the register port.
     - 11
     - none
   * - other
     - Deadline corners, frequency change on a wrap, glitch one cycle short,
       full scale and out-of-range in a window, conditional after a swap,
       both window kinds, stops, readout, capture and full resets in flight,
       a raw stream turned off under an open record, conditioned RF and DC
       pulses.
     - 19
     - none
   * - ``link_``
     - Frames sent and received, echo results and the delay, lock events,
       loads, gaps, marks, stops, master edges, fired entries and the
       transmit order cases, and the 16 ``log_`` and ``halt_`` points of
       the link codes, ``SYNC_BROKEN`` and ``START_ALIGN``. Counted on the
       loopback build only, no coverage run was made.
     - 39 + 16
     - none on the loopback build

4.3 Chip link lines and branches
--------------------------------

The link benches were run alone under coverage (``scripts/coverage.py``
with ``link_unit`` and ``link_port``). Over the shipped files they build
(``rtl/link`` with the FIFO and the common files), they reached 97.5 % of
157 line points and 96.6 % of 234 branch points, and over ``rtl/link`` alone
149 of 153 line points and 212 of 220 branch points. The 13 cover points of
``kq_cover_link_port`` and ``kq_link_chk`` were all hit in that run. A
second coverage run of the top-level link tests (``top_link_*`` without
``top_link_align``, which hangs) added the echo result change in ALIGNING,
an abandoned echo request and a follower's full event and DOWN trigger
queues, so the two runs together reach 151 of 153 line points and 214 of 220
branch points of ``rtl/link``. Every link counter of the harness was hit in
that run except ``link_start_align``. The points of ``rtl/link`` that stay
unreached are listed below with their reasons.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Point
     - Reason
   * - ``kq_link_port.sv`` lines 101 and 109
     - Unreachable. The reply delay line is one stage long with the
       specification's latencies, so the bodies of its shift loops are empty.
   * - ``kq_link_lock.sv`` line 171, else
     - Unreachable. A follower is in DOWN only while UP valid is low, so a
       fall of UP valid never finds it there.
   * - ``kq_link_echo.sv`` line 93, else
     - Not reached. A running cadence sends a request when the timer equals
       the interval, so the branch needs ECHO_INTERVAL at 0xffff and a fall
       to DOWN in the cycle in which the timer reaches it.
   * - ``kq_link_tx.sv`` line 268, saturated hold
     - Unreachable. A waiting ECHO_RSP starts within two frames of its ready
       cycle (proof ``kq_link_tx``), so the hold never reaches 0xffff.
   * - ``kq_link_regs.sv`` line 282, DROPS saturated
     - Not reached. DROPS saturates after 2^32 - 1 drops.
   * - ``kq_link_lock.sv`` lines 285 and 508, else
     - Not reached. The time since the last BEACON and the BEACON timer
       saturate after 65,535 cycles without a good BEACON or with
       BEACON_INTERVAL at 0, which is longer than the bench runs.

The points called unreachable are so by the argument given, and no proof was
run for them.

5 Corner cases
==============

The corner cases of the requirements are mapped below to their cover
statements, testbench counters and tests.

.. list-table::
   :header-rows: 1
   :widths: 36 34 30

   * - Corner case
     - Cover statement and counter
     - Test
   * - Result exactly at the deadline, and one cycle after it
     - ``kq_cover_issue/c_result_at_deadline``,
       ``kq_cover_issue/c_result_after_deadline``, ``cond_result_at_deadline``,
       ``cond_result_one_late``
     - ``top_ro_deadline``, ``top_latency``
   * - Frequency change mid-pulse on a frame wrapping its phase
     - ``kq_cover_nco/c_freq_change_wrap``, ``freq_change_on_wrap``
     - ``top_freq_change``
   * - Trigger glitch one cycle shorter than the filter
     - ``kq_cover_trigger/c_glitch_one_short``, ``trigger_glitch_one_short``
     - ``top_trig_glitch``
   * - ADC saturating inside an integration window
     - ``kq_cover_readout/c_adc_saturated``, ``ro_full_scale_in_window``
     - ``top_ro_saturate``
   * - Bank swap during a conditional wait
     - ``kq_cover_issue/c_swap_in_cond_wait``, ``swap_cond_waiting``
     - ``top_ro_feedback``, ``top_bank_swap``
   * - START one cycle before, in and after a taken time-base load
     - ``kq_cover_timebase/c_start_before_load``,
       ``kq_cover_timebase/c_start_in_load``,
       ``kq_cover_timebase/c_start_after_load``
     - ``periph_timebase``
   * - SYNC on a line marked broken, in max(*S*, *B* + L_LINK_BREAK) and one
       cycle around it
     - ``kq_cover_issue/c_sync_broken_waiting``,
       ``kq_cover_issue/c_sync_broken_at_start``,
       ``kq_cover_issue/c_sync_edge_on_broken``
     - ``issue_engine``, ``cond_channel``

The cover statement of a swap counts a swap that becomes ready while a
skipped conditional waits, and the counter counts a conditional that waits
for its start as the first instruction after a swap.

The instruction queue never runs empty at a decision, because fetch
delivers one instruction per cycle ahead of issue and L_START and the
shortest END (L_SWAP) cover the fetch restart. The ``kq_fetch_supply`` and
``kq_issue_queue`` proofs show this together, so the issue engine has no
underrun halt and the code QUEUE_UNDERRUN is never used.

6 Mutants
=========

A mutant is a one-line fault planted in a copy of the RTL to show that a
named test catches it. The rows are kept in ``dv/mutants/mutants.tsv`` and
handled by ``scripts/mutants.py``. A row is committed before it is first run.
It leaves the set of live rows only when its fault does not build or its line
is gone, and then stays in the table with status ``left`` and the reason.
Later draws only add rows.

6.1 Drawing rows
----------------

``mutants.py draw`` lists every code line of the given files on which one
operator of its fixed list applies. Declarations, assertions, comments, lines
already in the table and the conditions of elaboration checks are left out.
``shuf`` draws the lines from a byte stream made of the repeated seed, and
the operator of each line is picked from the faults on it with the same seed,
so a draw is repeated exactly on any machine. A file is given as *unit*:*path*,
so one draw can span several units, and ``--kind`` keeps only the lines and
faults of one kind.

The operators are listed below. The kind of a row is that of its operator,
whatever the drawn line computes.

.. list-table::
   :header-rows: 1
   :widths: 50 30 20

   * - Text
     - Replacement
     - Kind
   * - ``==``, ``!=``, ``&&``, ``||``
     - ``!=``, ``==``, ``||``, ``&&``
     - control
   * - ``<``, ``<=`` (not an assignment), ``>``, ``>=``
     - ``<=``, ``<``, ``>=``, ``>``
     - control
   * - ``1'b1``, ``1'b0``, ``!x``
     - ``1'b0``, ``1'b1``, ``x``
     - control
   * - ``c ? a : b``
     - ``c ? b : a``
     - control
   * - ``+``, ``-``, ``|``, ``&``, ``~x``
     - ``-``, ``+``, ``&``, ``|``, ``x``
     - datapath
   * - decimal constant *n*
     - *n* + 1
     - datapath

The columns of the table are listed below.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Column
     - Content
   * - ``id``, ``unit``
     - Row name, numbered per unit in draw order, and the unit.
   * - ``file``, ``line``
     - Source file and the line number at the draw.
   * - ``old``, ``new``
     - Text replaced on the line, widened by whole words until its first
       occurrence on the line is the drawn one, and its replacement.
   * - ``test``
     - Test of ``dv/tests/tests.list`` that must fail with the fault.
   * - ``kind``
     - ``control`` or ``datapath``.
   * - ``status``
     - ``active``, ``waived:`` with the reason, or ``left:`` with the reason.
   * - ``context``
     - Code of the drawn line with comments removed and white space
       collapsed.

6.2 Running rows
----------------

``make mutants`` applies every active row to its own copy of ``rtl/``,
``dv/`` and ``scripts/`` and runs the row's test there. ``MUTANT_JOBS`` sets
the number of rows run at once. A row counts as killed only when its test
fails on the copy and passes on the unmodified sources. A passing log of the
test runner for the same command, started after the last change to those
three folders, stands in for the unmodified run. Without one, the test is run
on an unmodified copy in the same pool.

The RTL of other units keeps changing, so the row's line is found by its
code. The recorded line number is used when its code matches the
``context`` column. Otherwise the row follows the code to the one line of the
file that holds it, and the verdict names the new line number. Whitespace
changes from reformatting are ignored, both in the code and in ``old``.
``mutants.py locate`` lists where every active row stands without running
any test.

Every verdict other than ``KILLED`` and ``PROVED`` fails the run. They are
listed below.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Verdict
     - Meaning
   * - ``KILLED``
     - The test fails with the fault and passes without it.
   * - ``SURVIVED``
     - The test passes with the fault.
   * - ``TIMEOUT``
     - The test reached its wall-clock limit, which says nothing about the
       fault.
   * - ``NOBUILD``
     - The bench does not build with the fault.
   * - ``GONE``
     - The file is gone, no line holds the row's code, the code is on several
       lines none of which is the recorded one, or the line no longer holds
       ``old``.
   * - ``UNTESTED``
     - The test fails without the fault.
   * - ``PROVED``
     - A waived row with an ``eqy`` script in ``dv/mutants`` (named after the
       row) was proved equivalent to the unmodified unit.
   * - ``UNPROVED``
     - That proof found a counterexample, ended undecided, crashed, reached
       its time limit or could not run because ``eqy`` is not installed.
   * - ``BADROW``, ``NOTEST``
     - A field of the row is malformed, or its test is not listed.

A waived row with an ``eqy`` script is run as a proof instead of a test. Its
copy holds the unmodified file under ``gold/`` beside the faulty one, and
the script compares the two from the copy's root.

A code line that occurs several times in a file (for example
``if (!rst_n) begin``) is only found at its recorded number. If the file
changes so that another copy of that line lands on the recorded number, the
fault is applied to that copy without a warning.

6.3 Results
-----------

The rows and their last verdicts are summarized below per unit. A live row is
an active or a waived row, and its kind is that of its operator.

.. list-table::
   :header-rows: 1
   :widths: 20 16 16 16 16 16

   * - Unit
     - Control
     - Datapath
     - Killed
     - Waived
     - Left
   * - fetch
     - 3
     - 0
     - 3
     - 0
     - 0
   * - issue
     - 2
     - 1
     - 3
     - 0
     - 2
   * - nco
     - 2
     - 1
     - 3
     - 0
     - 0
   * - env
     - 1
     - 3
     - 3
     - 1
     - 1
   * - cond
     - 2
     - 0
     - 2
     - 0
     - 0
   * - periph
     - 2
     - 3
     - 5
     - 0
     - 0
   * - readout
     - 4
     - 5
     - 9
     - 0
     - 2
   * - filter
     - 3
     - 1
     - 4
     - 0
     - 0
   * - host
     - 2
     - 0
     - 2
     - 0
     - 0
   * - meas
     - 0
     - 2
     - 2
     - 0
     - 2
   * - stats
     - 0
     - 3
     - 3
     - 0
     - 0
   * - capture
     - 0
     - 2
     - 2
     - 0
     - 0
   * - Total
     - 21
     - 21
     - 41
     - 1
     - 7

Every one of the 41 active rows was killed. 34 of them were killed in the
last full run of ``make mutants``. The seven rows drawn since (``periph_03``
to ``periph_05``, ``env_04``, ``env_05``, ``nco_03`` and ``readout_11``), the
five rows whose files changed afterwards (``issue_02``, ``issue_05``,
``host_02``, ``readout_05`` and ``readout_10``) and ``readout_01``, which
``top_cap_cut_sums`` kills through the SI and SQ of a window that a stop or a
readout reset ends, were run alone with ``mutants.py run``. ``readout_11`` survived
its first run, and ``readout_exact`` was given a corner in which SI stays at
its maximum while every odd sample is negative and carries a rounding bit.
``env_05`` narrows a cast that Verilator ``-Wall`` rejects, so it is left.

One row is waived, with its reason in the table. ``env_01`` is held
equivalent by reasoning on the reset state of the descriptor table. Its
``eqy`` script ``dv/mutants/env_01.eqy`` starts both designs with a reset
cycle, keeps the descriptor entries and the read flag out of the matched
points and puts the descriptor outputs and the host read data in one
partition. A k-induction of that partition fails its step from states that
no reset reaches, so the script proves it with PDR. ``mutants.py run env_01``
reports ``PROVED`` after 935 s, most of it on that partition, within the
proof limit of 1,800 s. The seven rows left are four whose lines are
gone and three (``readout_08``, ``readout_09`` and ``env_05``) whose faults
stop Verilator ``-Wall``.

With ``MUTANT_JOBS=2`` and fresh test-runner logs for all 13 tests, the last
full run took 17 min 30 s on the 8-core machine at a load average between 27
and 32 from other work, and used 36 min of processor time. Most of a row's
time is the Verilator build of its bench. The unmodified runs of the 13
tests, needed when no fresh log is at hand, took another 9 min 36 s under
the same conditions.

6.4 Chip link rows
------------------

The link rows were drawn after that run from the files of ``rtl/link``,
three with ``--kind control`` (seed 71) and three with ``--kind datapath``
(seed 71). ``link_04`` does not build, so one more datapath row was drawn
with seed 72. Each row was run alone with ``mutants.py run`` and its
unmodified test. The results are listed below.

.. list-table::
   :header-rows: 1
   :widths: 12 28 12 14 34

   * - Row
     - Line
     - Kind
     - Test
     - Verdict
   * - ``link_01``
     - BEACON cadence timer compare
     - control
     - ``link_unit``
     - KILLED
   * - ``link_02``
     - event queue due time, *T* - 1
     - control
     - ``link_unit``
     - KILLED
   * - ``link_03``
     - delay taken only in MEASURING
     - control
     - ``link_unit``
     - KILLED by the TRIM check in LOCKED, which was added because the row
       survived the bench without it
   * - ``link_04``
     - payload word position of the transmitter
     - datapath
     - ``link_port``
     - left, Verilator ``-Wall`` stops on the case item that now overlaps the
       CRC word (``CASEOVERLAP``)
   * - ``link_05``
     - CRC error counter increment
     - datapath
     - ``link_unit``
     - KILLED
   * - ``link_06``
     - echo count of the receiver
     - datapath
     - ``link_port``
     - KILLED
   * - ``link_07``
     - length of a TRIGGER frame on DOWN in the queue count
     - datapath
     - ``link_unit``
     - KILLED by the sweep of a third master trigger, which was added
       because the row survived the bench without it

No link row is waived. With the link rows the table holds 56 rows: 47
active, 1 waived and 8 left, with 24 control and 24 datapath rows among the
48 live rows. The per-unit table above does not count the link rows, and
``make mutants`` has not been run over the whole table since they were added.
