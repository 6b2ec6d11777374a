..
   ==========================================================================
   interface.rst : ports, registers and ordering rules
   ==========================================================================

=============================
Dwarka-GNSS Interface Summary
=============================

1. Overview
===========

The baseband is one synchronous design on ``clk`` (92.07 MHz) with one
synchronous active-low reset ``rst_n``. Build S has one band (E1/L1) and
build D two (E1/L1 and E5a/L5). The builds differ only in the top-level
parameter ``NUM_BANDS``. Each band has 12 channels. The arithmetic of the
channels and loops is specified in the datapath specification
(``datapath.rst``).

Cycles are counted at rising edges of ``clk``. Cycle ``j`` is the clock period
that follows edge ``j``. An input is sampled at an edge, and a registered
output changes just after an edge. An APB transfer completes at the edge that
samples PREADY high. A transfer completed in cycle ``c`` has PREADY high in
cycle ``c`` and completes at edge ``c + 1``.

2. Ports
========

The top-level ports of ``dwk_top`` are listed below. Band ports are packed
arrays indexed by band.

====================  =====  =====  ==============================================
Port                  Dir    Width  Description
====================  =====  =====  ==============================================
clk                   in     1      Block clock, also the APB clock
rst_n                 in     1      Synchronous reset, active low, acting
                                    two edges late (Section 2.4)
fe_strobe[b]          in     1      Sample strobe of band b
fe_i[b], fe_q[b]      in     4      Two's complement code c for level 2c + 1
paddr                 in     20     APB address (bits 1:0 ignored)
psel, penable         in     1      APB select and enable
pwrite                in     1      APB write
pwdata                in     32     APB write data
pstrb                 in     4      APB byte strobes
pprot                 in     3      APB protection, ignored
prdata                out    32     APB read data
pready                out    1      APB ready
pslverr               out    1      APB error
irq                   out    1      Level interrupt, registered
pps_out               out    1      1 PPS output, registered
epoch_out             out    1      Measurement-epoch strobe, registered
event_in              in     1      Asynchronous event time-mark
====================  =====  =====  ==============================================

2.1 Sample Input
----------------

A tick occurs at edge ``k`` when ``fe_strobe[0]`` is sampled high and the
previous tick was at edge ``k - 3`` or earlier. The codes of every band are
taken at that edge. Cycle ``k`` is the tick cycle of the sample. The nominal
strobe period is three cycles (30.69 Msps). The following cases are errors:

- ``fe_strobe[0]`` high at edge ``k`` with the previous tick at ``k - 1`` or
  ``k - 2``: the strobe is ignored and STROBE_FAULT is set;
- ``fe_strobe[b]`` (``b > 0``) differs from the tick at an edge, that is high
  without a tick or low at a tick: STROBE_SKEW is set and the band's codes
  are still taken at the tick.

The sample count ``t`` of a sample is the number of earlier ticks since reset.
The cycle phase ``p`` of cycle ``j`` is ``j - k`` for the latest tick cycle
``k <= j``, saturating at 15. Before the first tick after reset ``p`` is 15.

2.2 APB
-------

The slave implements AMBA APB4. Registers held in the register unit complete
with no wait state, but for a transfer that meets a reset (Section 2.4).
Forwarded registers (Section 4.3 to 4.5) complete within
32 cycles, and PREADY is then driven in the cycle in which the owning unit
answers. PSLVERR is returned, and the access has no effect, for an unmapped
address (including band 1 in build S), a write to a read-only register, a
locked staging register, a command register (COMMIT, SLEW, EPOCH_CTRL,
PPS_CTRL) written with ``pstrb`` other than 0xF, and the cases named in the
register tables. Reads of unmapped addresses return zero, and a read of a
write-only register (COMMIT, ACQ_CMD, CODE_CLEAR) returns zero without an
error. Every register resets to zero unless its table says otherwise, and
IRQ_ENABLE stores one bit per cause (bits 20:0). Byte strobes are honoured on
every read-write and W1C register, so a W1C write clears only bits of the
bytes it strobes. Bits outside the defined fields of a read-write register are
not stored and read as zero, and those of a command register are ignored. A
read of a register held in the register unit returns its value in the APB
setup cycle. A read of a forwarded register returns its value in the cycle
before PREADY, except CODE_STATUS, which returns the value of the setup cycle.
In build S the band-1 registers of the global block (DUMP_READY_1,
LOCK_LOSS_1) are unmapped.

2.3 Timing Outputs
------------------

``epoch_out`` is high for exactly one cycle, the cycle after the tick cycle of
the epoch sample. ``pps_out`` rises as described in Section 5.2. ``irq`` is
high in the cycle after any bit of ``IRQ_STATUS & IRQ_ENABLE`` is set.

2.4 Reset
---------

``rst_n`` is registered at the port and again once for each unit, and each
unit sees only its own copy. Both stages are held three times and voted, so
an upset in one of their registers changes no copy. The logic therefore acts
on ``rst_n`` two edges late. It behaves exactly as a block whose reset input
at edge ``e`` is ``rst_n`` as sampled at edge ``e - 2``. With ``f`` the first
edge at which ``rst_n`` is sampled low and ``r`` the first edge at which it is
sampled high again, the registers are reset at edges ``f + 2`` to ``r + 1``,
and edge ``r + 2`` is the first edge out of reset. A reset of one edge
(``r = f + 1``) resets the block at edge ``f + 2`` alone. The registers of the
two stages have no reset of their own, so at power-up the outputs are unknown
until the reset has passed them (cycle ``f + 1`` for the APB outputs and
``f + 2`` for the others).

The APB outputs ``pready``, ``pslverr`` and ``prdata`` are low in cycles
``f + 1`` to ``r``. The outputs ``irq``, ``pps_out`` and ``epoch_out`` are low
in cycles ``f + 2`` to ``r + 1``, and then until their next event. Strobes
sampled at edges ``f + 2`` to ``r + 1`` are ignored. The sample count restarts
at 0 with the first tick after reset. Every channel is IDLE, every FIFO is
empty, and the loop state of every channel is cleared. There is one clock
domain, so no part of the block is reset alone. RAM contents are never relied
on after reset.

Activity at edges ``f`` and ``f + 1`` proceeds as usual, and whatever it would
change at edge ``f + 2`` or later is lost to the reset. A tick at edge
``f + 1``, for example, raises no ``epoch_out`` and sets no STROBE_FAULT. The
outcome of a reset that meets activity at the ports is listed below.

==========================================  ======================================
Activity                                    Outcome
==========================================  ======================================
APB transfer completing at edge ``f`` or     Completed as usual. A master that is
``f + 1``                                   reset with the block has dropped PSEL
                                            by then, so PREADY can be high in
                                            cycle ``f`` outside an access phase.
                                            What the transfer wrote is reset at
                                            edge ``f + 2``
