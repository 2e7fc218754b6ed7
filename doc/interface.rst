=========================
Kembs-QCU Interface
=========================

1 Ports
=======

``kq_top`` has flat ports only. Every output is driven from a flop, except
the ready and valid outputs of the three AXI ports. These pass the port gate,
an AND with ``rst_n`` and a flop of the reset tree, so that they are low from
the first cycle in which ``rst_n`` is low until the units are out of reset
(specification section 11). ``m_axi_bready`` is the port gate itself, and
``s_axil_arready`` also drops in a cycle in which a write is waiting, so that
the write goes first. The valid and ready inputs of the three ports pass the
same gate before they reach the units. The clock, reset, converter and
trigger ports are listed below.

==================  =====  ====================  =========================================================
Port                Dir    Width                 Description
==================  =====  ====================  =========================================================
``clk``             in     1                     clock, 320 MHz
``rst_n``           in     1                     synchronous reset, active low, L_RESET cycles to the units
``dac_i_o``         out    [7:0][3:0][15:0]      I samples, channel, lane, signed
``dac_q_o``         out    [7:0][3:0][15:0]      Q samples, channel, lane, signed
``adc_data_i``      in     [1:0][1:0][15:0]      ADC samples, input, lane, signed
``adc_oor_i``       in     [1:0]                 out-of-range flag per input, per cycle
``trig_i``          in     [3:0]                 trigger lines, asynchronous
``irq_o``           out    1                     interrupt, active high, level
==================  =====  ====================  =========================================================

The chip link has two ports, UP and DOWN, with the signals below
(specification section 12). Each transmit word is driven from a flop in every
cycle, and every input is registered before it is used.

==========================  =====  =====  =====================================================================
Port                        Dir    Width  Description
==========================  =====  =====  =====================================================================
``link_up_tx_o``            out    16     UP transmit word
``link_up_rx_i``            in     16     UP receive word
``link_up_rx_valid_i``      in     1      UP receive word valid, low while the PHY has no lock
``link_up_rx_latency_i``    in     8      UP receive latency in cycles, can change by one with a slip while valid
``link_down_tx_o``          out    16     DOWN transmit word
``link_down_rx_i``          in     16     DOWN receive word
``link_down_rx_valid_i``    in     1      DOWN receive word valid
``link_down_rx_latency_i``  in     8      DOWN receive latency in cycles, can change by one with a slip while valid
==========================  =====  =====  =====================================================================

Lane 0 of a DAC or ADC port holds the earliest sample of the cycle.

The response fields of the AXI4-Lite and AXI4 slave ports are reset with
their units. From then on they read OKAY, with zero data and ID and RLAST
low, until the first response.

1.1 AXI4-Lite slave
-------------------

The register port follows AXI4-Lite with the signals below. AWPROT and ARPROT
are not present.

==================  =====  ======  ==============================================
Port                Dir    Width   Description
==================  =====  ======  ==============================================
``s_axil_awaddr``   in     16      write address, bits 1:0 ignored
``s_axil_awvalid``  in     1
``s_axil_awready``  out    1
``s_axil_wdata``    in     32
``s_axil_wstrb``    in     4       must be all ones
``s_axil_wvalid``   in     1
``s_axil_wready``   out    1
``s_axil_bresp``    out    2       OKAY, SLVERR or DECERR
``s_axil_bvalid``   out    1
``s_axil_bready``   in     1
``s_axil_araddr``   in     16      read address, bits 1:0 ignored
``s_axil_arvalid``  in     1
``s_axil_arready``  out    1
``s_axil_rdata``    out    32
``s_axil_rresp``    out    2       OKAY or DECERR
``s_axil_rvalid``   out    1
``s_axil_rready``   in     1
==================  =====  ======  ==============================================

The port handles one access at a time. It asserts AWREADY and WREADY together,
in a cycle in which both AWVALID and WVALID are high, so a write is accepted in
one cycle *C* and takes effect in cycle *C* + L_REG. A read is accepted in its
AR handshake cycle *C* and samples the register in cycle *C* + 1. When a
write and a read are both waiting, the write is accepted first, so the read
returns the written value. No new access is accepted until the previous
response has been taken. A write whose WSTRB is not all ones completes with
SLVERR, changes nothing and is logged (``REG_VALUE``). An address that no
register decodes completes with DECERR. A read is never refused, so RRESP is
OKAY or DECERR.

