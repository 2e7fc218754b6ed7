===========================
Kembs-QCU Design Review
===========================

1 Method
========

The plan was given, with the requirements, to reviewers who had no part in it.
They worked concrete cases through it (requests that meet on one state, full
queues, errors, resets and mode changes in mid-operation) and recomputed its
budgets. Every finding below was shown by a failing case and changed the plan
before any RTL was written. A second reading of the plan against the
requirements found the cases of section 3.

The last column names the test or run that covers the finding. Tests are the
lines of ``dv/tests/tests.list`` and run with ``make test``. A finding whose
test is not written yet says so.

2 Findings on the plan
======================

The findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-01
     - A skipped conditional STA dropped a DC level to 0 V and switched the
       offsets of an off RF channel off.
     - high
     - A skipped instruction acts as a WAIT of its duration. Exact zero is kept
       for idle, halted, stopped and reset channels.
     - ``top_cond_skip`` (DC level held), ``top_cond_skip_offsets`` (off RF
       channel with offsets, exact sample compare)
   * - DR-02
     - A START clear of channels 4 to 7 reset the readout NCO used by a window
       of channels 0 to 3.
     - high
     - A separate readout clear mask. A clear aimed at an input with a window
       refuses the command.
     - ``top_ro_clear``, ``periph_timebase``, ``readout_exact``
   * - DR-03
     - END took a swap while a host read-modify-write to the shadow bank was
       still in flight.
     - high
     - The arm completes only after accepted writes reach the macro. Every lock
       acts at the macro port.
     - ``top_bank_swap``, ``fetch_decode``
   * - DR-04
     - A stopped channel made the memory port withhold ready, blocking every
       later write.
     - high
     - Soft resets never withhold ready. Channel stop holds no logic in reset
       and leaves the banks reachable.
     - ``top_stop``, ``host_mem_port``
   * - DR-05
     - Shifting before the rotation put the discriminator 1.39 LSB away from
       the exact decision.
     - medium
     - Rotate the full sums and shift them once by 15 + *g* without
       rounding. The decision is then exact for the given sums.
     - ``readout_agreement``, ``readout_agreement_threshold``,
       ``top_ro_reflect``
   * - DR-06
     - Capture reset abandoned bursts, so stale responses advanced the write
       pointer.
     - high
     - Capture reset and the error stop drain every burst and response. The
       pointer advances over OKAY records only.
     - ``capture_drain``, ``top_cap_reset``, ``top_cap_error``
   * - DR-07
     - A skew write on a running channel replayed 160 samples, and window
       settings changed under an open window.
     - high
     - Timing and window settings are locked while in use, with SLVERR and a
       log entry.
     - ``top_locks`` (channel settings), ``top_ro_locks`` and
       ``readout_exact`` (readout settings)
   * - DR-08
     - An absolute START in the past waited a full wrap of the time base, and
       one too near underran the fetch.
     - high
     - Signed difference modulo 2^48. Below L_START the command is refused and
       logged.
     - ``top_start_abs``, ``periph_timebase``
   * - DR-09
     - Twelve samples of skew put a conditional pulse 33 cycles after the last
       ADC sample.
     - claimed
     - None. Skew is a programmed delay on every sample, and the target is
       measured at skew 0 and at 8 samples.
     - ``top_latency`` (29 cycles at skew 0, 31 at skew 8)
   * - DR-10
     - A channel at BAR{0,1,2} was released by BAR{0,1}, and a timeout in the
       completing cycle split the members.
     - high
     - Identical masks only, arrivals clear at release, completion wins over a
       timeout in the same cycle.
     - ``top_bar_masks``, ``top_bar_timeout``, ``issue_engine``
   * - DR-11
     - A pair correlator paired the previous shot of one bit with the new shot
       of the other.
     - high
     - Fresh flags per side, counted once on the delivery that leaves both
       fresh and not pending.
     - ``stats_model`` (simultaneous and staggered cases), ``top_stats_pairs``
   * - DR-12
     - An RDO in the middle of a weight burst read a half-written table.
     - medium
     - Weights are written only in a host-update mode that is refused with a
       window open and rejects RDOs.
     - ``top_ro_locks``, ``readout_exact``
   * - DR-13
     - The DC slew limiter chained four add-compare-select steps in one cycle.
     - high
     - Limit the cycle-constant target per lane and keep one step in the loop.
       Multiply by the envelope afterwards.
     - ``top_dc_slew``, ``env_engine``. ``make synth`` of the full design
       gives every path of ``kq_env``, the loop included, at least +1329.8 ps
       at the slow corner before placement. No channel has been placed.
   * - DR-14
     - The FIR alone was about 140,000 cells per channel.
     - medium
     - One FIR leaf per output phase, layout unit by unit.
     - ``make pnr PNR_UNIT=kq_fir_leaf``: one leaf of 38,784 cells after hold
       repair, every net routed, no DRC, setup +280.0 ps (WC) and
       +1296.7 ps (BC), hold +135.9 ps (WC) and +43.8 ps (BC).
   * - DR-15
     - Honest stage counting gave a feedback latency of 33.
     - medium
     - Parallel IIR sections merged in one add, L_OUT 19 and L_RESULT 10 in the
       stage tables.
     - ``top_latency`` (L_OUT 19 and L_RESULT 10 measured), ``condchain_exact``