APB transfer not completed at edge          Not completed while the logic is in
``f + 1`` or earlier                        reset. A master that is reset with
                                            the block drops it. A master that
                                            holds PSEL and PENABLE through the
                                            reset has it decoded at edge
                                            ``r + 2`` as if set up there, and a
                                            write then takes effect
APB setup at edges ``f + 1`` to ``r + 1``   Decoded at edge ``r + 2`` as if set
                                            up there, so a register of the
                                            register unit completes it at edge
                                            ``r + 3`` and a forwarded register
                                            within 32 cycles of edge ``r + 2``
APB setup at edge ``r + 2``                 Served normally. A forwarded register
                                            reads its reset value, and a code SRAM
                                            window access gets PSLVERR until READY
Sample strobes at edges ``f`` and           Taken as ticks. Their effects at edge
``f + 1``                                   ``f + 2`` or later are lost
Sample strobes at edges ``f + 2`` to        Ignored, with no STROBE_FAULT or
``r + 1``                                   STROBE_SKEW. A strobe sampled at edge
                                            ``r + 2`` is the tick of sample 0
Channels in RUN or ARMED at edge ``f + 2``  IDLE, with no dump and no commit
                                            result. A pending commit is dropped
Acquisition job running or queued at        Dropped with no result and no
edge ``f + 2``                              ACQ_DONE. Both queues are empty and
                                            SNAP_VALID is clear, so a REUSE job
                                            captures a new snapshot
Code SRAM clear                             Started again from word 0. READY is
                                            set from cycle ``r + 4,097``. A
                                            CODE_STATUS read set up in that cycle
                                            is the first to show it. Until then a
                                            start of a memory code is refused
                                            with NOT_READY
==========================================  ======================================

3. Register Map
===============

The address map is divided into the blocks listed below.

====================  ===========================  ================================
Base                  Block                        Served by
====================  ===========================  ================================
0x00000               Global registers             Register unit
0x01000               Time and measurements        dwk_tm (forwarded)
0x02000               Acquisition                  dwk_acq (forwarded)
0x03000               Front-end histograms         dwk_fe (forwarded)
0x04000 + b * 0x100   Code SRAM control of band b  dwk_code (forwarded)
0x10000 + b * 0x4000  Band b                       Register unit and forwarded
0x40000 + b * 0x8000  Code SRAM window of band b   dwk_code (forwarded)
====================  ===========================  ================================

4. Registers
============

4.1 Global Registers
--------------------

The global registers are listed below. Reset values are zero unless stated.

======  ==============  ======  ============================================
Offset  Name            Access  Description
======  ==============  ======  ============================================
0x000   ID              RO      0x44574B47
0x004   CONFIG          RO      [3:0] NUM_BANDS, [11:4] channels per band
0x008   TIME_LO         RO      Sample count ``t``, bits 31:0. A read latches
                                bits 63:32 and the cycle phase for TIME_HI
0x00C   TIME_HI         RO      [31:0] ``t`` bits 63:32 latched by TIME_LO
0x010   STATUS          RO      [3:0] cycle phase latched by TIME_LO
0x020   IRQ_STATUS      W1C     Interrupt causes (Section 4.2)
0x024   IRQ_ENABLE      RW      One enable per cause
0x030   DUMP_READY_0    W1C     [11:0] one bit per channel of band 0, set at
                                each dump
0x034   DUMP_READY_1    W1C     The same for band 1
0x040   LOCK_LOSS_0     W1C     [11:0] one bit per channel of band 0, set on
                                a loss of carrier or code lock
0x044   LOCK_LOSS_1     W1C     The same for band 1
======  ==============  ======  ============================================

Before the first tick after reset, TIME_LO and TIME_HI read 0, and STATUS
reads 0 until a TIME_LO read. A TIME_LO read before that tick latches a cycle
phase of 15.

4.2 Interrupt Causes
--------------------

The bits of IRQ_STATUS and IRQ_ENABLE are listed below. Every cause except the
two summaries is a sticky bit that is set by its event and cleared by writing
one. When an event and the clearing write meet in one cycle, the bit stays
set. The summaries are the OR of their per-channel registers, and writes to
them have no effect.

===  =================  ======================================================
Bit  Name               Set by
===  =================  ======================================================
0    DUMP_READY         Summary of DUMP_READY_0 and DUMP_READY_1
1    LOCK_LOSS          Summary of LOCK_LOSS_0 and LOCK_LOSS_1
2    COMMIT_DONE        A commit ended (any band)
3    COMMIT_ERR         A commit ended with result INVALID or NOT_READY
4    START_LATE         A commit ended with result START_LATE
5    LOOP_OVERRUN       A second dump before service, or a torn dump read
6    STROBE_FAULT       A strobe less than three cycles after a tick
7    STROBE_SKEW        A band strobe outside the tick
8    EPOCH_LATE         An epoch command that was late
9    MEAS_READY         An epoch was written whole to the measurement FIFO
10   MEAS_OVERFLOW      An epoch was dropped because it did not fit
11   PPS_LATE           A PPS command that was late
12   PPS_FIRED          The rising edge of ``pps_out``
13   EVENT              An event tag was written to the event FIFO
14   EVENT_OVERFLOW     An event tag was dropped because the FIFO was full
15   HIST_READY         Histogram window copied
16   ACQ_DONE           Acquisition result written
17   ACQ_QUEUE_FULL     Acquisition push to a full queue
18   ECC_SINGLE         Code SRAM single-bit error corrected
19   ECC_DOUBLE         Code SRAM double-bit error
20   CODE_UNDERRUN      Memory-code generator underrun
===  =================  ======================================================

Each cause is set at the edge listed below. IRQ_STATUS reads the bit set in
the cycle that follows that edge, and ``irq`` rises one cycle later. A W1C
write that completes at the setting edge leaves the bit set, and one that
completes at a later edge clears it. The edges ``j`` (event input), ``k``
(tick) and ``e`` (the edge that completes an APB transfer) are those of
Sections 2.1, 5 and 5.3.

==================  ==========================================================
Cause               Edge at which it is set
==================  ==========================================================
DUMP_READY          The edge that sets the channel's bit in DUMP_READY_0 or
                    DUMP_READY_1
LOCK_LOSS           The edge that sets the channel's bit in LOCK_LOSS_0 or
                    LOCK_LOSS_1
COMMIT_DONE         The edge at which COMMIT_STATUS.PENDING clears and
                    RESULT takes the result of the commit