1.2 AXI4 slave
--------------

The memory port follows AXI4 with the signals below. The optional signals
(lock, cache, prot, QoS, region, user) are not present.

==================  =====  ======  ==============================================
Port                Dir    Width   Description
==================  =====  ======  ==============================================
``s_axi_awid``      in     4
``s_axi_awaddr``    in     20
``s_axi_awlen``     in     8
``s_axi_awsize``    in     3       at most 3 (8 bytes)
``s_axi_awburst``   in     2       FIXED or INCR
``s_axi_awvalid``   in     1
``s_axi_awready``   out    1
``s_axi_wdata``     in     64
``s_axi_wstrb``     in     8
``s_axi_wlast``     in     1
``s_axi_wvalid``    in     1
``s_axi_wready``    out    1
``s_axi_bid``       out    4
``s_axi_bresp``     out    2
``s_axi_bvalid``    out    1
``s_axi_bready``    in     1
``s_axi_arid``      in     4
``s_axi_araddr``    in     20
``s_axi_arlen``     in     8
``s_axi_arsize``    in     3
``s_axi_arburst``   in     2
``s_axi_arvalid``   in     1
``s_axi_arready``   out    1
``s_axi_rid``       out    4
``s_axi_rdata``     out    64
``s_axi_rresp``     out    2
``s_axi_rlast``     out    1
``s_axi_rvalid``    out    1
``s_axi_rready``    in     1
==================  =====  ======  ==============================================

The port accepts up to four write and four read bursts before their responses
are taken. Writes are carried out in AW order and reads in AR order, and
responses return in the same order with the burst's ID. Each beat is decoded
on its own address. INCR bursts advance by 2^AWSIZE bytes, FIXED bursts repeat
the address. A WRAP burst, or a size above 3, completes with SLVERR for every
beat and is logged (``MEM_BURST``). Bytes whose WSTRB bit is clear are not
changed. A read returns the whole 64-bit word that holds the address.

A write response is sent only after every beat of the burst has reached its
memory. BRESP is the worst response of its beats (DECERR above SLVERR above
OKAY). A beat that is refused by an access rule (specification section 9.2) is
not written and gives SLVERR. A beat to an unmapped address gives DECERR and is
not logged. RRESP is given per beat, and a refused read beat returns zero.

1.3 AXI4 master
---------------

The capture port is a write-only AXI4 master with the signals below. AWCACHE
is 0011 and AWPROT is 000. BREADY is high whenever the port gate is open.

==================  =====  ======  ==============================================
Port                Dir    Width   Description
==================  =====  ======  ==============================================
``m_axi_awid``      out    4
``m_axi_awaddr``    out    40
``m_axi_awlen``     out    8
``m_axi_awsize``    out    3       always 4 (16 bytes)
``m_axi_awburst``   out    2       always INCR
``m_axi_awcache``   out    4
``m_axi_awprot``    out    3
``m_axi_awvalid``   out    1
``m_axi_awready``   in     1
``m_axi_wdata``     out    128
``m_axi_wstrb``     out    16
``m_axi_wlast``     out    1
``m_axi_wvalid``    out    1
``m_axi_wready``    in     1
``m_axi_bid``       in     4
``m_axi_bresp``     in     2
``m_axi_bvalid``    in     1
``m_axi_bready``    out    1
==================  =====  ======  ==============================================

2 Memory map
============

The memories are mapped on the AXI4 slave as listed below. Each 64-bit word is
little-endian. Every address not listed completes with DECERR.

================================  ============================  ==================================
Address                           Memory                        Layout
================================  ============================  ==================================
0x00000 + 0x4000 c + 0x2000 b     program bank b of channel c   instruction a at byte offset 8 a
0x20000 to 0x27fff                envelope memory               sample x at byte offset 2 x
0x28000 to 0x281ff                descriptor table              entry i at byte offset 8 i
0x30000 to 0x31fff                weights, input 0              sample x at byte offset 2 x
0x32000 to 0x33fff                weights, input 1              sample x at byte offset 2 x
================================  ============================  ==================================

