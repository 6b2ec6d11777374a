..
   ==========================================================================
   datapath.rst : channel and loop arithmetic, bit-true
   ==========================================================================

=====================================
Dwarka-GNSS Channel and Loop Datapath
=====================================

1. Time Base
============

Every channel of every band processes every sample of its band. A sample is
identified by its sample count ``t``, the number of accepted ticks before it
since reset, so the first sample after reset has ``t = 0``. All times in the
block (channel start, epoch, PPS, event tag, dump time) are values of ``t``.
Arithmetic on ``t`` is 64-bit. The sample of band ``b`` is taken as the odd
level ``s = 2c + 1`` of its 4-bit two's complement code ``c``, so ``s`` runs
from -15 to +15.

Unless a width is stated, the arithmetic below is exact integer arithmetic.
``>>>`` is an arithmetic right shift, that is a floor division by a power of
two. ``sat_n(x)`` clamps ``x`` to the n-bit two's complement range.

2. Spreading Code Generators
============================

2.1 Gold Generator
------------------

A generator holds two Fibonacci shift registers of ``n`` stages (10 to 14),
numbered 1 to ``n`` as in the generator figure of "Understanding the GIOVE-B
Broadcast Codes of the Galileo System" (Section III). At each chip every stage
``k`` moves to stage ``k + 1`` and stage 1 takes the XOR of every stage ``k``
whose polynomial has a coefficient of one at ``X^k`` (``k = 1 .. n``). The
output of a register is stage ``n``, and the code chip is the XOR of the two
register outputs. Chip 0 is the XOR of the stage-``n`` values of the two
initial states. After chip ``L - 1`` both registers reload their initial
states, so chip ``L`` equals chip 0. ``L`` runs from 1 to 16,383.

The register fields are laid out so that Tables I to VI of the paper are
entered as printed. They are given in the following table.

=========  ==================================================================
Field      Layout
=========  ==================================================================
TAPS       Bit ``k - 1`` holds the coefficient of ``X^k``. Bit ``n - 1``
           must be set and bits ``n`` and above must be clear.
           X^13 + X^10 + X^9 + X^7 + X^5 + X^4 + 1 is 0x1358.
INIT       The printed vector read left to right as a binary number, most
           significant bit first. The leftmost element is stage 1 (bit
           ``n - 1``), the rightmost is stage ``n`` (bit 0). Bits ``n`` and
           above must be clear. [1 0 0 1 1 1 1 1 1 1 1 0 0] is 0x13FC.
=========  ==================================================================

A chip bit of 0 stands for +1 and a chip bit of 1 for -1.

2.2 Secondary Code
------------------

A generator may carry a secondary code of ``Ls`` bits (1 to 100, 0 for none)
that starts at bit ``SEC_START``. Bit ``i`` of the secondary code is bit
``i mod 32`` of staging word ``SEC_BITS[i / 32]``. The chip with absolute index
``a`` (chips since the channel start, see Section 4) carries the secondary bit

``sec(a) = SEC_BITS[(SEC_START + floor(a / L)) mod Ls]``

and the chip value used by the replica is ``code(a mod L) XOR sec(a)``. Each
generator, pilot and data, uses its own ``L``, ``Ls`` and bits.

2.3 Memory Code
---------------

A memory code of ``L`` chips (1 to 10,230) with base word ``B`` reads chip
``i`` from bit ``i mod 64`` of code SRAM word ``B + floor(i / 64)``. A chip
bit has the same meaning as a Gold generator output bit, and the secondary
code, epochs and replicas follow exactly as for a Gold code. The code SRAM and
its registers are described in the interface specification.

2.4 Code SRAM Check Bits
------------------------

Each 72-bit word of the code SRAM holds 64 data bits ``d`` in bits 63:0 and
eight check bits ``c`` in bits 71:64, forming a Hsiao SECDED code. Every data
bit ``i`` has an 8-bit column ``h(i)``:

- for ``i`` from 0 to 55, the ``i``-th of the 56 eight-bit values with exactly
  three bits set, in increasing order (``h(0) = 0x07``, ``h(1) = 0x0B``,
  ``h(2) = 0x0D``, up to ``h(55) = 0xE0``);
- for ``i`` from 56 to 63, 0x1F rotated left by ``i - 56`` within eight bits
  (0x1F, 0x3E, 0x7C, 0xF8, 0xF1, 0xE3, 0xC7, 0x8F).