COMMIT_ERR          As COMMIT_DONE
START_LATE          As COMMIT_DONE
LOOP_OVERRUN        For a second dump, the edge after the one that sets the
                    channel's DUMP_READY bit for it. For a torn read, the
                    edge after the loops end the read, which has no fixed
                    relation to a port
STROBE_FAULT        ``k + 1``, where ``k`` is the edge that samples the
                    refused strobe
STROBE_SKEW         ``k + 1``, where ``k`` is the edge that samples the
                    skewed strobe
EPOCH_LATE          ``e + 1`` of the refused EPOCH_CTRL write
MEAS_READY          The edge after the one at which the epoch becomes
                    visible in MEAS_LEVEL
MEAS_OVERFLOW       ``k + 2`` of the dropped epoch (MEAS_DROPS counts it at
                    ``k + 1``)
PPS_LATE            ``e + 1`` of the refused PPS_CTRL write
PPS_FIRED           The edge after the rise of ``pps_out``, so the bit
                    reads set from the second cycle of the pulse
EVENT               ``j + 3``, one edge after the tag is written
EVENT_OVERFLOW      ``j + 3`` of the dropped tag
HIST_READY          The edge after the copy to HIST_COUNT and WINDOWS
ACQ_DONE            The edge after RESULTS counts the result
ACQ_QUEUE_FULL      ``e - 1`` of the refused ACQ_CMD write
ECC_SINGLE          The edge at which CODE_ECC_SINGLE counts the error
                    (Section 8)
ECC_DOUBLE          The edge at which CODE_ECC_DOUBLE counts the error
CODE_UNDERRUN       The edge that sets the generator's flag in CODE_UNDERRUN
==================  ==========================================================

4.3 Band Registers
------------------

Each band block holds the channel staging registers, the commit registers,
a window per channel and a dump window per channel. The staging and commit
registers are served by the register unit with no wait state. The windows are
forwarded.

=================  ===================  ======  ===================================
Offset             Name                 Access  Description
=================  ===================  ======  ===================================
0x000 to 0x09C     Staging              RW      Section 4.4
0x100              COMMIT               WO      [3:0] CHANNEL, [9:8] MODE
                                                (0 update, 1 start, 2 stop)
0x104              COMMIT_STATUS        RO      [0] PENDING, [5:4] RESULT of the
                                                last commit (Section 4.4.1),
                                                [11:8] its channel,
                                                [23:16] its failed checks.
                                                RESULT, CHANNEL and the
                                                checks change when a
                                                commit ends
0x800 + 0x40*c     Channel window c     --      Section 4.5
0x1000 + 0x80*c    Dump window c        RO      Section 4.6
=================  ===================  ======  ===================================

4.4 Staging Registers
---------------------

The staging registers hold one complete channel configuration. They are listed
below with their fields. Signed fields are two's complement. A start loads
every field. An update changes only the running fields (marked R): weights,
spacing, ``K``, ``REF_DATA``, aiding scale and every loop field.

======  ==============  ===  ==================================================
Offset  Name            Run  Fields
======  ==============  ===  ==================================================
0x00    P_CODE               [13:0] LENGTH, [19:16] STAGES, [24] MEMORY
0x04    P_TAPS               [13:0] TAPS1, [29:16] TAPS2
0x08    P_INIT               [13:0] INIT1, [29:16] INIT2
0x0C    P_BASE               [11:0] BASE word of a memory code
0x10    P_SEC                [6:0] SEC_LENGTH (0 none), [14:8] SEC_START
0x14    P_SEC_BITS0          Secondary bits 31:0 (bit i is chip period i)
0x18    P_SEC_BITS1          Secondary bits 63:32
0x1C    P_SEC_BITS2          Secondary bits 95:64
0x20    P_SEC_BITS3          [3:0] secondary bits 99:96
0x24    D_CODE               Data generator, as P_CODE
0x28    D_TAPS               As P_TAPS
0x2C    D_INIT               As P_INIT
0x30    D_BASE               As P_BASE
0x34    D_SEC                As P_SEC
0x38    D_SEC_BITS0..3       As P_SEC_BITS0..3 (0x38 to 0x44)
0x48    WEIGHTS         R    [3:0] pilot W0, [7:4] pilot W1, [11:8] pilot W6,
                             [19:16] data W0, [23:20] data W1, [27:24] data W6
0x4C    SPACING         R    [4:0] DE, [13:8] DV (1/16 chip)
0x50    INTEG           R    [4:0] K, [8] REF_DATA
0x54    RATE                 BASE_RATE, chips per sample times 2^32
0x58    AID             R    [23:0] AID_SCALE (signed)
0x5C    CARRIER              INIT_CARRIER (signed)
0x60    PHASE                INIT_PHASE
0x64    CODE_FRAC            INIT_CODE_FRAC
0x68    START_LO             Start sample count, bits 31:0
0x6C    START_HI             Start sample count, bits 63:32
0x70    LOOP            R    [0] CARRIER_OPEN, [1] CODE_OPEN, [2] COSTAS,
                             [11:8] LOCK_SHIFT, [15:12] DLL_SCALE,
                             [23:16] JUMP_COUNT, [27:24] PLL_SCALE,
                             [31:28] FLL_SCALE
0x74    PLL1            R    Signed coefficient, scaled by PLL_SCALE
0x78    PLL2            R    Signed coefficient, scaled by PLL_SCALE
0x7C    PLL3            R    Signed coefficient, scaled by PLL_SCALE
0x80    FLL1            R    Signed coefficient, scaled by FLL_SCALE
0x84    FLL2            R    Signed coefficient, scaled by FLL_SCALE
0x88    DLL1            R    Signed coefficient, scaled by DLL_SCALE
0x8C    DLL2            R    Signed coefficient, scaled by DLL_SCALE
0x90    CLOCK_ON        R    Carrier lock set threshold (signed, 2^-16)
0x94    CLOCK_OFF       R    Carrier lock clear threshold (signed, 2^-16)
0x98    PLOCK_ON        R    Code lock set threshold (unsigned)
0x9C    PLOCK_OFF       R    Code lock clear threshold (unsigned)
======  ==============  ===  ==================================================

4.4.1 Commit
~~~~~~~~~~~~

Writing COMMIT starts a commit of the staging registers to channel CHANNEL of
the band. One commit per band can be pending. While it is pending
(COMMIT_STATUS.PENDING), a write to a staging register or to COMMIT gets
PSLVERR and has no effect. Every commit ends: PENDING clears, COMMIT_DONE is
set and COMMIT_STATUS holds the result. The staging registers are then
unlocked.

The commit first checks the whole staging set, also for an update or a stop,
so the staging registers must still hold the channel's code fields. Each check
is made on the fields as written, whatever the other checks find, so bit 5 can
be set beside bit 0, 1, 3 or 4. The checks and their bits in
COMMIT_STATUS[23:16] are listed below. A commit that fails any check ends at
once with result INVALID and COMMIT_ERR.