3 Cases from the second reading
===============================

The cases below were found by reading the plan against the requirements.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R2-1
     - The START clear reset only the accumulators, so a frame kept its old
       frequency for one cycle and each point of a sweep depended on the
       previous one.
     - medium
     - The clear also zeroes the frequency and phase offset of every frame of
       the selected channels.
     - ``top_start_clear``, ``nco_exact``
   * - R2-2
     - After one invalid shot a pair correlator combined neighbouring shots
       from then on.
     - high
     - Fresh is set on every delivery, valid or invalid. Both flags clear
       together, and the joint count only counts two valid results.
     - ``stats_model``, ``top_stats_pairs``
   * - R2-3
     - The moving average at window open either started from zero or carried
       old samples, and both gave false blips.
     - high
     - The sum is cleared at window open and evaluation starts after 2^k
       samples. A shorter window is invalid.
     - ``readout_exact``, ``top_ro_charge``
   * - R2-4
     - A delayed START cleared a readout NCO in the middle of a window that
       opened after the command was accepted.
     - high
     - A clear that fires while a window is scheduled or open marks that shot
       invalid and is logged.
     - ``readout_exact``, ``top_ro_clear``
   * - R2-5
     - Skew and mode unlocked at END while the last samples were still in the
       skew ring.
     - medium
     - The channel drains for L_DRAIN cycles before it reports its final
       state, and the locks hold until then.
     - ``top_locks``, ``cond_channel``
   * - R2-6
     - Two RDOs in one cycle wrote one result bit from two inputs, so a
       decision used the bit while a window was still open.
     - high
     - The lowest channel owns the bit. The other RDOs are rejected and logged
       without writing it.
     - ``top_ro_arbiter``

4 Review of the channel-boundary change
=======================================

The change that registers every signal crossing a channel boundary (RDO
announced L_ANN cycles ahead, registered arbitration and outcome view,
barrier resolved from registered arrivals) was reviewed in the same way. The
findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - CB-1
     - A delayed START with a readout clear was accepted with input 0 idle,
       and another channel's RDO then opened a window that was 12 cycles in
       when the clear fired. The outcome stayed valid.
     - high
     - The clear is checked again when it fires. A window with its start
       before the clear cycle and its last sample at or after it gets an
       invalid result, logged. A window that starts at or after the clear
       cycle opens on the cleared phase and stays valid.
     - ``top_ro_clear_recheck``, ``top_ro_clear``, ``readout_exact``
   * - CB-2
     - L_RESULT 11 plus L_OUT 20 gave 31 cycles, so a conditional pulse at
       skew 5 missed the 32-cycle target.
     - medium
     - Feedback is L_RESULT plus L_OUT and at most 30 cycles at skew 0.
       L_RESULT stays 10 and L_OUT 19.
     - ``top_latency`` (reads the stage tables of the specification and
       fails unless they add up), ``top_latency_cond``
   * - CB-3
     - A readout reset between an RDO's announcement and its start left the
       bit pending and the input busy for good.
     - medium
     - A readout reset completes every RDO on its input that is announced,
       scheduled or open with an invalid result under its tag, logs
       ``RDO_CUT`` and frees the input.
     - ``top_ro_reset_commit``, ``top_ro_reset_scheduled``, ``meas_unit``
   * - CB-4
     - A stop one cycle before an RDO's start made two channels take the
       default on a bit that never changed, and a stop just after the start
       cut the probe and still gave a valid outcome.
     - medium
     - The announcement commits the RDO. A halt or stop before its pulse ends
       writes the bit invalid under the RDO's tag, logged, with no window or
       an aborted one.
     - ``top_rdo_cut``, ``meas_unit``, ``issue_engine``
   * - CB-5
     - A result exactly at the deadline had two expected outcomes, because the
       decision was described both in the start cycle and one cycle earlier.
     - low
     - One rule: an instruction starting in *S* decides on the outcome
       register of cycle *S*, which the view register holds in *S* - 1.
     - ``top_ro_deadline`` (usable in the start cycle is used, one cycle
       later is late)