A descriptor entry holds the fields below. Entry 0 reads as zero and a write
to it has no effect.

=======  ========  ==============================================================
Bits     Field     Description
=======  ========  ==============================================================
13:0     start     first sample address
30:16    length    number of samples, 1 to 16,384
35:32    stretch   stretch minus one (0 selects 1, 15 selects 16)
=======  ========  ==============================================================

All other descriptor bits read as zero.

3 Registers
===========

Registers are 32 bits wide on the AXI4-Lite port. Bits not listed read as zero
and are ignored on write. The access types are RW (read and write), RO (read
only, writes ignored), WO (write only, reads zero), W1C (write one to clear)
and WC (any write clears). A write accepted in cycle *C* clears a WC counter in
cycle *C* + 1, and the chip link's CRC_ERRORS and DROPS in cycle *C* + 2.
Section 4 gives the order of a clear and an increment in the same cycle.

Every block base and register offset below is a named constant of
``kq_pkg``, and the units decode their windows with those names. The field
positions that software uses are kept there too.
The software header ``sw/kq_regs.h`` holds the same map, and the header check
(``python3 sw/check_regs.py``) fails unless every define of the header equals
its package constant and every constant of the package register and memory
maps has a define.

3.1 Global block (0x0000)
-------------------------

The global block identifies the design.

=======  ==========  ======  ============  =========================================
Offset   Name        Access  Reset         Description
=======  ==========  ======  ============  =========================================
0x00     ID          RO      0x4b514355    block identifier
0x04     VERSION     RO      0x00010000    register map version
0x08     SCRATCH     RW      0             free for software
=======  ==========  ======  ============  =========================================

3.2 Time base and run control (0x0100)
--------------------------------------

These registers read the time base and start the channels.

=======  ==============  ======  ======  ==========================================================
Offset   Name            Access  Reset   Description
=======  ==============  ======  ======  ==========================================================
0x00     TIME_LO         RO      0       time base bits 31:0, also latches bits 47:32 for TIME_HI
0x04     TIME_HI         RO      0       bits 15:0 hold the latched bits 47:32
0x08     START_TIME_LO   RW      0       absolute start time bits 31:0
0x0c     START_TIME_HI   RW      0       bits 15:0 hold start time bits 47:32
0x10     START           WO      0       start command, fields below
0x18     SUMMARY         RO      0       7:0 busy, 15:8 halted, 23:16 done, 31:24 stopped
=======  ==============  ======  ======  ==========================================================

The START command has the fields below.

=======  ==========  ============================================================
Bits     Field       Description
=======  ==========  ============================================================
7:0      channels    channels to start
8        absolute    1 starts at START_TIME, 0 starts L_START after the command
9        clear       clear the frames of the selected channels
13:12    ro_clear    readout NCOs to clear
=======  ==========  ============================================================

3.3 Triggers (0x0200)
---------------------

Each trigger *n* (0 to 3) has a filter width and a glitch counter.

=============  ============  ======  ======  ==================================================
Offset         Name          Access  Reset   Description
=============  ============  ======  ======  ==================================================
0x00 + 4 n     WIDTH_n       RW      1       7:0 filter width W, 0 acts as 1, locked in SYNC
0x10 + 4 n     GLITCH_n      WC      0       rejected level changes, saturating
0x20           LEVEL         RO      0       3:0 filtered trigger levels
0x24           SOURCE        RW      0       3:0 one bit per line, 1 selects the chip link
0x28           BROKEN        W1C     0       3:0 lines marked broken by the chip link
=============  ============  ======  ======  ==================================================

A SOURCE write that changes the source of a line on which a channel waits
completes with SLVERR, changes nothing and is logged (``REG_LOCKED``), as a
WIDTH write does.

3.4 Error log and interrupt (0x0300)
------------------------------------

The log is read one record at a time. LOG_TIME_LO and LOG_TIME_HI show the
oldest record, and a read of LOG_INFO returns its remaining fields and removes
it. LOG_TIME_LO, LOG_TIME_HI and LOG_INFO read zero while the log holds no
record.