===  ==========================================================================
Bit  Check
===  ==========================================================================
0    Pilot code: SEC_LENGTH at most 100 and SEC_START below SEC_LENGTH when
     SEC_LENGTH is not zero. With MEMORY clear, STAGES 10 to 14, LENGTH 1 to
     16,383, TAPS1 and TAPS2 with bit STAGES-1 set and no bit at or above
     STAGES, INIT1 and INIT2 with no bit at or above STAGES. With MEMORY set,
     LENGTH 1 to 10,230 and ``BASE + ceil(LENGTH / 64)`` at most 4,096
     (STAGES, TAPS and INIT are not checked)
1    Data code: the same checks on the data generator
2    Weights and spacing: DE 1 to 16, DV from DE to 32
3    K from 1 to 20
4    BASE_RATE not zero and below 0xE0000000 (7/8 chip per sample)
5    Nominal integration: with ``L`` of the reference generator,
     ``30,658 * BASE_RATE <= K * L * 2^32 <= 613,832 * BASE_RATE``
6    CHANNEL below the channel count (12, fewer only in a reduced layout
     build) and MODE not 3
===  ==========================================================================

The integration limits are 1 ms and 20 ms (30,690 and 613,800 samples) with a
tolerance of 32 samples, because the nominal rates 1/3 and 1/30 chip per
sample are not exact in 32 bits.

A start whose pilot or data generator has MEMORY set and that passes every
check is refused while CODE_STATUS.READY of the band is low, because no
generator can fetch a word during the clear after reset (Section 8). The
commit ends at once with result NOT_READY, COMMIT_ERR and no failed check, and
the channel is not changed in any state. The check takes READY in the cycle
after the COMMIT write completes. Updates and stops do not depend on READY.

The results in COMMIT_STATUS.RESULT are listed below.

=====  ==========  ===========================================================
Value  Result      Meaning
=====  ==========  ===========================================================
0      APPLIED     The commit was applied
1      INVALID     A check failed. COMMIT_STATUS[23:16] holds the failed checks
2      START_LATE  A start found its start time late (see below)
3      NOT_READY   A start of a memory code was refused during the clear
=====  ==========  ===========================================================

A commit that passes the checks and the READY check is applied as listed below.

========  ==========  ========================================================
Channel   Mode        Outcome
========  ==========  ========================================================
IDLE      start       Applied at once. The channel becomes ARMED, or stays
                      IDLE with START_LATE when the start time is late
IDLE      update      Applied at once to the running fields
IDLE      stop        Applied at once, no change
ARMED     start       Applied at once. The channel stays ARMED with the new
                      configuration, or becomes IDLE with START_LATE
ARMED     update      Applied at once to the running fields
ARMED     stop        Applied at once. The channel becomes IDLE
RUN       start       Applied at the next boundary. The dump of that boundary
                      is delivered with LAST set, then the channel is ARMED,
                      or IDLE with START_LATE
RUN       update      Applied at the next boundary
RUN       stop        Applied at the next boundary. The dump of that boundary
                      is delivered with LAST set, then the channel is IDLE
========  ==========  ========================================================

A start time ``S`` is late when ``S < t + 16`` at the sample ``t`` at which
the commit is applied. An ARMED channel starts at sample ``S``: that sample is
its first, with the initial phases and words of the datapath specification
(Section 3), and the channel is in RUN from it. After the commit is applied,
the loops copy the coefficients when they serve the channel's request, behind
at most one request of each other channel of either band (datapath
specification, Section 6.8), and the commit ends. A commit therefore ends
within 1,100 cycles of being applied plus 1,000 cycles for each request served
before it, at most 12,100 cycles in build S and 24,100 cycles in build D.

4.5 Channel Window
------------------

The channel window of channel ``c`` is listed below. Offsets 0x00 to 0x1C are
served by the band and 0x20 to 0x2C by the loops.

======  =============  ======  ===============================================
Offset  Name           Access  Description
======  =============  ======  ===============================================
0x00    CH_STATUS      RO      [1:0] state (0 IDLE, 1 ARMED, 2 RUN),
                               [4] carrier lock, [5] code lock,
                               [8] slew pending or in progress,
                               [31:16] sequence number of the last dump
0x04    OVR_CARRIER    RW      Carrier override word (signed)
0x08    OVR_CODE       RW      Code-loop override word (signed)
0x0C    SLEW           RW      Write: [23:0] slew command (signed, 1/256
                               chip). Read: [23:0] pending command, [24]
                               pending, [25] in progress
0x10    CARRIER        RO      Active carrier word
0x14    CODE_RATE      RO      Active code rate
0x20    LOOP_STATUS    RO      [7:0] VE counter, [15:8] VL counter,
                               [31:16] jumps since the last start
                               (mod 2^16). A start or a stop clears
                               the register
0x24    CARRIER_LOCK   RO      Carrier lock metric ``M`` (signed)
0x28    CODE_LOCK      RO      Code lock metric ``M``
0x2C    UPDATES        RO      [15:0] dump updates since the last start
                               (mod 2^16), [31:16] cycles taken by the
                               last update. A start or a stop clears
                               the register
======  =============  ======  ===============================================

A write to SLEW gets PSLVERR when a slew command is already pending, or when
``2 * |SLEW| > 256 * L`` for ``L`` of the channel's reference generator (a
slew is at most half a code period). Until a start arms the channel after
reset, ``L`` is taken as 0, so only a SLEW of 0 is accepted.

Let edge ``k`` be the tick edge of a boundary sample. The words and flags
that the boundary changes (CARRIER, CODE_RATE, SLEW and CH_STATUS[8]) change
at edge ``k + 2``, and a pending command that moves into ``X`` (datapath
specification, Section 3.3) leaves the pending slot at that edge. A read that
completes at edge ``k + 4`` or later shows the change. A SLEW write that
completes at edge ``k`` to ``k + 3`` still finds the slot full and gets
PSLVERR, and one that completes at edge ``k + 4`` or later is taken. When the
step of sample ``t`` empties ``X``, SLEW[25] and CH_STATUS[8] clear at edge
``k' + 1``, where ``k'`` is the tick edge of sample ``t + 1``, so a read that
completes at edge ``k' + 3`` or later shows the end of the slew.

4.6 Dump Window
---------------

The dump window of channel ``c`` holds the last dump, words 0 to 16 at byte
offsets 0x00 to 0x40. It is listed below.