Check bit ``j`` is the XOR of the data bits ``i`` whose column has bit ``j``
set, so every row of the code holds 26 data bits. A word of zeros has check
bits of zero. A read forms the syndrome ``s``, the stored check bits XOR the
check bits of the data read, and acts on it as listed below.

===============================  ===========================================
Syndrome ``s``                   Outcome
===============================  ===========================================
0                                No error
``h(i)`` for a data bit ``i``    Single-bit error, data bit ``i`` inverted
One bit set                      Single-bit error in a check bit, data as
                                 read
Any other value                  Double-bit error, data as read
===============================  ===========================================

2.5 Code SRAM Access
--------------------

The code SRAM of a band takes one access per cycle. The requests are served
in the order of priority listed below, and a lower one is granted only in a
cycle in which no higher one asks.

1. The 24 generators of the band and APB, in one round robin of 25
   positions from the position after the last one served. Generator ``2c``
   is the pilot and ``2c + 1`` the data generator of channel ``c``, and each
   holds the position of its number. APB holds position 24 with a read of
   CODE_LOW or CODE_HIGH or a write of CODE_HIGH.
2. The acquisition engine.
3. The scrubber.

Nothing is granted during the clear after reset or in the three cycles after
a scrub read. A grant in cycle ``n`` takes the array in cycle ``n + 1``, and
a read delivers its corrected word in cycle ``n + 4``. The write-back of a
scrub read granted in cycle ``n`` takes the array in cycle ``n + 4``. On the
acquisition port, ``grant[b]`` is high in the
cycle in which the request held on ``req[b]`` and ``addr`` is taken, and
``valid[b]`` is high with the word on ``data[b]`` (chip ``i`` in bit ``i``)
exactly four cycles later, so reads are delivered in the order granted.

Each generator request is registered beside the round robin, from the value
the request will take in the next cycle, and is cleared there by its grant.
The generator sees its grant one cycle later, in the cycle in which it drops
the request. The cycles given in this section are those in which the round
robin sees a request and gives its grant.

A request of the round robin is held until its grant. The one exception is a
generator whose channel is armed again or becomes IDLE. Its request is
withdrawn from the next cycle on, and a fetch after an arm is a new request.
While a request waits, no scrub read is granted and every other position is
served at most once, so it is granted within 27 cycles of the first cycle in
which it stands after the clear: at most the three locked cycles of a scrub
read granted before it, then at most 24 grants of the other positions. This
holds whatever the other requesters do, channels armed or stopped during the
wait included, because a position that asks again after its grant stands
behind the waiting one until that is served.

A window read stands from the cycle after its APB setup cycle and is answered
in the cycle its word is delivered, so it completes within 1 + 27 + 4 = 32
cycles of the setup cycle. A write of CODE_HIGH completes in the cycle after
its grant.

A generator asks for one word at a time. It holds the chip that enters its
tap window next (interface specification, Section 8), and it enters a word
when that chip does. It fetches word ``B`` into both its current word and its
copy of the first word after the arm, then word ``B + 1`` as its next word.
When it enters word ``B + k`` it fetches ``B + k + 1`` unless ``B + k`` is the
last word of the code. At the wrap it takes the copy of word ``B`` and fetches
``B + 1`` again. A code of at most 64 chips is fetched once. A word that
arrives in the cycle in which the generator enters it is used at once. A word
in flight when the channel is armed again is discarded. The window fill (three
chips for the pilot, one for the data code) waits for word ``B``.

A generator steps at most once per sample, so its steps are at least three
cycles apart. Its request for the next word stands from the second cycle
after the step into a word, is granted at most 27 cycles later and delivers
its word four cycles after the grant, so the word is held at most 33 cycles
after the step. The word is needed 64 steps after that step, at least 192
cycles later at the highest code rate (below one chip per sample) and 576
cycles later at 10.23 Mcps. The worst slack is 159 cycles, and a generator
of a running channel never underruns. The first word after an arm is held
within 33 cycles of the arm in the same way, well before the start sample,
which is at least 16 samples after the commit.

Nothing is fetched during the clear after reset. The register unit therefore
refuses a start of a memory code until CODE_STATUS.READY is set, with result
NOT_READY (interface specification, Section 4.4.1), so no generator is armed
on a memory code during the clear.