=======  ============  ======  ======  ==========================================================
Offset   Name          Access  Reset   Description
=======  ============  ======  ======  ==========================================================
0x00     LOG_STATUS    RO      0       4:0 number of records held (0 to 16)
0x04     LOG_TIME_LO   RO      0       time of the oldest record, bits 31:0
0x08     LOG_TIME_HI   RO      0       15:0 time of the oldest record, bits 47:32
0x0c     LOG_INFO      RO      0       15:0 detail, 23:16 code, 28:24 source, 31 valid; pops
0x10     LOG_DROPS     WC      0       events lost to a full source slot, saturating
0x14     LOG_STICKY    W1C     0       16:0 one flag per source that reported any event
0x18     IRQ_STATUS    W1C     0       causes, below
0x1c     IRQ_ENABLE    RW      0       one enable per cause
=======  ============  ======  ======  ==========================================================

The interrupt causes are listed below. ``irq_o`` in cycle *t* is the OR of the
causes of IRQ_STATUS in cycle *t* - 1 that IRQ_ENABLE enables in that cycle.
An IRQ_ENABLE write accepted in cycle *C* counts from cycle *C* + 2, so it acts
on ``irq_o`` from *C* + L_REG.

=====  ==================  ======================================================
Bit    Cause               Set when
=====  ==================  ======================================================
0      log                 the log holds a record (follows the log, not W1C)
1      halted              the cycle after a channel enters HALTED
2      done                the cycle after a channel enters DONE
3      capture threshold   the ring holds at least THRESHOLD bytes (follows)
4      capture overflow    a capture record was dropped
5      capture error       capture stopped on a write error
=====  ==================  ======================================================

A channel that stops issuing in cycle *H* enters HALTED or DONE in
*H* + L_DRAIN (specification section 4.1), so causes 1 and 2 are set in
*H* + L_DRAIN + 1. The cycles in which causes 3 to 5 are set and cleared are
given in section 9.4.5 of the specification.

3.5 Envelope (0x0400)
---------------------

=======  ==========  ======  ======  ==================================================
Offset   Name        Access  Reset   Description
=======  ==========  ======  ======  ==================================================
0x00     ENV_COUNT   RW      0       5:0 highest valid envelope ID, locked while busy
=======  ==========  ======  ======  ==================================================

3.6 Chip link (0x0500)
----------------------

The chip link has the registers below (specification section 12). The
intervals, timeout and latency are in cycles.

=======  ===============  ======  ======  ===========================================================
Offset   Name             Access  Reset   Description
=======  ===============  ======  ======  ===========================================================
0x00     CTRL             RW      0       0 follower (0 master), 1 stop busy channels on lock loss
0x04     CMD              WO      0       0 restart
0x08     TRIGGER          WO      0       3:0 lines of a link trigger (master only)
0x0c     STATUS           RO      3       1:0 state, 2 odd, 3 UP valid, 4 DOWN valid,
                                          10:8 queued events, 23:16 trigger sequence number
0x10     DELAY            RO      0       15:0 delay *D*, 31:16 RTT it was taken from
0x14     RX_LATENCY       RO      0       7:0 *r_up*, 15:8 *r_down* of the result *D* was taken from
0x18     TRIM             RW      0       7:0 signed trim added to *D*
0x1c     TRIG_LATENCY     RW      256     15:0 L_LINK, at least L_LINK_MIN
0x20     BEACON_INTERVAL  RW      0       15:0 0 (no BEACON) or 256 to 65535
0x24     BEACON_TIMEOUT   RW      4096    15:0 cycles without a good BEACON, 1 to 65535
0x28     ECHO_INTERVAL    RW      1024    15:0 256 to 65535
0x2c     ECHO_COUNT       RW      4       3:0 equal echo results in a row before the delay is taken
0x30     CRC_ERRORS       WC      0       15:0 UP, 31:16 DOWN frames with a bad CRC, saturating
0x34     DROPS            WC      0       triggers dropped on this chip, saturating
=======  ===============  ======  ======  ===========================================================

