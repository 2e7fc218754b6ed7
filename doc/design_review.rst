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
     - ``top_cond_skip`` (DC level held, off RF channel). The offsets of an off
       RF channel are not checked at the top level yet.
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
     - Rotate the full sums, round once, state the 1 LSB bound.
     - ``readout_agreement``, ``top_ro_reflect``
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
     - not written yet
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
     - ``top_dc_slew``, ``env_engine``. The timing of the loop is not
       measured yet (``make synth`` has not finished).
   * - DR-14
     - The FIR alone was about 140,000 cells per channel.
     - medium
     - One FIR leaf per output phase, layout unit by unit.
     - not run (``make pnr`` is not set up)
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
     - not written yet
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