=====  =============  ========================================================
Word   Name           Description
=====  =============  ========================================================
0      DUMP_STATUS    [15:0] SEQ (dumps since reset, first is 1),
                      [20:16] K of the integration, [24] FIRST (first dump
                      after a start), [25] LAST (last dump of an assignment),
                      [26] SAT (an accumulator saturated), [27] SLEW (a slew
                      pending or in progress after the boundary),
                      [28] REF_DATA
1, 2   VE_I, VE_Q     Pilot very early accumulators
3, 4   E_I, E_Q       Pilot early
5, 6   P_I, P_Q       Pilot prompt
7, 8   L_I, L_Q       Pilot late
9, 10  VL_I, VL_Q     Pilot very late
11,12  DP_I, DP_Q     Data prompt
13     DUMP_T_LO      Boundary sample count, bits 31:0
14     DUMP_T_HI      Boundary sample count, bits 63:32
15     DUMP_CARRIER   Carrier word active from the boundary
16     DUMP_CODE      Code-loop word active from the boundary
=====  =============  ========================================================

DUMP_READY of the channel is set within 16 cycles of the tick of the boundary
sample, once every dump word holds the new dump. A read that meets a dump can
be torn. Software detects it by reading DUMP_STATUS before and after the other
words.

5. Time and Measurement Registers
=================================

The registers of ``dwk_tm`` are listed below (base 0x01000).

======  ===============  ======  =============================================
Offset  Name             Access  Description
======  ===============  ======  =============================================
0x000   EPOCH_LO         RW      Next epoch sample count, bits 31:0
0x004   EPOCH_HI         RW      Next epoch sample count, bits 63:32
0x008   EPOCH_PERIOD     RW      Period in samples, 0 for a single epoch.
                                 A value from 1 to 127 gets PSLVERR
0x00C   EPOCH_CTRL       RW      Write [0] ARM, [1] STOP. Read [0] ACTIVE
0x010   EPOCH_SEQ        RO      [31:0] epochs latched since reset
0x020   MEAS_DATA        RO      Pops one word of the measurement FIFO.
                                 PSLVERR and zero when no word is visible
0x024   MEAS_LEVEL       RO      [9:0] words visible to software
0x028   MEAS_DROPS       RO      Epochs dropped
0x040   PPS_LO           RW      PPS sample count S, bits 31:0
0x044   PPS_HI           RW      PPS sample count S, bits 63:32
0x048   PPS_FRAC         RW      Fraction f of a sample, 2^-32
0x04C   PPS_WIDTH        RW      High time in samples (0 reads as 1)
0x050   PPS_CTRL         RW      Write [0] ARM. Read [0] ARMED
0x054   PPS_RESIDUAL     RO      ``c * 2^32 - 3 * f`` of the last edge
0x060   EVENT_LO         RO      Pops the oldest tag: ``t`` bits 31:0, and
                                 latches EVENT_HI and EVENT_PHASE.
                                 PSLVERR and zero when empty
0x064   EVENT_HI         RO      ``t`` bits 63:32 of the popped tag
0x068   EVENT_PHASE      RO      [3:0] cycle phase of the popped tag
0x06C   EVENT_LEVEL      RO      [3:0] tags held
======  ===============  ======  =============================================

Every access to these registers has one wait state. For an access that
completes at edge ``e``, a read returns the state after edge ``e - 2`` (the
edge that ends its setup cycle), and a write or a pop takes effect at edge
``e``. A request that completes at the tick edge of a sample acts before that
tick, which is also how the late checks below count ``t``.

5.1 Measurement Epoch
---------------------

Writing EPOCH_CTRL.ARM takes EPOCH_LO and EPOCH_HI as the next epoch ``E``.
The command is late, sets EPOCH_LATE and is not executed when
``E < t + 128``, where ``t`` is the sample count of the latest tick before
the edge that completes the write. A tick at that same edge is not yet
counted. Because the margin equals the minimum period, an epoch is always
collected whole before the next one latches. An epoch occurs at sample ``E``
and takes the next sequence number, so the first epoch after reset is
number 1 and EPOCH_SEQ reads the number of the latest epoch.
``E`` then advances by EPOCH_PERIOD, or the scheduler stops when the period is
zero. STOP stops it. A write with ARM and STOP together stops the
scheduler and then applies the ARM unless it is late. With ARM and STOP
together, the STOP acts even when the ARM is late. A late ARM without STOP
leaves a running schedule as it was. EPOCH_LO and EPOCH_HI read back the
values written, and EPOCH_PERIOD is read at each advance.

An ARM or STOP that completes at the tick edge of ``E`` acts before that
tick, so ``E`` is not latched, unless it is a late ARM without STOP, which
leaves the schedule as it was. One that completes at a later edge acts after
the epoch is latched.

On the epoch sample every channel of every band copies its state into its
latch registers in the same cycle. The values are those of the epoch sample
itself. A code epoch on the epoch sample is latched as chip 0 of the new
period, and the epoch count includes it. The FIFO then receives a header and
one record per channel, band 0 first and channel 0 first, within 200 cycles.
The words are listed below.

=======  ====================================================================
Word     Contents
=======  ====================================================================
H0       [31:16] epoch sequence number (bits 15:0), [15:8] number of records,
         [7:0] 0xE5
H1       Epoch sample count, bits 31:0
H2       Epoch sample count, bits 63:32
R0       [31:16] epoch sequence number (bits 15:0), [12] band,
         [11:8] channel, [5:4] state, [1] code lock, [0] carrier lock
R1       [31:16] reference epochs since the start (mod 2^16), each
         counted on the generator that was the reference when it occurred,
         [13:0] reference chip index
R2       Code fraction ``f``
R3       Carrier cycle count ``cyc`` (signed)
R4       Carrier phase ``theta``
=======  ====================================================================

A channel that is not in RUN on the epoch sample has R1 to R4 zero. The
measurement FIFO holds 512 words. The write pointer becomes visible to
software only after the last word of an epoch, so MEAS_LEVEL never counts a
partial epoch. An epoch that does not fit whole is dropped, MEAS_DROPS counts
it and MEAS_OVERFLOW is set. The room is taken at the tick of the epoch
sample and counts every MEAS_DATA pop that completes at or before its tick
edge. A pop that completes at a later edge, also the edge that ends the latch
cycle, does not count. Pops and collection can meet in any cycle and neither
waits.

5.2 PPS
-------