A write of a value outside the range given above completes with SLVERR,
changes nothing and is logged (``REG_VALUE``). The STATUS sequence number is
the number of the next TRIGGER the master sends, or the number a follower
expects next. A follower's number is free until it enters LOCKED. DROPS
counts every ``LINK_LATE``, ``LINK_UNLOCKED``, ``LINK_EVENT_FULL`` and
``LINK_TX_FULL`` event. A register access is never
refused by a link state, and a CTRL write that changes the role acts as the
restart command (specification section 12.11).

3.7 Channels (0x1000 + 0x100 c)
-------------------------------

Each channel *c* has the registers below.

=======  ==========  ======  ============  ====================================================
Offset   Name        Access  Reset         Description
=======  ==========  ======  ============  ====================================================
0x00     CTRL        RW      0             0 mode (0 RF, 1 DC), 1 active bank select
0x04     CMD         WO      0             0 stop, 1 arm swap, 2 disarm swap
0x08     STATUS      RO      0             fields below
0x0c     SKEW        RW      0             7:0 skew in samples
0x10     SLEW        RW      0             15:0 slew rate per sample, 0 for none
0x14     TIMEOUT     RW      0x01000000    default SYNC and BAR timeout, 0 refused
0x18     VIOLATION   W1C     0             0 late, 1 invalid
0x1c     CLIP_I      WC      0             I samples saturated, saturating count
0x20     CLIP_Q      WC      0             Q samples saturated, saturating count
0x24     PC          RO      0             9:0 address of the current instruction
=======  ==========  ======  ============  ====================================================

The feedback rules and the conditioning coefficients follow in the same
window. They can be written at any time and are listed below. The matrix,
offset and FIR values are signed, and two 16-bit values share a register with
the first in bits 15:0. The IIR decays are unsigned with the scale 2^-26 and
the IIR gains signed with the scale 2^-32 (specification section 6.5.1).

=============  ==========  ======  ============  ====================================================
Offset         Name        Access  Reset         Description
=============  ==========  ======  ============  ====================================================
0x40 + 4 f     RULE_f      RW      0             0 enable, 1 polarity, 6:2 bit, 31:16 phase step
0x50 + 4 p     IIR_D1_p    RW      0             21:0 decay D_1[p]
0x60 + 4 m     IIR_B1_m    RW      0             29:0 gain B_1[m]
0x70 + 4 p     IIR_D2_p    RW      0             21:0 decay D_2[p]
0x80 + 4 m     IIR_B2_m    RW      0             29:0 gain B_2[m]
0x90           QMC_I       RW      0x00004000    m11, m12, Q2.14
0x94           QMC_Q       RW      0x40000000    m21, m22, Q2.14
0x98           OFFSET      RW      0             oI, oQ
0xa0 + 4 j     FIR_I_j     RW      j=0: 0x4000   hI[2j], hI[2j+1], Q2.14
0xc0 + 4 j     FIR_Q_j     RW      j=0: 0x4000   hQ[2j], hQ[2j+1], Q2.14
=============  ==========  ======  ============  ====================================================

CTRL is locked while the channel is busy, and its bank select also while a
swap is armed. CTRL bit 1 reads the active bank, also after an END has swapped
the banks. SKEW and SLEW are locked while the channel is busy. A write of
zero to TIMEOUT completes with SLVERR and is logged (``REG_VALUE``). A CMD write
with several bits set acts on each of them. The STATUS fields are listed below.

=======  ============  ============================================================
Bits     Field         Description
=======  ============  ============================================================
2:0      state         channel state (specification section 4.1)
3        bank          active bank
4        armed         a swap is armed
5        ready         the armed swap has completed its drain
15:8     halt_code     code of the last halt, 0 if none since START
25:16    halt_addr     address of the halting instruction, 0 if none since START
=======  ============  ============================================================

3.8 Readout inputs (0x2000 + 0x100 i)
--------------------------------------

Each readout input *i* (0 or 1) has the registers below. Every setting is
locked while the input is busy (specification section 7.1).