5 Findings on the RTL
=====================

The RTL was read as it would be before tape-out. The findings and their fixes
are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RTL-1
     - Three paths crossed the die in one cycle through logic at both ends:
       the RDO announcement through the arbiter into every channel's
       decision, the barrier release computed from eight arrivals, and the
       envelope line address into the copy macros at the top level.
     - high
     - RDOs are announced from a flop L_ANN = 3 cycles ahead, arbitration is
       registered and the outcome view is a register in the measurement unit.
       The barrier works on registered arrivals and releases through a flop
       (L_BAR 7). Each channel holds its own envelope copy and descriptor
       table. L_START, L_SYNC and L_SWAP grew to 15, 5 and 9 cycles.
     - ``top_latency``, ``top_ro_deadline``, ``top_bar_masks``,
       ``top_bar_timeout``, ``top_random``, ``top_random_ro``,
       ``issue_engine``, ``meas_unit``. The boundary paths are not timed yet,
       because ``make synth`` has not completed on this RTL.
   * - RTL-2
     - A flat synthesis of about 3.7 million cells does not fit the machine.
     - high
     - ``make synth`` synthesizes ``kq_channel`` once, the top level with the
       channels as black boxes, and times the linked netlist.
     - ``make synth``, not yet completed on the current RTL
   * - RTL-3
     - The IIR state had no fraction bits, so a bias-tee correction with a
       4,096-sample time constant kept a 5.8 % tilt.
     - high
     - The state carries 32 fraction bits and the decay is a 22-bit
       coefficient, for time constants of 64 to 2^20 samples. The
       specification derives a tolerance of 0.53125 LSB against a
       double-precision filter.
     - ``condchain_scipy`` (every sample against ``lfilter`` at both ends of
       the range), ``condchain_exact``, ``top_dac_lfilter``
   * - RTL-4
     - The measurement unit logged one event per cycle and the trigger one
       glitch per cycle, so simultaneous events vanished without reaching the
       drop counter.
     - medium
     - The error log has one pending lane per event kind and channel (28
       lanes). Every event makes a record or is counted by the drop counter.
     - ``periph_errlog``, ``periph_trigger``, ``meas_unit``
   * - RTL-5
     - Two valid results with the same value on one bit in one cycle, one of
       them stale, made the statistics add the stale one's sums.
     - medium
     - The statistics keep each bit's tag and add only the result written
       under it.
     - ``stats_model`` (stale case), ``top_stats_stale``
   * - RTL-6
     - The NCO spur figure was taken on the NCO testbench through a formula,
       not at the DAC ports.
     - medium
     - The spur is also measured on 64K-sample captures of ``dac_i_o`` and
       ``dac_q_o`` over all 50 frequencies, at identity and with real
       coefficients.
     - ``top_dac_spur``
   * - RTL-7
     - The register offsets of several blocks were defined inside their units,
       so the software header could not be checked against them.
     - low
     - Every register map lives in ``kq_pkg`` and the header check covers all
       of it.
     - ``sw_header``
   * - RTL-8
     - The test of the readout and measurement register resets was named
       ``unbuilt``.
     - low
     - Renamed after what it checks.
     - ``top_ro_meas_regs``
   * - RTL-9
     - The covering column named tests not written yet for DR-11 and R2-2 and
       an unmeasured slew loop for DR-13.
     - low
     - The column follows the tests and runs as they land.
     - this table
   * - RTL-10
     - The default register reached every channel's decision through the
       register write mux in the same cycle as the write, a fourth path
       across the die.
     - medium
     - The default bits leave the measurement unit from the register's own
       flop, so a DEFAULT write reaches the decisions one cycle after the
       register.
     - ``meas_unit``
   * - RTL-11
     - A partial write to the descriptor table whose read half reached the
       copies before a START and whose write half came after it was still
       written, up to two cycles after the first decode of the run had read
       the old entry. The run mixed old and new descriptors while BRESP was
       OKAY. The envelope memory let such write halves through in the same
       way.
     - high
     - The copies judge the write half of a read-modify-write against the
       envelope lock like any other write and drop it with SLVERR
       (``MEM_LOCKED``). The specification gives the cycle rule from the
       START and the AXI4 beats.
     - ``env_engine`` (whole-line writes and write halves to both memories
       swept cycle by cycle across a prime, all eight copies compared in
       every cycle of the lock) and the bound checker of ``kq_env_mem``. No
       top-level test places a write across a START yet.
   * - RTL-12
     - The specification said that coefficient writes take effect at once,
       so no DAC cycle was given for a write during a pulse and the
       top-level model accepted a shift of -1 to +2 cycles.
     - low
     - The specification gives the first DAC cycle per class (*C* + 12 for
       the matrix and offsets, *C* + 10 for the FIR and *C* + 7 for the IIR at
       skew 0). Every class already switched whole between two samples, so
       the RTL is unchanged.
     - ``cond_cond`` (coefficient sets changed at random cycles while
       samples flow, each class checked in its own cycle) and
       ``cond_ch_regs``. The top-level model still
       accepts the shift.
   * - RTL-13
     - The channel index was a parameter, so the one channel netlist that
       ``make synth`` links into all eight slots decoded a barrier on
       channels 1 to 7 against the mask bit of channel 0, and every slot
       held the responding envelope copy.
     - high
     - The index is a constant input of the channel (``channel_index``),
       tied at ``kq_top`` and by the netlist link to each slot's number.
       Every envelope copy is built as a responder and the channel masks the
       response of all but copy 0. The strap needs no flop.
     - ``fetch_decode``, ``issue_engine``, ``cond_channel``,
       ``top_bar_masks``, ``top_bar_timeout``, ``top_random``,
       ``top_random_ro``, ``top_latency``
   * - RTL-14
     - After reset, the AXI4-Lite BRESP, RRESP and RDATA and the AXI4 slave
       BID, BRESP, RID, RDATA, RRESP and RLAST stayed unknown until their
       first load, so a netlist started from unknown values failed the reset
       check.
     - medium
     - These output flops are reset to OKAY, zero and LAST low. The barrier
       and RDO payload flops of the issue engine and the barrier were already
       reset and needed no change.
     - ``top_reset_ports``, ``top_reset_traffic``, ``host_regs``,
       ``host_mem_port``, ``top_random``, and ``make gate`` on the top level
       with channel 0 (0 of 35 outputs unknown after reset).
   * - RTL-15
     - A MODE write that entered host-update mode in cycles *S* - 2 to *S* - 1
       of an accepted RDO was taken, because the lock saw only the busy window
       from *S*. The RDO then ran into an invalid shot with no log record.
     - medium
     - The arbitration marks each accepted RDO on its input from *S* - 2 to
       *S*, and MODE is locked while the mark or the busy window is set, so
       the write is refused (``REG_LOCKED``) and the RDO runs normally.
     - ``meas_update_lock`` (every write cycle from *S* - 6 to *W* + 2),
       ``meas_unit``, the ``kq_rdo_arb`` proof
   * - RTL-16
     - The specification left four capture cases open: the numbering of
       record tags, SI and SQ of a charge-sensing record, whether the invalid
       write of a rejected or cancelled RDO makes a record, and which of a cut
       and a readout reset logs an RDO hit by both. A charge-sensing result
       carried the integrator sums of an earlier reflectometry window into its
       capture record and into the statistics sums.
     - medium
     - A charge-sensing result carries zero sums. Sections 5.4 and 9.4 fix the
       tag count per bit, the records made by ended and never-run RDOs, the
       sums of an ended window and the first cancellation as the one that
       logs.
     - ``readout_exact`` (charge sums compared), ``readout_end`` (ended
       windows), ``meas_unit`` (tags), ``top_rdo_cut``,
       ``top_ro_reset_commit``, ``top_cap_cut``
   * - RTL-17
     - A channel that arrived at a barrier in the cycle its failed flag rose
       still counted as present, so its group could be released in the same
       cycle in which its members were told of the halted member. The issue
       engine gives the halt priority, so the case did not show at the top
       level.
     - medium
     - A member counts as present only while it is up, whether it is waiting
       or has just arrived, so the group is released whole or stranded.
     - ``issue_engine``, ``top_bar_masks``, ``top_bar_timeout`` and the
       barrier proof, which still assumes that no channel arrives and halts
       in the same cycle, so no run places the case itself.
   * - RTL-18
     - A capture reset set WPTR to zero and left RPTR where it was, so the
       ring counted the bytes from RPTR to the ring end as unread. A host
       that read from RPTR to WPTR after the reset took stale records as new
       ones, and records after the reset were dropped for a lack of room
       while RPTR stood just above zero.
     - medium
     - The drain end of a capture reset clears RPTR in the cycle it clears
       WPTR, so both read zero from cycle *D* + 1, and the admission counts
       the ring as empty from cycle *D* + 2. An error stop keeps both
       pointers. Section 9.4 gives the cycles.
     - ``capture_drain`` (reset with RPTR at 0x20 and WPTR at 0xc0, one
       result per cycle across the drain end), ``capture_exact``, the rule
       checker of ``kq_capture`` and the ``kq_cap_admit`` proof. No
       top-level test places a capture reset with RPTR off zero yet.
   * - RTL-19
     - The issue engine held a halt on an empty instruction queue at a
       decision (code QUEUE_UNDERRUN) that no program could reach, so four
       cover points stayed unhit and the halt path was logic that never ran.
     - low
     - The halt path and its code use are removed, and code 0x07 stays
       reserved. The queue is shown never to be empty at a decision.
     - the ``kq_fetch_supply`` and ``kq_issue_queue`` proofs, the
       ``a_take_not_empty`` assertion of the issue checker in every
       simulation, ``issue_engine``
   * - RTL-20
     - The register port answered a read refused by its target with SLVERR,
       but no target refuses a read, so two cover points stayed unhit.
     - low
     - A target's refusal counts for writes only, so a read is answered OKAY
       or DECERR. The host checker asserts that targets refuse writes only.
     - the ``kq_host_regs`` proof, ``host_regs``, ``top_regs``, ``top_locks``
   * - RTL-21
     - A readout reset that ended a window before it opened gave that window
       a first mark without a sample, a few cycles after the last sample of
       the window before. The integrators cleared their sums on it and the
       stage 1 and tail settings moved on, while the result of the window
       before was still in the result pipeline. That result then carried zero
       sums into the statistics and its capture record, and with the reset one
       to three cycles after its last sample, the other RDO's bit and tag.
     - high
     - The integrators clear and the settings move on only with a first
       sample. The result of a window ended before it opened takes zero sums
       and its own bit and tag from a register of its own.
     - ``top_cap_window_edges`` (a reset in every cycle before such a window
       opens, right after the window before), ``readout_end``,
       ``readout_exact``, ``top_random_ro`` seed 142 of a run of seeds 100 to
       163
   * - RTL-22
     - With the log FIFO full and lanes waiting, a LOG_INFO pop moved no
       record in its own cycle, so the waiting lane stayed full one cycle
       longer and its next event was counted as a drop. The FIFO also
       refused a push while full even with a pop in the same cycle.
     - medium
     - The shared FIFO takes a push while full when a pop frees the head in
       the same cycle. The log arbiter searches the occupied lanes
       regardless of room and grants when the FIFO is not full or is popped.
     - ``top_log_pop_push``, ``periph_errlog``, ``common_fifo``, the
       ``kq_fifo`` proof
   * - RTL-23
     - A capture reset accepted while a record's payload was still being
       written into the FIFO kept the drain open one cycle longer, so the
       record completing two cycles after the true drain end was dropped.
     - medium
     - The drain ends on the AXI4 handshakes alone. The staged payload is
       discarded by the flush at the drain end.
     - ``top_cap_drain_payload``, ``capture_drain``, the ``kq_cap_admit``
       proof
   * - RTL-24
     - A BEACON waiting on DOWN was still sent after the follower left
       LOCKED, and an ECHO_REQ waiting on UP after the chip became master,
       when the change came between the interval point and the frame's start.
     - medium
     - The lock unit drops the waiting frame in the cycle before any lock
       loss or change to master. A frame already started is sent whole.
     - ``top_link_beacon_drop``, ``top_link_echo_drop``,
       ``top_link_beacon_wait``, ``link_unit``, ``link_port``, the
       ``kq_link_tx`` proof
   * - RTL-25
     - The capture master's BREADY came from a flop, so it was high in the
       first cycle of a reset and low in the first cycle after it.
     - medium
     - BREADY equals the port gate of RTL-28 and has no flop of its own. The
       testbench checks every handshake output in every cycle in which the
       ports are closed, the first included, and BREADY in every other cycle.
     - ``top_reset_ports``, ``top_reset_handshakes``, ``top_reset_widths``,
       ``capture_exact``
   * - RTL-26
     - The bound checker of the capture ring room compared a room counted
       against RPTR two cycles old with the current RPTR, so a legal RPTR
       write ahead of WPTR stopped the simulation.
     - low
     - Both ring checkers count with RPTR as the admission does, and the
       proof lets RPTR take any value in any cycle.
     - ``top_cap_rptr_ahead``, ``capture_exact``, the ``kq_cap_admit`` proof
   * - RTL-27
     - Bound checkers that compared a signal with its ``$past`` value failed
       in the first cycle after a reset of exactly one cycle, because the past
       value came from before the reset.
     - low
     - Every such property treats a cycle after reset as idle, checked on
       the readout, charge-sensing, envelope host and envelope memory
       checkers. The other checkers were read for the same pattern.
     - ``top_reset_window``, ``top_reset_widths``
   * - RTL-28
     - ``rst_n`` went straight from the pin to every flop and to the AXI
       handshake gates. The timing of the linked netlist left it out as a
       false path, so no run built or timed its distribution.
     - high
     - ``kq_reset_tree``, a layout unit of its own, registers ``rst_n`` at
       the pin and again in one flop per unit (21 leaves), so every unit is
       reset L_RESET = 2 cycles after the pin. The units run on in those
       cycles while a master in its own reset has dropped its valids. The
       port gate therefore closes both halves of every AXI handshake, the
       readies and valids out and in, from the first cycle in which ``rst_n``
       is low until the units are out of reset, and a unit whose ready flop
       is still set takes no transfer that the master did not see. The bound
       checkers of the register and memory ports accept a broken handshake
       only when the unit's own reset follows it L_RESET cycles later, and the
       top-level and chain testbenches hold every checker off until the
       first reset reaches the units. ``make synth`` times the pin to the
       tree's flops, the pin flop to the leaf flops, and the pin and the
       tree's flops through the port gates in the linked netlist. It leaves
       out only the leaf nets, which have no buffer tree before placement.
       The layout of each unit times its leaf net from its ``rst_n`` port,
       whose input budget of 1,000 ps stands for the leaf flop and the route
       to the unit, and the layout of the tree holds each leaf output to
       500 ps, which leaves 500 ps for that route.
     - ``top_reset_handshakes`` (every VALID and READY input high while
       ``rst_n`` is low, in resets of one to three cycles with bursts and
       accesses in flight), ``top_reset_widths``, ``top_reset_window``,
       ``top_reset``, ``top_reset_release``, ``top_reset_inflight``,
       ``top_reset_first``, ``chain_reset_middle``. The layout of
       ``kq_reset_tree`` (``make pnr PNR_UNIT=kq_reset_tree``) passes with
       setup slack +290.8 and +404.4 ps and hold slack +36.8 and +44.5 ps at
       WC and BC. ``make synth`` gives +921.0 ps as the worst slack of the
       2,906 endpoints reached from the pin and the tree's flops
       (``rst_n`` to ``s_axil_arready``). The route from a leaf flop to its
       unit is covered by the two budgets alone, because no layout of the
       whole chip exists.
   * - RTL-29
     - The capture admission took its ring room from the allocation and RPTR
       of cycle *t* - 2 and subtracted the records admitted since. An RPTR
       written between the allocations of *t* - 2 and *t* wrapped that
       difference to a full ring, so a record that the ring rule admits was
       dropped, counted and logged. After a SIZE write the room kept the old
       size for two cycles, so a record could be admitted over what the new
       size counts as unread, and the ring checkers stopped a legal run.
     - medium
     - The room of cycle *t* is that of the allocation of *t* against RPTR of
       *t* - 2, modulo the ring size of *t*. It is computed a cycle ahead for
       every count that cycle *t* - 1 can admit, and that count selects one.
       The rule checker keeps a whole slot free for an RPTR that is not on a
       record boundary, as the design does.
     - ``top_cap_rptr_near``, ``top_cap_size_held``, ``top_cap_size_admit``,
       ``capture_exact``, the ``kq_cap_admit`` proof (SIZE changed in any
       cycle, the room asserted exact)
   * - RTL-30
     - BASE and SIZE were locked only while a capture enable was set. A CTRL
       write that cleared the enables could be judged idle in the cycle in
       which an integrated record was admitted, and a BASE or SIZE write
       before that record was planned sent it to the new base, or outside a
       smaller ring.
     - medium
     - BASE and SIZE are locked until the engine is idle, whatever the
       enables. A bound checker requires every burst address to lie in the
       ring of BASE and SIZE.
     - ``top_cap_lock_idle``