Writing PPS_CTRL.ARM applies the command ``(S, f)``. It is late, sets
PPS_LATE and is not executed when ``S < t + 2``, with ``t`` taken as for the
epoch command. A new command replaces an armed one.
With ``c = ceil(3 * f / 2^32)`` (0 to 3) and ``k`` the tick cycle of sample
``S``, ``pps_out`` is high from cycle ``k + 1 + c``, counted in clock cycles
whatever the strobes do. It stays high until the cycle after the tick of
sample ``S + PPS_WIDTH``. PPS_RESIDUAL is written at the rising edge and
PPS_FIRED is set at the edge after it. The ARM takes ``S`` and ``f``, and
PPS_WIDTH is read at the tick of ``S``. PPS_CTRL.ARMED is high from the ARM
until the tick of ``S``. A command that completes at the tick edge of ``S``
acts before that tick, so it replaces the armed command and that edge is not
produced. A command that completes at a later edge waits for its own ``S``
while the earlier edge proceeds. When the fall would come in the cycle of the
rise (``c = 3`` with a width of one sample and regular strobes), ``pps_out``
is high for one cycle.

When the tick of a new ``S`` comes while ``pps_out`` is high, the pulse goes
on and ends in the cycle after the tick of ``S + PPS_WIDTH`` of the new
command, which can be earlier or later than the first end. The new command
makes no rising edge, so it neither writes PPS_RESIDUAL nor sets PPS_FIRED.
A new ``S`` cannot tick between the tick of an earlier ``S`` and its rise,
because the margin of two samples puts it at least six cycles after that
tick.

5.3 Event Tags
--------------

``event_in`` passes through a two-stage synchronizer. Let edge ``j`` be the
first edge at which the synchronizer input samples ``event_in`` high after
sampling it low. The tag is the sample count ``t`` and cycle phase ``p`` of
cycle ``j - 1``. Tags go to an event FIFO of eight entries. A tag that finds
the FIFO full is dropped and EVENT_OVERFLOW is set. An event must hold
``event_in`` high for at least two edges, and consecutive events need it low
for at least two edges in between. The synchronizer is held high in reset,
so after a reset (Section 2.4) the first event has ``j >= r + 3``, and a level
that is already high at edge ``r + 2`` is no event.

The tag is written to the FIFO at edge ``j + 2``. An EVENT_LO pop that
completes at that edge or earlier makes room for it in a full FIFO, and one
that completes later does not. On an empty FIFO, an EVENT_LO read returns
the tag when it completes at edge ``j + 4`` or later. An earlier one gets
PSLVERR and leaves the tag in the FIFO.

6. Acquisition Registers
========================

The acquisition engine is served by ``dwk_acq`` (base 0x02000). Software
writes a job into the job registers and pushes it with ACQ_CMD.PUSH, which
copies the job registers into the job queue of four. The job registers keep
their values, so a following job needs only its changed fields. Each job ends
with one result in the result queue of four. The oldest result is read in the
result registers and removed with ACQ_CMD.POP. The search itself is described
in the acquisition engine specification (``acquisition.rst``).

===========  ==================  ======  ========================================
Offset       Name                Access  Description
===========  ==================  ======  ========================================
0x000        ACQ_STATUS          RO      [2:0] JOBS waiting in the queue,
                                         [6:4] RESULTS held, [8] BUSY (a job is
                                         running), [9] SNAP_VALID,
                                         [10] SNAP_BAND
0x004        ACQ_CMD             WO      [0] PUSH, [1] ABORT, [2] POP
0x008        ACQ_SNAP_T0_LO      RO      T0 of the held snapshot, bits 31:0
0x00C        ACQ_SNAP_T0_HI      RO      T0 of the held snapshot, bits 63:32
0x020        ACQ_JOB_CODE        RW      [13:0] LENGTH, [19:16] STAGES,
                                         [24] MEMORY
0x024        ACQ_JOB_TAPS        RW      [13:0] TAPS1, [29:16] TAPS2
0x028        ACQ_JOB_INIT        RW      [13:0] INIT1, [29:16] INIT2
0x02C        ACQ_JOB_BASE        RW      [11:0] BASE word of a memory code
0x030        ACQ_JOB_MODE        RW      [0] BAND, [4] BOC, [8] REUSE,
                                         [15:12] SHIFT of the decimator
0x034        ACQ_JOB_DOPPLER     RW      Carrier frequency of bin 0 in cycles per
                                         snapshot sample, times 2^32 (signed)
0x038        ACQ_JOB_STEP        RW      Frequency step between bins, same unit
                                         (signed)
0x03C        ACQ_JOB_BINS        RW      [7:0] BINS, the number of bins
0x040        ACQ_JOB_HYP         RW      [14:0] FIRST hypothesis, [30:16] COUNT
0x044        ACQ_JOB_THRESHOLD   RW      [15:0] THRESHOLD, main peak to mean
                                         power of the rest of its bin,
                                         unsigned, 2^-8
0x048        ACQ_JOB_TAG         RW      [15:0] TAG, returned with the result
0x060        ACQ_RES_STATUS      RO      [0] VALID, [1] DETECTED, [2] ABORTED,
                                         [3] BAND, [4] BOC, [31:16] TAG
0x064        ACQ_RES_MAIN        RO      Main peak power
0x068        ACQ_RES_SECOND      RO      Second peak power
0x06C        ACQ_RES_HYP         RO      [14:0] hypothesis and [23:16] bin of
                                         the main peak, [15] QUARTER (the peak
                                         is a quarter chip later)
0x070        ACQ_RES_SECOND_HYP  RO      [14:0] hypothesis of the second peak
0x074        ACQ_RES_T0_LO       RO      T0 of the job's snapshot, bits 31:0
0x078        ACQ_RES_T0_HI       RO      T0 of the job's snapshot, bits 63:32
===========  ==================  ======  ========================================

The result registers read zero while RESULTS is zero. ACQ_SNAP_T0_LO and
ACQ_SNAP_T0_HI read zero while SNAP_VALID is clear.