3. Numerically Controlled Oscillators
=====================================

3.1 Carrier NCO
---------------

The carrier NCO holds a 32-bit phase ``theta`` (unsigned fraction of a cycle)
and a 32-bit signed cycle count ``cyc``. The word ``F`` (32-bit signed,
cycles per sample times 2^32) that is active at sample ``t`` advances the NCO
from ``t`` to ``t + 1``:

``u = theta + F`` (33-bit signed sum), ``theta' = u mod 2^32``,
``cyc' = cyc + floor(u / 2^32)`` (modulo 2^32).

``floor(u / 2^32)`` is -1, 0 or +1, so Doppler of either sign and its zero
crossing are counted exactly. At the start sample ``theta`` is ``INIT_PHASE``
and ``cyc`` is 0. The carrier phase of sample ``t`` is
``cyc + theta / 2^32`` cycles.

3.2 Code NCO
------------

The code NCO holds the absolute chip index ``a`` of the prompt (chips since the
start, from which each generator derives its chip index ``a mod L``) and a
32-bit chip fraction ``f``. At the start sample ``a = 0`` and
``f = INIT_CODE_FRAC``. With the active code rate ``R`` and the slew step
``k`` of sample ``t``:

``v = f + R + k`` (``R + k`` is always below 2^32), ``f' = v mod 2^32``,
``a' = a + floor(v / 2^32)``.

A generator's chip index is ``a mod L``. Its epoch occurs at the sample at
which its chip index becomes 0, except at the start sample.

3.3 Code Slew
-------------

A slew is a one-shot command of ``SLEW`` (24-bit signed, 1/256 chip). The
channel keeps a remainder ``X`` in units of 2^-32 chip. A new command waits in
a pending slot and is moved into ``X`` at the first integration boundary at
which ``X`` is zero, as ``X = SLEW * 2^24``. At each sample, after any such
move:

- ``X > 0``: ``k = min(X, 2^29, 2^32 - 1 - R)`` and ``X = X - k``;
- ``X < 0``: ``k = -min(-X, 2^29, R)`` and ``X = X + min(-X, 2^29, R)``;
- ``X = 0``: ``k = 0``.

A slew therefore moves the code by at most 1/8 chip per sample, never drives
the increment below zero and never lets it reach one chip. A retarding slew
can hold the code for a number of samples. The slew is carried across
boundaries until ``X`` is zero. A start clears ``X`` and the pending slot.

A stop or a restart at a boundary still moves a waiting slew into ``X``. On a
channel that becomes IDLE, ``X`` runs down with the samples as in RUN, and
SLEW[25] and CH_STATUS[8] read in progress until it is zero. On a channel that
becomes ARMED, ``X`` is held until the start sample clears it, and they read
in progress until then. A stop or a late start of an ARMED channel leaves ``X``
held, so they read in progress until the next start sample clears it.

3.4 Pending and Active Words
----------------------------

Each channel has a pending set and an active set. The pending set holds:

- ``Fp`` the carrier word: the carrier override register while the carrier
  loop is open, otherwise the last word written by the loops;
- ``Cp`` the code-loop word: the code override register while the code loop
  is open, otherwise the last word written by the loops (32-bit signed);
- ``Ap`` the aiding term of ``Fp``, rounded to nearest:
  ``Ap = (Fp * AID_SCALE + 2^27) >>> 28`` with ``AID_SCALE`` 24-bit signed;
- ``Rp`` the code rate:
  ``Rp = clamp(BASE_RATE + Cp + Ap, BASE_RATE - (BASE_RATE >> 7), BASE_RATE + (BASE_RATE >> 7))``.

``Ap`` is recomputed whenever ``Fp`` or ``AID_SCALE`` changes, and ``Fp``,
``Ap`` and ``Rp`` always change together, so the set is consistent whenever it
is taken. The clamp keeps the code moving whatever the override registers
hold, so every running channel reaches its next boundary. While a loop is
open, a write to its override register also writes the loops' own pending
word of that loop, so closing the loop leaves ``Fp`` and ``Cp`` unchanged and
the NCO continues from the last override word. Software must write the
override registers before it opens a loop.