6 Findings on the chip link
===========================

The link plan was worked through on a chain of a master and two followers.
The findings and the rules that fix them are listed below. The chain tests
run three ``kq_top`` instances joined through a wire model, as the Kembs-QCU
Test Plan describes in section 2.3.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - LK-1
     - With periodic triggers, a TRIGGER frame lost by a bit error on the last
       hop left that chip's SYNC waiting, and it resumed on the next trigger,
       one period behind the other chips. A late valid drop and a restart of
       the middle chip did the same.
     - high
     - Every TRIGGER carries a sequence number and every BEACON the next one.
       A gap, a late or dropped trigger and a lock loss mark the link-sourced
       lines broken, and a SYNC on a broken line halts (``SYNC_BROKEN``)
       until the host clears the mark.
     - ``chain_crc_last``, ``chain_drop_last``, ``chain_restart_middle``,
       ``chain_reset_middle``: every chip resumes in the master's cycle or
       halts, never a period late
   * - LK-2
     - A PHY relock that moved one elastic buffer left the follower's delay
       at its old value, so its time base was off by the move after the
       next alignment.
     - high
     - The receive latency is a port, the echo reply carries the responder's
       latency, and the delay is rebuilt from RTT and both latencies. A
       changed echo result leaves LOCKED, and realignment loads the time that
       the chip already holds.
     - ``chain_relock`` (each of the four receivers relocked with another
       latency, every time base against the master's in every cycle),
       ``chain_slip``
   * - LK-3
     - Edges on every line in one cycle and bursts of TRIGGER commands filled
       the master's DOWN queue, and the last TRIGGER reached the last chip
       after its target, so that chip fired later than the others.
     - high
     - The least L_LINK counts the master's transmit pipeline, L_LINK_WAIT at
       every sending port, the forward path, every hop and the delivery
       margin. The edges of one cycle form one trigger, a trigger without
       room is dropped before it is numbered, and a late one ends in
       ``LINK_LATE`` and a halt.
     - ``chain_least`` (at the least L_LINK of the chain), ``chain_below``
       (one cycle below it), ``chain_late`` (far below it)
   * - LK-4
     - A START accepted one or two cycles before the time-base load was timed
       against the old time base and started at the wrong master cycle.
     - medium
     - The load is taken only on an idle chip. A START accepted in *L* - 2
       or *L* - 1 is refused with ``START_ALIGN``, one in *L* - 3 refuses
       the load, and one in *L* or later is judged against the new time base.
     - ``chain_start_align`` (START in *L* - 3 to *L* + 1 on a follower
       aligning in the chain), ``chain_align_busy``
   * - LK-5
     - A link-sourced line edged every few cycles on the master filled the
       DOWN port with TRIGGER frames, so BEACONs and echo replies starved and
       the followers lost lock.
     - medium
     - TRIGGER frames yield one slot to a waiting ECHO_RSP, ECHO_REQ or
       BEACON after each TRIGGER, and the master queue holds two frames.
       Excess triggers are dropped at the master and logged
       (``LINK_TX_FULL``).
     - ``chain_edge_storm`` (lock held on every follower, drops counted and
       logged, sequence numbers equal on every chip)
   * - LK-6
     - A LOCKED follower handled a TRIGGER whose event cycle was also that of
       a fall of UP valid, a restart, a BEACON timeout or a change to
       follower as LOCKED: it sent the frame on DOWN and fired it. A BEACON
       in such a cycle was still checked for a gap, and an echo reply in the
       cycle of a fall of valid could take a delay.
     - medium
     - Every UP frame is judged with the state after the change of its
       event cycle, as section 12.10 of the specification gives.
     - ``top_link_trigger_lost``, ``top_random_link_down_trigger``,
       ``link_unit``