A job names a band and a code of ``L`` chips at 1.023 Mcps, either a Gold code
(MEMORY clear, STAGES, TAPS and INIT as for a channel generator) or a memory
code (MEMORY set, base word BASE of the band's code SRAM). Hypothesis ``h``
(0 to ``2L - 1``) stands for a code phase of ``h / 2`` chips at the snapshot's
first sample. The job searches the hypotheses FIRST to FIRST + COUNT - 1,
taken modulo ``2L``, in each of BINS Doppler bins, where bin ``k`` has the
carrier frequency ``DOPPLER + k * STEP``. BOC selects the BOC(1,1) search and
REUSE asks for the held snapshot (Section 6.2). A PUSH checks the job, and a
job that fails any check below is refused:

- BAND below the band count;
- with MEMORY clear, STAGES 10 to 14, LENGTH 1 to 16,383, TAPS1 and TAPS2
  with bit STAGES-1 set and no bit at or above STAGES, INIT1 and INIT2 with
  no bit at or above STAGES;
- with MEMORY set, LENGTH 1 to 10,230 and ``BASE + ceil(LENGTH / 64)`` at
  most 4,096;
- BINS at least 1, COUNT from 1 to ``2L`` and FIRST below ``2L``.

6.1 Commands
------------

ACQ_CMD must be written with ``pstrb`` 0xF. Its bits act in the order ABORT,
PUSH, POP. ABORT empties the job queue and ends the running job, whose result
becomes an ABORTED result (DETECTED clear). The ABORTED result is written to
the result queue when it has room and dropped when it is full. A job that has
completed its search and waits for room in the result queue is not changed by
ABORT, and its result is written when a POP makes room. ABORT with no job
running only empties the queue. PUSH then copies the job registers into
the queue, and POP removes the oldest result. The write is refused whole, gets
PSLVERR and has no effect, when PUSH finds the queue full (after an ABORT in
the same write) or the job invalid, or when POP finds no result. A PUSH
refused for a full queue also sets ACQ_QUEUE_FULL.

The engine runs the jobs in the order they were pushed. A job's result is
written to the result queue when the job ends, and ACQ_DONE is set for every
result written, aborted ones included. When the result queue is full the
engine waits with the finished result before starting the next job, so no
result is lost.

6.2 Snapshot
------------

A job starts by capturing a snapshot of 16,368 decimated samples of its band,
unless REUSE is set and SNAP_VALID is set with SNAP_BAND equal to the job's
band, in which case it searches the held snapshot. The capture starts at the
first decimator pair boundary (a sample count that is a multiple of 15) at
least one sample after the job starts, and T0 is that sample count. SHIFT sets
the decimator's requantization for the capture. When the capture completes,
SNAP_VALID is set with the job's band and T0. Reset and an ABORT during a
capture clear SNAP_VALID. An ABORT during the search keeps it.

7. Front-End Histogram Registers
================================

The magnitude histograms are served by ``dwk_fe`` (base 0x03000). For each
band, a histogram counts the I and Q codes of every sample in a window by
magnitude level ``k`` (0 to 7), where level ``k`` holds the codes of magnitude
``2k + 1``, so a window of ``N`` samples adds ``2N`` counts per band.

===========================  ===========  ======  ================================
Offset                       Name         Access  Description
===========================  ===========  ======  ================================
0x000                        HIST_CTRL    RW      [0] ENABLE
0x004                        HIST_WINDOW  RW      [23:0] LENGTH in samples
0x008                        HIST_STATUS  RO      [0] RUNNING, [15:8] WINDOWS
                                                  completed since reset (mod 256)
0x040 + 0x20 * b + 4 * k     HIST_COUNT   RO      [24:0] count of level ``k`` of
                                                  band ``b`` in the last window
===========================  ===========  ======  ================================

A write to HIST_CTRL or HIST_WINDOW that leaves ENABLE set and LENGTH not zero
starts a new window with the first tick after the write, and the counts of a
window in progress are discarded. A write takes effect at the end of its
access (the cycle with PREADY high), and a tick in that cycle still belongs to
the previous window. A window spans LENGTH ticks. At its end the
counts are copied to HIST_COUNT, HIST_READY is set, WINDOWS advances, and the
next window starts with the next tick. The copy and HIST_READY follow the
tick of the window's last sample within four cycles. Clearing ENABLE or writing a LENGTH of
zero stops the windows, and HIST_COUNT keeps the last copy. RUNNING is set
while a window is in progress. Reset clears the counts and the copies.

8. Code SRAM Registers
======================

Each band has a code SRAM of 4,096 words of 64 chips, protected by eight
SECDED check bits per word (Section 2.4 of the datapath specification) and
served by that band's ``dwk_code``. Chip ``i`` of a memory code with base word
``B`` is bit ``i mod 64`` of word ``B + (i div 64)``, and a chip bit of 1 has
the same meaning as a generator output bit of 1. After reset each code SRAM is
cleared to zero with valid check bits. CODE_STATUS.READY is low until cycle
``r + 4,097`` (Section 2.4), and every access to the band's code SRAM window
set up before that cycle gets PSLVERR and has no effect. The control registers are served
during the clear. The control registers of band ``b`` are at
0x04000 + 0x100 * ``b`` and listed below. Other offsets of the block are
unmapped.

======  ====================  ======  ==========================================
Offset  Name                  Access  Description
======  ====================  ======  ==========================================
0x00    CODE_STATUS           RO      [0] READY
0x04    CODE_SCRUB            RW      [23:0] INTERVAL in cycles between scrub
                                      reads, 0 stops the scrubber. A write
                                      restarts the interval
0x08    CODE_SCRUB_ADDR       RO      [11:0] next word to be scrubbed
0x0C    CODE_ECC_SINGLE       RO      [15:0] single-bit errors corrected,
                                      saturating
0x10    CODE_ECC_SINGLE_ADDR  RO      [11:0] word of the latest single-bit error
0x14    CODE_ECC_DOUBLE       RO      [15:0] double-bit errors, saturating
0x18    CODE_ECC_DOUBLE_ADDR  RO      [11:0] word of the latest double-bit error
0x1C    CODE_UNDERRUN         RO      [23:0] generator underrun flags, bit
                                      ``2c`` pilot and ``2c + 1`` data of
                                      channel ``c``
0x20    CODE_CLEAR            WO      [0] clears CODE_ECC_SINGLE, [1] clears
                                      CODE_ECC_DOUBLE, [2] clears CODE_UNDERRUN,
                                      each only with ``pstrb[0]`` set
======  ====================  ======  ==========================================

The code SRAM window of band ``b`` is at 0x40000 + 0x8000 * ``b``, with word
``w`` at offset ``8 * w`` as listed below. Every access to the window must use
``pstrb`` 0xF for writes, and a partial write gets PSLVERR.

=========  =========  ======  =================================================
Offset     Name       Access  Description
=========  =========  ======  =================================================
8 * w      CODE_LOW   RW      Read: bits 31:0 of word ``w``. Write: held as the
                              low half of the next word write of the band
8 * w + 4  CODE_HIGH  RW      Read: bits 63:32 of word ``w``. Write: writes
                              word ``w`` with this value as bits 63:32, the
                              held low half as bits 31:0 and fresh check bits
=========  =========  ======  =================================================

Every read of CODE_LOW or CODE_HIGH reads and checks the whole word. The held
low half is zero after reset and keeps its value after a CODE_HIGH write.

Every read of the code SRAM, by a generator, APB, the acquisition engine or
the scrubber, is checked. A single-bit error is corrected in the data
delivered, CODE_ECC_SINGLE counts it, its word is captured and ECC_SINGLE is
set. A double-bit error is delivered as read, CODE_ECC_DOUBLE counts it, its
word is captured and ECC_DOUBLE is set. A read does not repair the word, so
every read of a faulty word counts until the scrubber or a CODE_HIGH write
replaces it. An error is counted at the edge that ends the cycle in which its
checked word is delivered, four cycles after the grant of its read. For an
APB window read this is the edge that completes the read. CODE_CLEAR acts at
the edge before the one that completes its write. When a clear and an error
meet on one edge, the count is cleared first and then counts the error, and
an underrun flag raised at that edge stays set.

The scrubber reads one word every INTERVAL cycles, in address order with wrap,
from word 0 after reset. The first scrub read is requested INTERVAL cycles
after the cycle in which the write of CODE_SCRUB completes, and each further
one INTERVAL cycles after the previous scrub read was granted. A request that
waits for other accesses (Section 9) delays the ones after it. No other access
is granted in the three cycles after a scrub read, so an INTERVAL below 4
gives one scrub read every four cycles. When the word has a single-bit error,
the corrected word with fresh check bits is written back at the end of those
three cycles, so the read and its write-back form a locked pair that no other
access can enter.

A memory-code generator fetches its first two words once its channel is armed
and keeps a copy of the first word for the wrap. A generator holds the chip
that enters its tap window next, three chips ahead of the prompt for the pilot
and one chip ahead for the data code. It fetches every further word when that
chip enters the word before, so each fetch has at least 64 chips of slack, and
it reads nothing once its channel has left RUN. Window accesses and generator
fetches share one round robin (Section 2.5 of the datapath specification), so
neither waits more than 27 cycles for its grant. A generator that steps into a
word it has not received sets its CODE_UNDERRUN flag and CODE_UNDERRUN, which
the design does not reach. Nothing is fetched during the clear, so a start of
a memory code is refused until READY is set (Section 4.4.1).

9. Ordering Rules
=================

The outcome where requests meet on one address or resource is listed below.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Meeting
     - Outcome
   * - COMMIT against a boundary of a running channel
     - A commit completed on APB at least 8 cycles before the tick of a boundary sample is applied at that boundary. One completed in the tick cycle or after it is applied at the next. In between the order is free.
   * - Override or pending-word write against a boundary
     - A write completed at least 32 cycles before the tick of the boundary sample is taken at that boundary, one completed in the tick cycle or after it at the next, in between either. The set is always taken whole. This holds for OVR_CARRIER, OVR_CODE and SLEW alike. The pending slot of a command taken at a boundary is free for a SLEW write as given in Section 4.5.
   * - APB against the loops on the dump read port
     - APB first. The loops detect a torn read by the sequence number.
   * - Software slew against a bump-jump
     - The first write into the pending slot wins, and the loops win a tie. A SLEW write completed in cycle ``c`` is refused exactly when a SLEW read set up in cycle ``c - 1`` shows the loops' command pending. The software write gets PSLVERR. A refused jump makes no slew, but it still clears the bump-jump counters and counts in the jump count of LOOP_STATUS.
   * - Commit against the start sample of its ARMED channel
     - The commit is applied at once or at the first boundary, and the order is free.
   * - Update commit against the start of an ARMED channel
     - An update applied at least 32 cycles before the tick of the start sample reaches the start words (aiding scale). One applied later can miss them, and the order is free.
   * - Epoch latch against a code epoch
     - Latched as chip 0 of the new period.
   * - Epoch latch on a start sample
     - The channel is latched in RUN with its initial phases.
   * - Epoch latch on a stop boundary
     - The channel is latched IDLE.
   * - Epoch latch against override words taken at the same boundary
     - The latch holds the phases and cycle count of the epoch sample, which the words taken at that boundary do not change. They first move the sample after it.
   * - Start commit of a memory code against the rise of READY
     - The commit check takes READY in the cycle after the COMMIT write completes. READY is set from cycle ``r + 4,097`` (Section 2.4), so a write completed in cycle ``r + 4,096`` or later passes it, and an earlier one ends with NOT_READY. The first CODE_STATUS read that shows READY is set up in cycle ``r + 4,097``.
   * - Two commits in one band
     - The second gets PSLVERR.
   * - IRQ or W1C bit cleared against its event
     - The bit stays set.
   * - FIFO pop against a push
     - Both take effect.
   * - Code SRAM requests
     - Channel generators and APB in one round robin, then acquisition, then the scrubber. A window access completes within 32 cycles.
   * - APB word write against a generator read of the same word
     - The order is free. The generator gets the whole old or the whole new word. A running generator sees a write at its next read of the word, and word B, like every word of a code of at most 64 chips, is read only after an arm, so a change to it takes effect at the next start.
   * - APB word write against a scrub write-back of the same word
     - The APB write is served before the scrub read or after the write-back, never between, so the APB data stays.
   * - Scrub read against a generator read of the same word
     - The generator is served first. Both get the corrected data.
   * - ABORT against the end of the running job
     - Exactly one result is written, the job's own or an ABORTED one. An ACQ_CMD write acts in the cycle before the one in which it completes. With ACQ_DONE enabled, let ``irq`` rise in cycle ``I`` for the job's own result when no ABORT comes. An ABORT completed in cycle ``I - 3`` or earlier ends the job ABORTED, and a later one leaves its own result.
   * - ACQ_CMD bits in one write
     - ABORT, then PUSH, then POP.
   * - Histogram register write against a window end
     - The ending window is copied first, then the write starts a new window.
   * - PPS_CTRL.ARM against the tick of the armed ``S``
     - Completed at the tick edge, the new command replaces the armed one and no edge is produced for it. A late command is refused and the armed edge goes ahead. Completed at a later edge, the armed edge goes ahead and the new command waits for its own ``S``.
   * - EPOCH_CTRL ARM or STOP against the tick of ``E``
     - Completed at the tick edge, the command acts first and ``E`` is not latched, unless it is a late ARM without STOP. Completed at a later edge, ``E`` is latched first.
   * - New PPS sample against a high pulse
     - The pulse ends with the new command, earlier or later than the first end. No PPS_RESIDUAL write and no PPS_FIRED.
   * - Event tag against an EVENT_LO pop of a full FIFO
     - A pop completed at or before the tag write (edge ``j + 2``) makes room and the tag is kept. A later pop does not, and the tag is dropped with EVENT_OVERFLOW.
   * - EVENT_LO read of an empty FIFO against a tag write
     - PSLVERR unless the read completes at edge ``j + 4`` or later. The tag stays.
   * - Epoch latch against a MEAS_DATA pop of a full FIFO
     - A pop completed at or before the tick edge of the epoch sample counts as room. A later pop does not, and the epoch is dropped.
   * - CODE_CLEAR against an error or an underrun
     - On one edge, the count is cleared first and then counts the error, and the underrun flag stays set (Section 8).