At an integration boundary ``b`` the active set becomes ``F = Fp`` and
``R = Rp``, and these words advance the NCOs from ``b`` to ``b + 1``. The set
taken at ``b`` is the one that stood before a commit applied at ``b``. A
change that such a commit makes to the pending set (an open flag or
``AID_SCALE``) is therefore taken at the next boundary. At the
start sample ``S`` the active set is loaded directly with
``F = INIT_CARRIER`` and ``R = clamp(BASE_RATE + ((INIT_CARRIER * AID_SCALE + 2^27) >>> 28), ...)``,
and the loops' pending words are set to ``INIT_CARRIER`` and 0.

4. Replicas
===========

4.1 Tap Positions
-----------------

The pilot code has five taps at signed offsets ``o`` from the prompt in
1/16 chip: VE at ``-DV``, E at ``-DE``, P at 0, L at ``+DE`` and VL at
``+DV``, with ``DE`` from 1 to 16 and ``DV`` from ``DE`` to 32. The data code
has the prompt tap only. For a tap at sample ``t`` with prompt ``(a, f)``:

``s = f + o * 2^28``, ``carry = floor(s / 2^32)`` (-2 to +2),
``u = s mod 2^32``, chip index ``a + carry``.

A tap whose chip index ``a + carry`` is negative has no replica (value 0).
This happens only in the first two chips after a start.

4.2 Subcarriers and Weights
---------------------------

``b1 = +1`` if ``u < 2^31``, else -1 (BOC(1,1), negative in the second half of
the chip). ``b6 = +1`` if ``floor(12 * u / 2^32)`` is even, else -1
(BOC(6,1)). With the chip value ``c`` of Section 2.2 and the signed 4-bit
weights of the code (``W0``, ``W1``, ``W6``, pilot and data separately), the
tap replica is

``r = (1 - 2c) * (W0 + W1 * b1 + W6 * b6)``

so ``|r|`` is at most 24. BPSK uses ``W0`` alone, BOC(1,1) ``W1`` alone,
BOC(6,1) ``W6`` alone, and MBOC the amplitude sum of ``W1`` and ``W6``. Note
that the sign of ``W6`` is free, so a pilot and a data code can carry
BOC(6,1) with opposite signs.

5. Correlators
==============

5.1 Carrier Wipe-off
--------------------

The carrier table is addressed by the top ten bits of the phase,
``k = theta >> 22`` (1,024 entries), and holds the rounded cosine and sine of
amplitude 384 at the bin centres:

``COS[k] = floor(384 * cos(2 * pi * (k + 0.5) / 1024) + 0.5)``,
``SIN[k] = floor(384 * sin(2 * pi * (k + 0.5) / 1024) + 0.5)``.

No entry is a rounding tie, so for ``k`` from 0 to 255 the table obeys
``SIN[k] = COS[255 - k]``, ``COS[k + 256] = -SIN[k]`` and
``SIN[k + 256] = COS[k]``, and the second half is the negated first half. A
few entries are listed below as check values.

=====  ====  ====  ====  ====  ====  ====  ====
k      0     1     2     127   128   255   256
COS    384   384   384   272   271   1     -1
SIN    1     4     6     271   272   384   384
=====  ====  ====  ====  ====  ====  ====  ====

With the sample ``(sI, sQ)`` the wiped-off sample is

``xI = sI * COS[k] + sQ * SIN[k]``, ``xQ = sQ * COS[k] - sI * SIN[k]``.

``|COS[k]| + |SIN[k]|`` is at most 543, so ``|xI|`` and ``|xQ|`` are at most
8,145.

The angle of ``(COS[k], SIN[k])`` lies within 7.5 x 10^-4 cycle of every
phase of bin ``k``. At a constant carrier phase the wipe-off therefore turns
every tap by at most that angle against an exact wipe-off with the NCO phase
(``make wipe-study``, which also runs the bit-true channel at zero Doppler
against an exact wipe-off). The wipe-off is given 1/1024 cycle, a quarter of
the specification's 1/256 cycle for the carrier phase.

5.2 Accumulation
----------------

Each of the six taps (pilot VE, E, P, L, VL and data P) has an I and a Q
accumulator of 38 bits:

``ACC_I = sat_38(ACC_I + xI * r)``, ``ACC_Q = sat_38(ACC_Q + xQ * r)``.