=============  ============  ======  ======  ======================================================
Offset         Name          Access  Reset   Description
=============  ============  ======  ======  ======================================================
0x00           MODE          RW      0       0 mode (0 reflectometry, 1 charge sensing), 1 update
0x04           RO_DELAY      RW      4       15:0 window delay, below MIN_RO_DELAY refused
0x08           NCO_FREQ      RW      0       readout NCO increment per sample
0x0c           STATUS        RO      0       0 busy, 1 host-update mode, 2 in reset
0x10           CMD           WO      0       0 readout reset
0x40 + 0x20 s  ROTATION_s    RW      0x7fff  15:0 cosine c, 31:16 sine s, signed Q1.15
0x44 + 0x20 s  THRESHOLD_s   RW      0       signed threshold T
0x48 + 0x20 s  SHIFT_s       RW      0       4:0 input shift h (0 to 16), 12:8 output shift g
0x4c + 0x20 s  WEIGHT_s      RW      0       11:0 weight base
0x50 + 0x20 s  CHARGE_s      RW      0       3:0 filter length k (0 to 8), 8 polarity, 31:16 dwell
=============  ============  ======  ======  ======================================================

MODE is also locked from cycle *S* - 2 of every accepted RDO on the input, so
a write that would enter host-update mode under a committed RDO completes with
SLVERR (``REG_LOCKED``) (specification section 7.5). Values of *h* above 16 and *k* above 8 are refused
(``REG_VALUE``).

3.9 Measurement (0x3000)
------------------------

The measurement unit holds the outcome register and the default values. The
views show the register as delivered to the channels.

=======  ==========  ======  ======  ==================================================
Offset   Name        Access  Reset   Description
=======  ==========  ======  ======  ==================================================
0x00     DEFAULT     RW      0       default value per result bit
0x04     VALID       RO      0       valid flags
0x08     VALUE       RO      0       values
0x0c     INVALID     RO      0       invalid flags
0x10     PENDING     RO      0       pending flags
0x14     STALE       WC      0       stale results dropped, saturating
0x18     REJECTED    WC      0       RDOs rejected, saturating
=======  ==========  ======  ======  ==================================================

The feedback rules sit in the channel windows (section 3.7).

3.10 Statistics (0x3100)
------------------------

The statistics count every delivered result per bit and the joint outcomes of
eight pair correlators. A write to SELECT takes a snapshot of the counters of
one bit, which the following registers read, so a multi-word value is always
consistent. Every counter saturates.

=============  ============  ======  ======  ======================================================
Offset         Name          Access  Reset   Description
=============  ============  ======  ======  ======================================================
0x00           CLEAR         WO      0       0 clears every counter and sum
0x04           SELECT        RW      0       4:0 bit whose counters the snapshot holds
0x08           SHOTS         RO      0       results delivered for the bit
0x0c           ONES          RO      0       results delivered valid with value 1
0x10           INVALIDS      RO      0       results delivered invalid
0x14           SUM_I_LO      RO      0       sum of sum_i over valid shots, bits 31:0
0x18           SUM_I_HI      RO      0       bits 63:32
0x1c           SUM_Q_LO      RO      0       sum of sum_q over valid shots, bits 31:0
0x20           SUM_Q_HI      RO      0       bits 63:32
0x40 + 4 c     PAIR_c        RW      0       4:0 bit a, 12:8 bit b, 16 enable
0x80 + 16 c    JOINT_c_ab    WC      0       count of (a, b) = (0, 0), then (0, 1), (1, 0), (1, 1) at +4, +8, +12
=============  ============  ======  ======  ======================================================

A delivery is counted in the cycle *D* in which the outcome register shows it
(specification section 8.3, stage 10). The sums added for a delivery are those
of the result that the outcome register delivered. When both inputs write one
bit in one cycle, that is the result written under the bit's current tag,
never a stale one. A charge-sensing shot carries zero sums.

A correlator keeps a fresh flag per side, set on every delivery of that bit,
valid or invalid. When both sides are fresh and neither is pending, both flags
clear, and the joint count of the two values is incremented only if both
results are valid. The flags, values and pending flags are taken after the
deliveries of the cycle, so two results delivered in one cycle count once. A
pair with a equal to b counts every valid delivery of its bit as (v, v). A
disabled correlator holds both flags clear and counts nothing.