A full-scale product is at most 195,480. The commit check admits
``K * L`` chips of at most 613,832 samples at ``BASE_RATE``, and the code rate
can sit at its lower clamp of ``127 / 128 * BASE_RATE`` without a slew, so an
integration lasts at most 618,666 samples. An accumulator then reaches at most
120,936,829,680, below 2^37. Saturation can only occur when a retarding slew
lengthens an integration. It then holds the limit, never wraps, and sets the
SAT flag of the dump.

The dump word of an accumulator is ``ACC >>> 6``, which fits 32 bits. The
shift divides the table amplitude of 384 by 64, so a dump word has the scale
of a correlation with a carrier of amplitude 6. The floor moves a dump word by
less than one unit.

5.3 Integration and Dumps
-------------------------

An integration lasts ``K`` epochs (1 to 20) of the reference generator, which
is the pilot generator, or the data generator when ``REF_DATA`` is set. The
first integration after a start begins at the start sample ``S``. The
boundary ``b`` of an integration is the sample of its ``K``-th reference
epoch. That sample is the first of the next integration. At ``b``:

1. the accumulators, holding samples up to ``b - 1``, are copied to the dump
   registers as dump words (Section 5.2) with the status word, and cleared;
2. a commit waiting for this channel is applied (see the interface
   specification);
3. the pending set becomes active (Section 3.4) and a waiting slew is moved
   (Section 3.3);
4. sample ``b`` is accumulated into the new integration with the new weights,
   spacing and ``K``.

The dump holds ``DUMP_T = b``, and ``DUMP_CARRIER`` and ``DUMP_CODE``, the
values of ``Fp`` and ``Cp`` that became active at ``b``.

5.4 Correlator Pipeline
-----------------------

A channel processes a sample in the stages listed below, counted in clock
cycles from the tick that brings the sample (cycle 0). Ticks are at least
three cycles apart, so the stages of successive samples never meet on one
register.

=====  ==================================================================
Cycle  Stage
=====  ==================================================================
1      Table read at the sample's carrier phase
2      Wipe-off, ``xI`` and ``xQ`` registered
2-4    Tap replicas of the sample, from its code state and the weights
       and spacing in force at its tick, registered for cycles 3 to 5
3-5    Products ``x * r`` of step 0, 1 and 2 (taps VE and E, P and L, VL
       and data P) and the accumulators they add to, registered
4-6    Accumulator adds of step 0, 1 and 2 with saturation
=====  ==================================================================

A commit applied at a boundary ``b`` first reaches the replicas of sample
``b``, so the products of sample ``b - 1`` that are formed after the tick of
``b`` still use the replicas of ``b - 1``.

The dump of a boundary ``b`` is copied in cycle 4 after the tick of ``b``,
from the accumulators and SAT as the last add of sample ``b - 1`` left them,
which is in cycle 3 at the latest. The fields that a commit at ``b`` can
change are taken before it: K, REF_DATA and LAST in cycle 1 and SLEW in
cycle 2. The boundary time is taken in cycle 3 and reaches DUMP_T one cycle
ahead of the status word, so a read that meets it still sees SEQ change.
DUMP_CARRIER and DUMP_CODE are the active words, which change only at a
boundary or a start. The accumulators and SAT clear at the end of cycle 4,
and sample ``b`` adds its first step into the cleared values. DUMP_READY and
the loops' request follow the copy by one cycle, well within the 16 cycles
that the interface specification allows.

6. Tracking Loops
=================

The loops serve one request per channel at most. A request holds a dump, a
commit, or both. The update below runs on a dump of a running channel.
Coefficients, modes and thresholds are copied from the staging registers when
a request with a commit is served, before any update of that request.

6.1 Start, Stop and Restart
---------------------------

A request whose commit is a start initializes the loop state and runs no
update: ``CF = INIT_CARRIER << 16``, ``CR = 0``, ``DF = 0``, no previous
angle, lock metrics and lock flags zero, bump-jump counters zero. It writes
``INIT_CARRIER`` and 0 as pending carrier and code words. A request whose
commit is a stop clears the loop state and writes nothing. A start that ended
with START_LATE is treated as a stop.

6.2 CORDIC
----------

The CORDIC works in vectoring mode on the 32-bit signed pair ``(x0, y0)``
with 36-bit signed registers and a 26-bit angle ``z`` in units of 2^-24 cycle.

1. If ``x0 < 0``: ``x = -x0``, ``y = -y0`` and ``z = 2^23`` for a
   four-quadrant angle or ``z = 0`` for a two-quadrant angle. Otherwise
   ``x = x0``, ``y = y0``, ``z = 0``.
2. For ``i = 0 .. 19``, with ``x`` and ``y`` the values before the step:
   if ``y >= 0``: ``x += y >>> i``, ``y -= x >>> i``, ``z += A[i]``;
   otherwise ``x -= y >>> i``, ``y += x >>> i``, ``z -= A[i]``.
3. The angle is ``z`` wrapped to the signed 24-bit range, and the magnitude
   ``MAG`` is ``x``, which carries the CORDIC gain of about 1.6468.

The angle table ``A[i] = round(atan(2^-i) / (2 * pi) * 2^24)`` is:

2097152, 1238021, 654136, 332050, 166669, 83416, 41718, 20860, 10430, 5215,
2608, 1304, 652, 326, 163, 81, 41, 20, 10, 5.

6.3 Divider
-----------

``DIV(n, d)`` with ``n`` signed and ``d >= 0`` is 0 when ``d = 0``. Otherwise
it is ``sign(n) * q`` where ``q = min(floor(|n| * 2^16 / d), 2^16 - 1)``,
computed by 16 steps of restoring division. Its operands are at most 66 bits
wide and ``|n| <= d`` in every use.

6.4 Discriminators
------------------

The tracked prompt ``(PI, PQ)`` is the pilot prompt, or the data prompt when
``COSTAS`` is set.

- Phase: ``EP`` = CORDIC angle of the prompt, four-quadrant for the pilot,
  two-quadrant for Costas (units 2^-24 cycle).
- Frequency: ``EF = wrap(EP - EP_prev)``, wrapped to the signed 24-bit range
  for the pilot and to the signed 23-bit range for Costas. ``EF`` is 0 when
  there is no previous angle. This equals the four- or two-quadrant
  arctangent of the cross and dot products of successive prompts.
- Code: ``EC = DIV(MAG(E) - MAG(L), MAG(E) + MAG(L))``, pilot E and L taps.
  The spacing and modulation factor of the discriminator is folded into the
  DLL coefficients by software.

6.5 Loop Filters
----------------

Every filter term is ``T(C, e) = (C * e) >>> (24 - s)`` with ``C`` a 32-bit
signed coefficient, ``e`` a discriminator output and ``s`` the scale of the
coefficient's loop, 0 to 15: PLL_SCALE for PLL1 to PLL3, FLL_SCALE for FLL1
and FLL2, and DLL_SCALE for DLL1 and DLL2. The states ``CF``, ``CR`` and
``DF`` are 48-bit signed in units of 2^-16 of an NCO word, and each new state
is saturated to 48 bits. With the carrier loop closed:

``CR = sat_48(CR + T(PLL3, EP) + T(FLL2, EF))``

``CF = sat_48(CF + CR + T(PLL2, EP) + T(FLL1, EF))`` (with the new ``CR``)

``carrier word = sat_32((CF + T(PLL1, EP)) >>> 16)``

This is an FLL-assisted third-order PLL; an FLL weight may be zero. With the
carrier loop open, ``CF = DUMP_CARRIER << 16`` and ``CR = 0``, and no carrier
word is written, so closing the loop continues from the frequency in use.

With the code loop closed:

``DF = sat_48(DF + T(DLL2, EC))``, ``code word = sat_32((DF + T(DLL1, EC) + 2^15) >>> 16)``

The code word and the aiding term ``Ap`` (Section 3.4) round to nearest, with
ties toward plus infinity, while the carrier word floors. A floor in either
would hold the code rate half an LSB (2^-33 chip per sample) low on average,
and the code phase would drift behind the signal.

With the code loop open, ``DF = DUMP_CODE << 16`` and no code word is written.

A loop is designed as coefficients ``C0`` for a scale of 0 and programmed as
``C = round(C0 / 2^s)``, with the smallest ``s`` that keeps every coefficient
of the loop within 32 bits. For a third-order PLL with natural frequency
``w = Bn / 0.7845``, a second-order FLL and a second-order DLL, each with
``w = Bn / 0.53``, integration time ``T`` in seconds and ``fs`` = 30.69 MHz,
the coefficients ``C0`` are listed below.