A request accepted in cycle *C* reaches the statistics in cycle *C* + 1. The
rules for a request and a delivery that meet are listed below.

=====================================  ================================================================
Request reaching the unit in cycle X   Effect on the deliveries of cycle X
=====================================  ================================================================
read of a counter or joint count       returns the value without them
SELECT write                           the snapshot includes them
CLEAR write                            counters, sums and joint counts are cleared first and they
                                       count, and the fresh flags set before X are dropped
PAIR write                             the correlator counts them with its old setting, then starts
                                       from cycle X + 1 with the new setting and both flags clear
=====================================  ================================================================

3.11 Capture (0x4000)
---------------------

The capture registers are listed below (specification section 9.4).

=======  ============  ======  ======  ======================================================
Offset   Name          Access  Reset   Description
=======  ============  ======  ======  ======================================================
0x00     CTRL          RW      0       0 raw input 0, 1 raw input 1, 2 integrated records
0x04     CMD           WO      0       0 capture reset, which also clears the error
                                       stop, 1 clear the error stop
0x08     STATUS        RO      1       0 idle, 1 stopped by an error, 2 overflow seen
0x0c     BASE_LO       RW      0       ring base bits 31:0, aligned to the ring size
0x10     BASE_HI       RW      0       7:0 ring base bits 39:32
0x14     SIZE          RW      12      5:0 log2 of the ring size in bytes, 12 to 32
0x18     WPTR          RO      0       byte offset of the next record
0x1c     RPTR          RW      0       byte offset of the oldest unread record, zero
                                       with WPTR from cycle *D* + 1 of a capture reset
                                       whose drain ends in cycle *D*
0x20     THRESHOLD     RW      0       bytes held that raise the capture threshold cause
0x24     DROPS         WC      0       records dropped, saturating
=======  ============  ======  ======  ======================================================

BASE and SIZE are locked (``REG_LOCKED``) while the engine is not idle, and
CTRL while the engine is not idle and any CTRL enable is set. A SIZE outside 12 to 32 or a base not aligned to
the size is refused (``REG_VALUE``).

4 Requests that meet
====================

The outcomes where two requests meet on one address or resource are listed
below.

=======================================================  ==========================================
Case                                                     Outcome
=======================================================  ==========================================
AXI4-Lite read and write waiting together                the write goes first
AXI4 read and write to one address, both outstanding     order free; the read returns the word
                                                         before or after each write beat, never a
                                                         mix within one beat
swap arm against an AXI4 write to that bank              a beat that reaches the macro port before
                                                         cycle *C* + L_REG of the arm is written
                                                         and the arm waits for it; a later beat
                                                         gets SLVERR
START against an AXI4 envelope or descriptor write       a write, or the write half of a
                                                         read-modify-write, that reaches the copies
                                                         by cycle *C* + L_REG of the START lands in
                                                         every copy, and a later one gets SLVERR
                                                         and changes nothing while the lock is
                                                         held (specification section 9.2)
END in the cycle the arm completes                       the END takes the swap
stop and a halt in one cycle                             the halt is recorded, the channel ends
                                                         HALTED
stop and an END without a swap in one cycle              the channel ends STOPPED
BAR completion and a member's timeout in one cycle       completion wins
two RDOs for one input in one cycle                      the lower channel wins, the other is
                                                         rejected (``RDO_COLLISION``)
RDOs of several channels for one result bit in a cycle   the lowest channel owns the bit, the
                                                         others are rejected
STP and a feedback rule on one frame in one cycle        STP first, then the rule's step is added
counter clear and an increment in one cycle              the clear acts first, then the increment
                                                         counts, so the counter reads 1
read of a counter and an increment in one cycle          the read returns the value before the
                                                         increment
host write to a locked setting                           SLVERR, no change, ``REG_LOCKED`` logged
log pop and a new record in one cycle                    both happen
two events of one log lane while its slot is full        the later one increments LOG_DROPS
simultaneous events of different lanes                   each waits in its own lane and makes a
                                                         record, lanes drained in round-robin order
=======================================================  ==========================================