===========  =========================  ===========  =========================
Coefficient  C0                         Coefficient  C0
===========  =========================  ===========  =========================
PLL1         ``2.4 w 2^48 / fs``        FLL1         ``1.414 w 2^48 / fs``
PLL2         ``1.1 w^2 T 2^48 / fs``    FLL2         ``w^2 T 2^48 / fs``
PLL3         ``w^3 T^2 2^48 / fs``      DLL1         ``1.414 w 2^56 / (fs G)``
\                                       DLL2         ``w^2 T 2^56 / (fs G)``
===========  =========================  ===========  =========================

``G`` is the slope per chip of the normalized early-minus-late output at zero
error, ``R'(d) / R(d)`` of the pilot replica's autocorrelation ``R`` at the
early spacing ``d = DE / 16`` chip. It is -1.07 for BPSK at ``DE = 1`` and
-12.2 for the 6:-2 MBOC pilot at ``DE = 3``, so the DLL coefficients of a
tap pair on the main peak are negative.

The scales cover PLL bandwidths from 2 to 40 Hz, FLL bandwidths from 1 to
20 Hz and DLL bandwidths from 0.05 to 10 Hz at integrations from 1 to 20 ms,
for slopes ``|G|`` from 0.25 to 200 per chip. That range holds every spacing
``DE`` at which the early and late taps see at least 1/8 of the peak
correlation for BPSK, BOC(1,1), BOC(6,1) and MBOC. Over the whole range no
coefficient saturates and every coefficient is at least 100 in magnitude, so
its rounding stays within 0.5%. PLL_SCALE and FLL_SCALE are then 0 and
DLL_SCALE is at most 7.

6.6 Lock Detectors
------------------

Both detectors use the filter ``M = M + ((x - M) >>> LOCK_SHIFT)``.

- Carrier: ``x = DIV(PI^2 - PQ^2, PI^2 + PQ^2)`` (the normalized I^2 - Q^2
  over I^2 + Q^2, in 2^-16). The flag sets when ``M >= CLOCK_ON`` and clears
  when ``M < CLOCK_OFF``.
- Code: ``x = MAG(prompt) >> 4`` of the tracked prompt. The flag sets when
  ``M >= PLOCK_ON`` and clears when ``M < PLOCK_OFF`` (unsigned compare).

A clear flag can only set and a set flag can only clear at an update. A flag
that an update clears is a loss of lock, which sets the channel's bit in
LOCK_LOSS. A start or a stop clears both flags without a loss of lock.

6.7 Bump-jump
-------------

With ``JUMP_COUNT`` not zero, two counters compare the pilot magnitudes on
each update, and a counter at or above ``JUMP_COUNT`` counts as reaching it.
With ``JUMP_COUNT`` zero the counters hold their values. The VE counter increments when ``MAG(VE) > MAG(P)`` and otherwise
decrements unless it is zero. The VL counter does the same with VL. When a
counter reaches ``JUMP_COUNT``, and the dump shows no slew in progress
(``SLEW`` flag clear), the loops command a slew of half a BOC(1,1) subcarrier
period towards the stronger side: -0.5 chip (-128) when the VE counter is the
larger or equal one, +0.5 chip (+128) otherwise. Both counters then clear and
the jump count increments, also when the slew slot refuses the command
because a software slew already holds it. While the dump shows a slew in progress the
counters keep their values and no jump is made.

6.8 Update Order and Budget
---------------------------

The loops serve the requests in the order in which they arrive, and requests
that arrive in the same cycle in channel order, band 0 first. A request that
arrives while an earlier request of its channel waits joins that request. A
request therefore waits behind at most one request of each other channel, in
either band.

One update reads the dump words through the band's dump read port, reading
the status word first and again last. When the sequence number has changed,
the update is abandoned with no state written, LOOP_OVERRUN is set, and the
newer dump, which has its own request, is served later. The loops keep the
sequence number of the last dump served per channel, and a request whose dump
has already been served is dropped without an update. A commit is taken as
soon as its coefficients are copied (for a start, after the pending words are
written), before the update of the same request runs. An update takes at most
1,000 clock cycles. The words computed from the dump of boundary ``k``
are therefore in the pending set well before boundary ``k + 1``.
