=====================================================
odeon-trig: four-channel UART trigger and capture
=====================================================

.. contents::
   :local:
   :depth: 2

1. Overview
===========

odeon-trig is the digital part of a serial trigger and capture front end for a
bench logic analyzer. It decodes every UART frame on ``N_CH`` raw asynchronous
lines, raises ``trig_o`` a fixed one clock (two at OVERSAMPLE 8) after the
stop-bit sample of a frame that matches a byte pattern or shows a line error,
and streams one 64-bit timestamped record per frame to instrument memory
through an AXI4 write-only master. One clock, ``clk_i``, 50 MHz; one active-low asynchronous reset.

::

                 per channel c (x N_CH), ot_channel                     shared
  rx_i[c] -> ot_sync_2ff -> ot_glitch_filter -> ot_uart_rx --frame--> ot_rec_pack
               (every clk)   (steps on tick)      |  ^  (valid/ready)  (round robin,
                                 ^                |  |                  64-bit record)
             ot_tick_gen --------+----------------+  |                      |
             (phase accumulator)                  v  |hit -> record          |
                                                                     ........v................
                                            ot_trig_match            : ot_rec_ring           :
                                                  | hit              : (ot_ram_1r1w 64 x 64) :
                                         .........v..................:      |                :
  arm_i ---------------------------------> ot_capture_ctrl <--------> ot_axi_writer          :
                                         : trig_o, busy_o,     axi_req_o / axi_rsp_i,        :
                                         : 40-bit time base    wr_ptr_o, bus_err_o, wrap_o   :
                                         :............................... ot_capture_path ....:
  cfg_i, cfg_apply_i -> ot_cfg_shadow -> each channel adopts its part at an idle point;
                                         the global part is taken at arm

At OVERSAMPLE 8 each channel also holds ``ot_low_run`` (section 4.6): it
measures the synchronized line's low runs with the tick generator's phase,
for the receiver's long start.

``odeon_trig`` is the top: the configuration shadow, N_CH ``ot_channel``
instances, the record packer and the shared capture path ``ot_capture_path``,
wiring only. ``ot_capture_path`` holds the buffer, the controller and the
writer and their wiring, nothing else (section 7.4): a block's front end and
packer hand it their hits and 64-bit records and take back the time base and
the capture controls. Every unit is one module in one file. The units every
block shares (synchronizer and RAM wrappers, buffer, controller, writer, and
the capture path that holds the last three) and their
package ``ot_pkg`` (global configuration, capture states, the record's common
fields, AXI structs) are in ``rtl/common/``; odeon-trig's own units and its
package ``ot_uart_pkg`` (channel configuration, frame and record layout) are
in ``rtl/uart/``.

1.1 Parameters
--------------

================ ======= ================= ==========================================
parameter        default legal             meaning
================ ======= ================= ==========================================
N_CH             4       1..8              channels (record channel field is 3 bits)
OVERSAMPLE       16      8 or 16           ticks per bit
ACC_W            24      16..32            tick accumulator width; a channel uses
                                           the low ACC_W bits of ``baud_inc``
PRE_DEPTH        32      1..32, a power    pre-trigger records kept; buffer depth is
                         of two            2 x max(PRE_DEPTH, N_CH rounded up to a
                                           power of two) entries, at most 4,096 bits
                                           (section 7.1)
BURST_LEN        16      1..PRE_DEPTH      beats in a full AXI burst
MAX_OUTSTANDING  2       1..2              AXI write bursts awaiting a response
AW_ID            0       4 bits            AWID of every burst
AW_CACHE         0011    4 bits            AWCACHE: normal non-cacheable bufferable
AW_PROT          000     3 bits            AWPROT: unprivileged, secure, data
cfg_t            package struct            configuration type, default
                                           ``ot_uart_pkg::cfg_t`` (``ch`` array of N_CH
                                           ``ch_cfg_t``, ``glb`` of ``glb_cfg_t``)
axi_req_t,       ot_pkg  struct            AXI4 write request and response types
axi_rsp_t
================ ======= ================= ==========================================

The top checks these at elaboration and stops on an illegal set; PRE_DEPTH,
BURST_LEN and MAX_OUTSTANDING are checked inside it by ``ot_capture_path``
(section 7.4), the others by the top itself.

1.2 Top-level ports
-------------------

================= ===== ============== =============================================
port              dir   type           meaning
================= ===== ============== =============================================
clk_i             in    logic          50 MHz clock
rst_ni            in    logic          asynchronous assert, synchronous release by
                                       the integrator
rx_i              in    [N_CH-1:0]     raw, unsynchronized serial lines, idle high
cfg_i             in    cfg_t          configuration, sampled on ``cfg_apply_i``
cfg_apply_i       in    logic          one-clock request to take ``cfg_i``
arm_i             in    logic          level: high = capture armed
trig_o            out   logic          trigger output, from a flop
axi_req_o         out   axi_req_t      AW, W, B-ready; every field from a flop
axi_rsp_i         in    axi_rsp_t      AW-ready, W-ready, B channel
wr_ptr_o          out   [31:0]         byte address after the last acknowledged
                                       burst; 0 from reset until the first arm
ovf_o             out   logic          sticky: a record was dropped (buffer full)
bus_err_o         out   logic          sticky: SLVERR or DECERR seen
busy_o            out   logic          capture armed, flushing or bursts in flight
wrap_o            out   logic          sticky: the memory ring has wrapped
done_o            out   logic          sticky: the capture stopped on its
                                       ``post_count`` and its flush ended
                                       (section 7.3)
trig_addr_o       out   [31:0]         byte address of the trigger record in
                                       memory (section 8)
trig_addr_valid_o out   logic          ``trig_addr_o`` holds: the trigger
                                       record's burst was acknowledged OKAY
                                       (both from flops)
================= ===== ============== =============================================

``cfg_i``, ``cfg_apply_i`` and ``arm_i`` are synchronous to ``clk_i``. Sticky
flags clear when an arm takes effect (section 7).

1.3 Conventions
---------------

Every unit is registered: a "cycle" is one ``clk_i`` period, and a value
"in cycle n" is what a flop holds between rising edges n and n+1. All
behaviour below is stated per cycle so that a cycle-based model reproduces the
RTL bit for bit. A *tick* is a cycle in which the channel's ``tick`` flop is 1.

1.4 Integration rules
---------------------

What the block relies on and the integrator provides:

* ``rst_ni`` asserts asynchronously and is released synchronously to
  ``clk_i`` (a reset synchronizer outside the block); every flop that matters
  is reset, so nothing depends on power-up values.
* ``cfg_i``, ``cfg_apply_i`` and ``arm_i`` come from flops clocked by
  ``clk_i``. ``cfg_i`` is sampled in every cycle in which ``cfg_apply_i`` is
  high, so it must be stable and complete in those cycles (a one-cycle apply
  is the normal use). The global part is latched only at an arm: apply first,
  then arm.
* ``rx_i`` lines are asynchronous and idle high; an unused input is tied high
  or its channel left disabled.
* The AXI4 slave follows the AXI4 write rules: one B response per accepted
  burst, in order for the single ID, never before the burst's last W beat.
  ``ring_base`` and ``ring_size`` are multiples of 8 (bits 2:0 are ignored) and
  ``ring_base + ring_size`` does not pass 2^32. ``rst_ni`` is also the AXI4
  interface's ARESETn, so the slave and interconnect are reset with it.
* Timestamps wrap after 2^40 clocks (about 6.1 hours at 50 MHz); software that
  captures longer unwraps them (section 6).

2. Configuration
================

2.1 Per-channel fields (``ch_cfg_t``, one per channel in ``cfg_t.ch``)
----------------------------------------------------------------------

================ ======= ======== ==================================================
field            width   reset    meaning and out-of-range handling
================ ======= ======== ==================================================
enable           1       0        0: receiver only in its idle states (section
                                  2.3), no frames, no triggers
baud_inc         32      0        tick accumulator increment (section 3); bits
                                  ACC_W and up are ignored (cleared at adoption);
                                  an enabled channel whose low ACC_W bits are 0
                                  adopts as disabled
data_bits        4       8        5..9; below 5 reads as 5, above 9 as 9
parity           2       NONE     0 none, 1 even, 2 odd; 3 reads as none
two_stop         1       0        0: one stop bit, 1: two
pat_len          3       0        0..4 pattern bytes, 0: no pattern trigger;
                                  5..7 read as 4
pat_byte[0..3]   4 x 9   0        pattern, byte 0 first in time
pat_mask[0..3]   4 x 9   0        1 = compare this bit; bits at and above
                                  ``data_bits`` are never compared
trig_parity_en   1       0        parity error fires a trigger
trig_framing_en  1       0        framing error (first stop bit low) fires a trigger
trig_break_en    1       0        break fires a trigger
idle_gap         8       0        idle bit times that mark the next frame ``gap``;
                                  0: off
================ ======= ======== ==================================================

Clamping is applied when a channel adopts its configuration; the active copy
holds legal values only. A channel with no ticks could never finish a frame,
so ``enable`` with a zero increment reads as disabled. The clamp, one function
of the pending channel part: ``baud_inc`` bits ACC_W and up cleared;
``enable`` cleared when the remaining ``baud_inc`` is 0; ``data_bits``,
``parity`` and ``pat_len`` mapped as in the table; every other field copied
as it is (pattern and mask bits at and above ``data_bits``, the pattern of a
channel with ``pat_len`` 0 and every field of a disabled channel included).

2.2 Global fields (``glb_cfg_t``, ``cfg_t.glb``)
------------------------------------------------

============== ===== ===== =========================================================
field          width reset meaning
============== ===== ===== =========================================================
ring_base      32    0     memory ring start, byte address; bits 2:0 are ignored
ring_size      32    0     memory ring length in bytes; bits 2:0 are ignored;
                           below 8 no burst is ever issued: after the
                           trigger the buffer fills, then records are
                           dropped with ``ovf_o``
pre_depth      6     0     pre-trigger records kept, 0..PRE_DEPTH; larger reads as
                           PRE_DEPTH
trig_mode      1     LEVEL 0 LEVEL, 1 PULSE (section 6.3)
flush_timeout  16    0     clocks a short burst waits for more records; 0: at once
post_count     32    0     records stored after the trigger record, then the
                           capture stops by itself (section 7.2); 0: no limit,
                           the capture runs until ``arm_i`` falls
trig_count     16    0     the trigger fires on the n-th trigger event of a
                           capture (section 5.3); 0 and 1: the first
============== ===== ===== =========================================================

``ring_base + ring_size`` must not pass 2^32 (not checked).

2.3 When a change takes effect
------------------------------

``cfg_apply_i`` high in cycle *a* copies all of ``cfg_i`` into the pending
copy in ``ot_cfg_shadow`` at the end of cycle *a* and sets one pending flag per
channel. A later apply before adoption replaces the pending copy (the latest
apply wins).

A channel is at an **idle point** in every cycle in which no frame is in
progress: receiver in HUNT (whatever the line level), BREAK_WAIT or
LINE_WAIT, and every cycle of a disabled channel (whose receiver is always in
one of those states). At OVERSAMPLE = 8 a HUNT cycle in which a start may go
straight to DATA is not one (a long start past its re-qualification tick, or
a deferred start on that tick, whatever it reads; section 4.3, HUNT). A channel *adopts* in any cycle in which its pending
flag is set and it is at an idle point (or in any cycle when the settings
are unchanged, below). In that cycle it copies the pending
channel part (clamped) into its active configuration and clears its flag;
the new settings are used from the next cycle on. An idle channel therefore
runs on the new settings from cycle *a+2*. A channel in a frame finishes that
frame under the old settings. An apply in the same cycle as an adoption
leaves the flag set, so the channel adopts the newer copy at its next idle
point.

Per cycle, with ``pend`` the channel's pending flag, ``idle`` the receiver's
idle flag (section 4.5: its state HUNT, BREAK_WAIT or LINE_WAIT, but for the
8x start just named), and ``same`` the
clamped pending part being equal to the active configuration in every field
and bit::

    adopt  = pend & (idle | same)    the flag clears (adopt_o)
    change = adopt & !same           the active copy loads, the trigger
                                     history clears, the receiver stays
                                     out of START

So an adoption that changes the settings happens only at an idle point.

* **Adoption wins over a start.** In a cycle with ``change`` the receiver
  does not leave HUNT, and the start comes in a later cycle under the new
  settings (section 4.3, HUNT, "Deferred start"). At OVERSAMPLE = 16 a line
  still low in the next cycle starts the frame then, its timestamp the
  latched edge (section 4.4). At OVERSAMPLE = 8 the start comes in the first
  cycle without a change, placed as it would have been in the cycle it was
  deferred from, whatever ticks the cycles between hold: samples, timestamp
  and gap flag (the gap condition of the idle time before it is taken there,
  with the ``idle_gap`` then in force). A frame therefore starts and ends
  under one set of settings. An unchanged adoption does not hold the
  receiver: a start in that cycle goes ahead.
* An adoption in BREAK_WAIT or LINE_WAIT leaves the receiver in that state:
  it creates no record, and "one break record, then none until the line
  idles" still holds, counted in the new bit time from then on.
* **Unchanged settings.** A channel whose clamped pending part equals its
  active configuration adopts at once, in any receiver state, and the
  adoption changes nothing: the trigger history, the pattern compare in
  flight and the receiver are untouched; only the pending flag clears. So an
  apply that changes only another channel or the global part never disturbs a
  channel. An adoption that changes the settings clears the trigger history
  (section 5).

The global part is taken from the pending copy when an arm takes effect
(section 7) and held until the next one.

3. Tick generator (``ot_tick_gen``)
===================================

A fractional phase accumulator: ``acc`` is ACC_W bits, reset 0. Every cycle

::

    {carry, acc_next} = acc + baud_inc        (ACC_W+1 bits)
    acc  <= acc_next
    tick <= carry                              (tick is a flop, reset 0)

So after N clocks from reset, with a constant increment, exactly
``floor(N * baud_inc / 2^ACC_W)`` ticks have been seen: the remainder is never
discarded and the long-run rate has no drift, only the increment's rounding
error. The tick rate is ``f_clk * baud_inc / 2^ACC_W``.

ACC_W = 24 covers tick periods up to 2^16 clocks with eight guard bits of
fraction below them, the guard-bit rule of "UART Communication Link
Implementation with Verilog HDL on FPGA", section "Baud Rate Generator".
ACC_W is a parameter from 16 to 32: the generator adds the low ACC_W bits of
``baud_inc``; a wider accumulator gives finer rate steps (at ACC_W = 32 the
115,200 x 16 increment is 158,329,674, 0.0 ppm off), a narrower one saves
flops at coarser steps (at ACC_W = 16, 2,416, +34 ppm off).

Worked example, 115,200 baud x 16 from 50 MHz::

    baud_inc = round(115200 * 16 * 2^24 / 50e6) = 618,475
    clocks per tick = 2^24 / 618,475 = 27.127     (27 or 28, never other)
    rate error = 618475 / (115200*16*2^24/50e6) - 1 = -0.47 ppm

A change of ``baud_inc`` keeps ``acc`` (phase continuity). ``baud_inc = 0``
gives no ticks. With ``baud_inc > 2^(ACC_W-1)`` ticks may come on
consecutive cycles; every unit after the generator accepts that (top rate,
``baud_inc = 2^ACC_W - 1``: a tick in every cycle but one in 2^ACC_W); at
OVERSAMPLE 8 target 3 needs a tick period of two clocks or more
(``baud_inc`` at most 2^(ACC_W-1)).

The generator runs whatever ``enable`` is. Its accumulator is also an
output (``phase``, the flop ``acc``), which the low-run measure reads at
OVERSAMPLE 8 (section 4.6).

4. Receive front end and receiver
=================================

4.1 Synchronizer (``ot_sync_2ff``)
---------------------------------

Two flops on every clock, both reset to 1 (idle line). ``sync`` in cycle n is
``rx_i`` as sampled by the rising edge two edges earlier. Nothing else reads
``rx_i``. The wrapper is the only place a library synchronizer cell would go.

4.2 Glitch filter (``ot_glitch_filter``)
---------------------------------------

The saturating two-bit counter of "UART Communication Link Implementation with
Verilog HDL on FPGA", section "UART Receiver", stepped only on ticks, with
one clock sample more to a flip. ``cnt`` resets to 3, ``line_q`` to 1,
``prev`` (``sync`` one cycle earlier) to 1, ``pre[1:0]`` (``prev`` at each
of the last two ticks, ``pre[0]`` the newer) to ``2'b11`` and ``flip_wait``
to 0. The output is::

    line = flip_wait ? sync : line_q

In a cycle with ``flip_wait`` set (the flip of the last tick waits for this
sample): if ``sync != line_q`` the flip completes, ``line_q <= sync`` and
``cnt`` saturates at that level; otherwise it is abandoned and ``cnt``
stays one short of it. ``flip_wait`` clears. Then, on a tick (in a ``flip_wait``
cycle from the count just decided), with ``v`` the level a saturation
would flip to::

    cnt_next = (sync == 1) ? min(cnt + 1, 3) : max(cnt - 1, 0)
    flip     = cnt_next == (v ? 3 : 0) and v != line_q
    flip & pre[1] == v   ->  line_q <= v, cnt <= cnt_next
    flip & pre[1] != v   ->  cnt <= one short of cnt_next (2 or 1), flip_wait <= 1
    otherwise            ->  cnt <= cnt_next
    pre <= {pre[0], prev}

Off ticks ``cnt``, ``line_q`` and ``pre`` hold; ``prev`` follows ``sync``
every cycle. A flip therefore needs three net tick samples of the new level
and one clock sample of it beyond the three ticks that ended the count:
the clock before the tick two ticks back, or the clock after the third.

**Pulses under two ticks.** Three consecutive ticks span ``floor(2P)`` or
``ceil(2P)`` clocks (P the tick period in clocks, section 3), and a pulse
shorter than 2P clocks is seen on at most ``ceil(2P)`` clock samples. Such a
pulse reaches three tick samples only when it starts on the clock of the
first and ends on the clock of the third, so it covers no clock sample
beyond them and never flips the output: on an idle line it never starts a
frame, and in a bit it never changes the bit at OVERSAMPLE = 16 (the first
half of target 3; the second, at 8x, is the vote of section 4.3).

**Edges.** On a clean line both edge polarities flip on the third tick
sample of the new level: at that tick when the new level was already on the
clock before the first of the three, else in the next cycle through
``line = sync``, which the receiver sees in the same cycle as it would a flip
at the tick. So ``line`` is the same in every cycle as the plain counter's on
a clean line, and bit centres are preserved. A pulse next to a real edge
does move that edge's flip: up to five ticks later (a pulse of the old level
in the first samples of the new bit; five when the edge falls on a tick's
clock, so that the flip waits for the clock after the third tick, and the
pulse begins on that clock) or two earlier (a pulse of the new level just
before the edge). At OVERSAMPLE = 16 the sample point, eight
ticks from either edge, absorbs that; at OVERSAMPLE = 8 it would not, and the
receiver takes its bit values from the synchronized line instead (section
4.3, "Sampling at OVERSAMPLE = 8").

**Set.** At OVERSAMPLE = 8 the receiver can set the filter to the high
level (``set``, section 4.3, STOP1): in a cycle with ``set`` the decided
state is ``cnt = 3``, ``line_q = 1`` and no waiting flip, in place of the
rules above, and this cycle's tick, if any, steps the count from there.
The output in that cycle is unchanged; from the next it is 1. At
OVERSAMPLE = 16 ``set`` is 0.

4.3 Receiver (``ot_uart_rx``)
----------------------------

The receiver sees the filtered ``line`` (the filter's output in the current
cycle, section 4.2: before any update made by this cycle's tick) and counts ticks with
``tcnt``. Let OS = OVERSAMPLE and HALF = OS/2; NB = data_bits (5..9). The
**sample value** ``bv`` is what the start re-qualification and every data,
parity and stop sample read: ``bv = line`` at OS = 16, the majority vote of
the synchronized line at OS = 8 (defined below, "Sampling at OVERSAMPLE =
8"). Start detection, LINE_WAIT, BREAK_WAIT and the idle-gap count read
``line`` at both.

::

                    enable & line==0
          +------+ -----------------> +-------+  tick & tcnt==HALF-1 & bv==1
   reset->| HUNT |                    | START |------------------------------+
          +------+ <------------------+-------+   (false start: no record)   |
            ^  ^                          | tick & tcnt==HALF-1 & bv==0      |
            |  |                          v                                  |
            |  |   tick & tcnt==OS-1  +------+   NB bits sampled            |
            |  |   (sample bit i)     | DATA |--------+                     |
            |  |                      +------+        | parity!=none        |
            |  |                          |  none     v                     |
            |  |                          |       +--------+                |
            |  |                          |       | PARITY |                |
            |  |                          v       +--------+                |
            |  |                      +-------+ <----+                      |
            |  +--- one stop bit -----| STOP1 |  stop strobe                |
            |  +--- two_stop -------> +-------+                             |
            |  |                          | break                           |
            |  +------- +-------+         v                                 |
            |    tick & | STOP2 |    +------------+  OS consecutive ticks   |
            |   OS-1    +-------+    | BREAK_WAIT |---- with line==1 ---> HUNT
            +--------------------------------------------------------------+

(Not drawn: a frame completing with its last stop sample 0 goes to
LINE_WAIT, which returns to HUNT once the line is high; a disabled receiver
in HUNT with the line low goes to LINE_WAIT as well.)

Per cycle, in each state:

HUNT
  ``tcnt <= 0``, except in a deferred start (below). If ``enable`` and
  ``line == 0`` and this is not an adoption cycle (section 2.3): go to
  START, with ``tcnt <= 0`` at OS = 16 and ``tcnt <= lead`` at OS = 8
  (below). A tick in this cycle is not counted: ``tcnt`` counts the ticks
  after it. At OS = 8 a **long start** (below, "Long start") also starts a
  frame, on a high filtered line: to START, or to DATA. If ``enable == 0``
  and ``line == 0``: go to LINE_WAIT, so that a channel enabled while its
  line is low starts its first frame on a real falling edge, never on the
  middle of a low stretch.

  **Deferred start** (OS = 8). A cycle *W* in which a start would come but
  an adoption holds it (section 2.3) places the start as a start in *W*
  would be placed: ``defer`` (reset 0) sets, ``tcnt`` loads what the start
  would load, and the start's timestamp and staleness (section 4.4), gap
  flag ("Idle gap", below) and ``shift`` are taken; *W*'s tick is not
  counted. In each later cycle in HUNT with ``defer`` and ``enable``, a tick
  counts as in START (``tcnt`` wrapping at OS - 1 on its way to HALF-1), and
  the tick on which START would take the re-qualification (``tcnt ==
  HALF-1``) takes it there: if it reads 1 it is a false start (``defer``
  clears, nothing starts, the idle count clears; a long start with its
  start edge in reserve starts straight to DATA placed for that edge
  instead, "Long start"); else the frame starts in
  that cycle straight to DATA with ``tcnt <= 0`` and bit index 0, a vote
  left to the next clock sample settling as in START. Any other such cycle
  that is not an adoption cycle starts the frame, to START with ``tcnt``
  counted on by its tick. So the samples lie where a start in *W* would
  have put them, whatever ticks the adoption cycles and the start cycle
  hold. ``defer`` clears in the start cycle, on a false start and in a
  cycle without ``enable`` (``tcnt <= 0`` then). At OS = 16 there is no
  ``defer``: a line still low after the adoption cycle starts the frame with
  ``tcnt <= 0`` as any start.

  A HUNT cycle with ``enable`` in which a start goes straight to DATA is not
  an idle point (section 2.3): one with ``defer``, a tick and ``tcnt ==
  HALF-1`` (whatever the re-qualification reads), and a long start to DATA
  (below). The channel adopts no change in it, so no such start is
  deferred; ``idle`` is 0 in it (section 4.5), and the receiver starts the
  frame there whatever ``adopt_i``.

START
  On a tick: if ``tcnt == HALF-1`` then, if ``bv == 0``, go to DATA with
  ``tcnt <= 0`` and bit index 0; else **false start**: back to HUNT, nothing
  is recorded, no trigger, no history change (at OS = 8 a vote decided by
  the next clock sample can turn the DATA into a false start one cycle
  later, below). At OS = 8 a 1 at the tick of a long start that keeps its
  start edge in reserve is no false start: the frame goes on to DATA placed
  for that edge (below, "Long start"). Otherwise ``tcnt++``.

DATA
  On a tick with ``tcnt == OS-1``: sample ``bv`` as data bit *i* (LSB
  first), ``tcnt <= 0``; after bit NB-1 go to PARITY if parity is enabled,
  else to STOP1. Other ticks: ``tcnt++``.

PARITY
  On a tick with ``tcnt == OS-1``: sample ``bv`` as the parity bit, ``tcnt <= 0``, go to
  STOP1. Even parity: data bits plus parity bit hold an even number of ones;
  odd: an odd number. A mismatch is a **parity error**.

STOP1
  On a tick with ``tcnt == OS-1``: the **first stop sample tick**, ``tcnt
  <= 0``. At OS = 16 the stop sample ``s`` is ``bv`` and this cycle is the
  **stop strobe**. At OS = 8 the stop sample is settled by the next clock
  sample (below) and the stop strobe is the next cycle, still in STOP1.
  Classification in the strobe cycle:

  * **break**: every data bit 0, the parity bit (if any) 0, and ``s == 0``.
    A break has ``data = 0`` and neither error flag.
  * **framing error** (first stop bit): ``s == 0`` and not a break.
  * parity error as above, and not a break.

  Then, from the strobe cycle: break → BREAK_WAIT; else if ``two_stop`` →
  STOP2; else the frame is complete → HUNT if ``s == 1``, LINE_WAIT
  otherwise. At OS = 8 the vote can read the last stop bit high while the
  filter has not passed its high level: after a 0 bit, a pulse under two
  ticks in the stop bit leaves the count short of 3 at the decision (in a
  stop bit of seven tick samples it never reaches 3). A completion with
  ``s == 1`` and ``line == 0`` therefore **sets** the filter (section 4.2)
  and clears the edge lock (section 4.4): the receiver hunts on a high
  line, and the next start edge is taken and flips the filter like any
  other. It does so also for a frame that is dropped (section 4.4), as
  the receiver still follows the line. ``tcnt`` is 0 after the strobe cycle, except that
  a tick in an OS = 8 strobe cycle that goes to STOP2 counts (``tcnt <=
  1``): the second stop sample stays one bit after the first.

STOP2
  On a tick with ``tcnt == OS-1``: the **second stop sample tick**, ``tcnt
  <= 0``. Its sample ``s`` is decided as the first one's, in that cycle at
  OS = 16 and in the next at OS = 8 (the second stop's decision cycle):
  ``s == 0`` sets the framing error; the frame is complete → HUNT if ``s ==
  1`` (at OS = 8 with the set of STOP1 when ``line == 0``), LINE_WAIT
  otherwise; ``tcnt`` is 0 after it.

LINE_WAIT
  ``tcnt <= 0``; in the first cycle with ``line == 1`` go to HUNT (enabled
  or not). A stop bit that is still low at its sample would otherwise be
  taken for the next start bit and give a record that no start edge began;
  after a framing error the receiver resynchronizes on the next start edge
  instead.

BREAK_WAIT
  On a tick: if ``line == 1``, ``tcnt++``, and when ``tcnt == OS-1`` go to
  HUNT; if ``line == 0``, ``tcnt <= 0``. So the line must stay high for OS
  consecutive ticks (one full bit time). A break therefore gives exactly one
  record however long it lasts.

Sampling points, in ticks counted from the HUNT→START cycle (the filtered
start edge; tick 1 is the first tick after that cycle); ``k`` = bit index
from 0::

  ============================ =================== ======================
  sample                       OVERSAMPLE = 16     OVERSAMPLE = 8
  ============================ =================== ======================
  start re-qualification       tick 8              tick 4 - lead
  data bit k                   tick 24 + 16k       tick 12 + 8k - lead
  parity (if any)              tick 24 + 16 NB     tick 12 + 8 NB - lead
  first stop                   previous + 16       previous + 8
  second stop                  previous + 16       previous + 8
  ============================ =================== ======================

**Sampling at OVERSAMPLE = 8.** A bit is eight ticks, and a pulse under two
ticks next to an edge moves the filter's flip by up to five (section 4.2): a
sample of ``line`` at a fixed distance from the flip can then land in the
neighbouring bit. At OS = 8 the receiver therefore anchors the bit timing
at a start edge estimated from the synchronized line and votes each sample
from it. These registers are updated on every tick in every state, also in
the HUNT→START cycle (reset values in brackets):

* ``hist[3:0]`` (``4'b1111``): the four previous tick samples of ``sync``,
  ``hist[0]`` the newest. On a tick: ``hist <= {hist[2:0], sync}``.
* ``phist[3:0]`` (``4'b1111``): for each of them the clock sample before
  it, ``sync_prev`` at its tick (section 4.4). On a tick: ``phist <=
  {phist[2:0], sync_prev}``.
* ``nhist[1:0]`` (``2'b11``): the clock samples after ``hist[1]`` and
  ``hist[0]``, ``sync`` in the cycle after each one's tick. ``n0``, the
  clock sample after ``hist[0]``, is this cycle's ``sync`` where the
  previous cycle had a tick, else ``nhist[0]``. In a cycle after a tick,
  ``nhist[0] <= sync``; on a tick, ``nhist[1] <= n0``.
* ``age`` (4 bits, 15): ticks since the raw start edge, saturating at 15.
  On a tick: ``age <= 0`` if the edge register of section 4.4 has loaded
  since the last such reset, in this cycle or before (the start edge's
  first tick, whatever it samples), else ``age <= min(age + 1, 15)``.
  ``edge_new`` (reset 0) holds that the edge register has loaded and no
  tick has taken it yet.
* ``next_age`` (4 bits, 15): ticks since the *next edge*, the first
  falling edge of ``sync`` after the start edge that comes in a cycle with
  ``line == 1`` while the edge register is locked (section 4.4); saturating
  at 15.
  On a tick: ``next_age <= 0`` when ``age`` resets, and when ``next_wait``
  is set and such an edge came in this cycle or is pending (``next_new``):
  the next edge's first tick, whatever it samples; then ``next_wait``
  clears. Else ``next_age <= min(next_age + 1, 15)``. ``next_wait`` (reset 0) sets when the edge register loads,
  also in a cycle whose tick takes a pending next edge; ``next_new`` (reset
  0) sets on such an edge while ``next_wait`` is set and clears when a tick
  takes it or the register loads. Without a next edge ``next_age == age``.
* ``shift`` (2 bits, 0): ``bound - est`` (below) of the frame, taken in the
  cycle that places it (its HUNT→START cycle, or *W* of a deferred start): the ticks by which its samples lie after its bound
  edge *Z* (below; at most 2).
* ``edge_in_frame``, ``edge_at_stop`` (reset 0): where the start edge lies,
  decided on the tick that resets ``age`` (both clear when the register
  loads without that tick). *S* is the previous frame's **stop reference
  tick**: the tick of its last stop bit (the first stop's with one stop
  bit, the second's with two) on which ``tcnt == 7 - shift``, its last
  stop sample tick as it would lie for the frame placed at *Z*.
  ``edge_at_stop`` if the tick is *S* or the first tick after *S*; else
  ``edge_in_frame`` if the receiver is in DATA, PARITY, STOP1 or STOP2 and
  *S* has not come, i.e. before *S*.
* ``stop_gap`` (reset 0): ``sync`` was 1 on the tick *S* or on the first
  tick after it: on *S* it loads ``sync``, on the next tick it ORs ``sync``
  in.

In every cycle, with the five votes ``s = {hist[3], hist[2], hist[1],
hist[0], sync}`` (oldest first) and ``p = {phist[3], phist[2], phist[1]}``
the clock samples before the first three, ``n = {nhist[1], n0}`` the clock
samples after ``s[2]`` and ``s[3]``, let ``v = majority(s)`` (1: three or
more ones) and call a *bare run* the case in which exactly three votes are
``v``, they are consecutive, ``s[j], s[j+1], s[j+2]``, ``p[j] != v``, and,
for j = 0 or 1, ``n[j] != v``::

    bare run at j = 0 or 1 (its last vote is not this tick's):   bv = !v
    bare run at j = 2 (hist[1], hist[0], sync):                   newest run
    otherwise:                                                    bv = v
    base  = next_age                          if edge_in_frame and stop_gap
            max(next_age, age - 2)            else if edge_in_frame or edge_at_stop
            age                               otherwise
    bound = next_age if edge_in_frame and stop_gap, else age
    est   = min(base, max(4, bound - 2))      (at most 5)
    lead  = est - 2                           (read in the cycle that places the start)

with ``age`` and ``next_age`` read capped at 7 (``min(age, 7)``) in ``base``,
``bound`` and ``est``. The long start (below) reads ``lbase = next_age``
as it is, not capped, in place of all three.

This is section 4.2's extra clock sample: three votes of one level count as
a majority only when that level also held on the clock before the first of
them, or on the clock after the last. A pulse shorter than two ticks that
covers three tick samples starts on the clock of the first and ends on the
clock of the third (section 4.2). For a bare run that ends on the sample
tick itself the clock after it is the next cycle's ``sync``, so the
**newest run** is decided by it, one cycle after the tick:

* A data or parity sample takes ``bv = v`` at the tick and marks it
  (``late_fix``, one cycle); in the next cycle the sample becomes that
  cycle's ``sync``, with its effect on ``data``, the parity error and the
  break check (a data or parity bit counts towards the break check only
  from then). ``data_o`` shows the final bit in that cycle already, which is
  the ``data_done`` cycle of the last data bit.
* The start re-qualification goes on to DATA at the tick; in the next cycle,
  if that cycle's ``sync`` is 1, it is a **false start** there instead
  (HUNT, as at the tick; the idle count clears).
* A stop sample keeps ``bv`` and whether it is a newest run at its tick
  (``stop_vote``, ``stop_late``). Every stop sample is decided in the next
  cycle, settled or not: ``s = sync`` of that cycle for a newest run, else
  the kept ``bv``. That cycle is the stop strobe of the first stop bit and
  the decision cycle of the second, so the trigger comes a fixed two
  clocks after the first stop sample tick for every frame (section 5.2).

So a pulse shorter than two ticks among five votes that are otherwise all of
the bit's level never outvotes the start bit, a data bit, the parity bit or
a stop bit (the second half of target 3 at OVERSAMPLE = 8; the margins below
say when the five votes are the bit's own). On a clean line with one edge
inside the five votes, the bare run is the newest one and the clock after it
has its level, so every sample is the plain majority.

``bv`` is read only on sample ticks; there it votes the tick sample of that
cycle and the four before it.

With *E* the last tick before the HUNT→START cycle (the filter's flip, for a
frame that starts at once), the samples are placed for a start edge whose
first tick is tick ``E - est``. With *A* the start edge's first tick (the
first tick at or after the edge, whatever it samples, section 4.4) and *B*
the next edge's (*B* = *A* when none
came), each taken no more than seven ticks before *E* (the ages are capped),
they follow the base edge *Y*:

  ====================== ==================== =====================================
  start edge             *Y*                  which is right when
  ====================== ==================== =====================================
  before *S*, the line   *B*                  a low pulse in the stop bit, with the
  high on *S* or the                          next frame right behind it, made the
  tick after it                               start edge: *B* is the frame's own
  before *S* otherwise;  ``min(B, A + 2)``    the same with the pulse on the stop
  on *S* or the tick                          sample or after it (placed for *B*,
  after it                                    or one tick before it for a pulse
                                              on *S* - 1 to *S* + 1); *A* for a
                                              high pulse early in the start bit
  later                  *A*                  a start edge after the stop bit
  ====================== ==================== =====================================

and are placed for ``max(Y, min(E - 4, Z + 2))``, with *Z* = *B* in the
first row and *A* otherwise: for *Y*, or later when the flip
came more than four ticks after it, but no later than two ticks after *Z*.
A low pulse on an idle line just before a start edge makes *A* early, and
``E - 4`` bounds how early; a high pulse early in the start bit delays the
flip by up to five ticks, and the two-tick limit bounds how late that moves
the samples. A pulse that made the start edge has left the filter short, so
that it flips up to two ticks early; the real start edge comes while the
edge register is locked, on a high filtered line. On a clean line *B* = *A*
= ``E - 2``, ``est == age == 2`` and ``lead == 0``. A start edge before *S*
or on it also comes from a sender fast by two ticks a frame or more; a
high pulse early in its start bit then moves its samples up to two ticks
later, or to the pulse's end when the pulse covers *S* or the tick after
it. A frame whose samples lie after *Z* (moved towards the flip, or
towards *B* in the second row) takes *S* from *Z*, not from its samples
(``shift``): a high pulse early in its start bit is as likely a cause as a
pulse before it, and the frame right behind it is then judged against
where its stop bit lies for its own start edge, so that placements do not
add up along back-to-back frames.

A low pulse before the edge can leave the filter so short that it flips
with ``est`` 0 or 1; so can the first start edge after an enable, which is
taken whatever the filter had counted before it (section 4.4). ``lead`` is
then -2 or -1: ``tcnt`` starts at ``8 + lead`` and wraps to 0 on its way to
HALF-1, so the re-qualification still comes on tick ``4 - lead`` and the
samples are placed for that edge. A lead of 3 starts START at HALF-1: the
re-qualification comes on the first tick after the HUNT→START cycle.

``lead`` moves every sample of the frame ``lead`` ticks earlier.

Timing, for a start bit whose first tick is tick *a* (the edge
lies between ticks *a*-1 and *a*), a clean line at the nominal rate, and
position *m* = 0 for the start bit, 1..NB for the data bits, then parity and
stops (each bit's samples are ticks ``a+8m`` to ``a+8m+7``, its indices 0 to
7): the filter flips on tick ``a+2``, the HUNT→START cycle follows it,
``age == 2`` and ``lead == 0``::

  ================= ====================== ==================================
  position m        sample tick            voted samples
  ================= ====================== ==================================
  0 (start)         a + 6                  a+2 .. a+6 (indices 2..6)
  m = 1..           a + 8m + 6             a+8m+2 .. a+8m+6 (indices 2..6)
  ================= ====================== ==================================

Margins derived from it, in ticks, for one pulse under two ticks per frame
(either level):

* In a bit: the pulse replaces at most three of the five votes, and a bare
  run of three is overturned, so the bit value holds while the five votes
  are the bit's own samples. With a bit edge on a tick's clock, a bit's
  first and last tick samples (indices 0 and 7) can fall in the
  neighbouring bit; indices 1..6 cannot. A bit with a pulse of its own
  therefore holds for a placement within -1..0 ticks (the votes on indices
  1..6); a clean bit, whose vote across one edge equals its middle sample,
  for -3..+2.
* At the start edge: a low pulse in the previous frame's last stop bit,
  with the frame right behind it, moves the estimated edge by -1..0 ticks
  (-1 for a pulse from *S* - 1 to *S* + 1, or where the frame's first
  tick comes three ticks after *S*); a high pulse in the start bit by
  0..+2 from *A* (the filter's flip alone would move by -2..+5), also
  behind such a stop bit, and also where the pulse covers the edge's
  first tick samples; a low pulse on an idle line just before the edge by
  -3..0. A frame with a pulse in a data, parity or stop bit,
  behind a clean stop bit or one with a pulse, is therefore placed within
  the -1..0 that bit allows; a frame whose pulse lies in its start bit has
  clean data bits. A start bit whose pulse keeps the filter from
  passing its low level starts on the long start (below), placed for its
  own edge, whichever row of the table above its start edge falls in.
* On a clean line the vote across one edge equals its middle sample (index
  4, taken 4 to 5 ticks after the edge), so the rate tolerance is that of a
  single sample placed there.
* These hold at the nominal rate for tick periods of two clocks or more
  (section 3): a pulse under two ticks then covers at most three tick
  samples. A pulse on an idle line less than three ticks before a start
  edge counts as that frame's pulse.

**Long start.** The filter passes a low level only after three of its tick
samples (section 4.2), and a high pulse under two ticks can leave a start
bit fewer on either side of it: a start bit of seven tick samples (possible
where the tick period is not a whole number of clocks) with the pulse on
exactly its third to fifth keeps two low samples before the pulse and two
after it, the count never reaches 0 and, with data bit 0 high, the filter
does not pass that start bit at all. The pulse lasts less than two of the
bit's eight tick periods, so one of the two low runs lasts more than three:
it is *long* (section 4.6), which no pulse under two ticks is. The receiver
therefore also starts a frame from a long low run that the filter has not
passed:

* ``long_seen`` (reset 0): ``long`` was 1 in a cycle since the last tick.
  It sets in a cycle with ``long`` and no tick, and clears on every tick.
* ``long_start`` (reset 0) is 1 in the cycle after a tick in HUNT with
  ``enable`` and no ``defer`` that starts no frame and places none itself,
  with ``long`` or ``long_seen`` and with ``edge_lock`` set (section 4.4; a
  low run that began while the channel was disabled leaves it clear, and is
  no start bit: see HUNT), and 0 in every other cycle.
* A cycle in HUNT with ``enable``, no ``defer``, ``line == 1``,
  ``long_start`` and ``lbase`` at most 7 (``lbase = next_age``, below; the
  ages saturate only at 15) is a **long start** if its re-qualification
  (below) holds; in an adoption cycle it is deferred as above. A cycle
  with ``line == 0`` starts as above, whatever ``long_start``.

On a low run that the line keeps, with the increment constant since the
generator's last tick before the run, the filter flips no later than the
first tick at or after the cycle in which ``long`` first holds: the run then
covers three tick samples and a clock beyond them. So a long start comes
only for a run that ended before the filter passed it, in the cycle after
the third tick at or after the run's first clock, where a clean start bit's
flip would come: the run's first tick is two ticks before the arming tick.
The samples are placed for *Y*, the start bit's own edge, without the bounds
of ``est`` and without the table of *Y* above. With ``lbase = next_age``
(read as it is, to 15), the ticks since the edge a long start is placed for
(*Y*, but for the one case below where *Y* is kept in reserve):

* ``lbase`` 5 or less: go to START with ``tcnt <= lbase - 2`` (``lead`` for
  ``est = lbase``, wrapped as above when negative); the re-qualification
  comes on tick Y + 6 as for any start.
* ``lbase`` 6 or 7: tick Y + 6, the re-qualification's, has passed. Go to
  DATA with ``tcnt <= lbase - 6`` and bit index 0 if the tick sample of tick
  Y + 6 was 0; if it was 1, nothing starts. For ``lbase`` 6 that is the
  arming tick's sample (``hist[0]``), after which the run may have ended;
  for 7 it is the tick before the arming one, which the long run covers (it
  began two ticks before the arming tick), so only ``lbase`` 6 is checked.
  Such a start is not an idle point (HUNT).

``shift`` is 0: the samples lie at *Y*, and the frame behind is judged
against its stop bit placed there. The start is a HUNT→START cycle for
every other rule that names one (the timestamp of section 4.4, ``stale``,
the idle count and the gap flag).

Which edge *Y* is. The long run began on the start bit's edge, or at the
end of the start bit's pulse. In the first case the low run before the
pulse is long (as it always is at tick periods of three clocks or more) and
the run's third tick is Y + 2. In the second the run before the pulse is not
long, so the run after it is (it lasts more than three tick periods); the
pulse covered the start bit's third to fifth tick samples, so the run's
first tick is Y + 5 and its third Y + 7.

The start bit's edge is either the start edge *A*, the falling edge the
edge register took, or the next edge *B*. It is *B* behind a low pulse in
the previous frame's last stop bit whose edge the register took, when the
high line between that pulse and the start bit is too short to release the
lock (section 4.4): the start bit's edge then comes on a high filtered line
with the register locked. Such a stop pulse can lie anywhere in the stop
bit, its last clock included, with or without idle line after it, and the
line cannot tell its edge from a start bit's at the arm, so the long start
does not judge the start edge against *S*. The ages at the arming tick, as
they are (not capped), are:

* behind a clean stop bit, the run beginning on *A*: there is no next
  edge, ``next_age == age == 2``;
* behind a stop pulse, the run beginning on *B*: ``next_age == 2``;
* behind a stop pulse, the run beginning at the end of the start bit's
  pulse, a third falling edge, which ``next_age`` does not follow:
  ``next_age == 7``, a start to DATA whose re-qualification sample Y + 6
  lies in the run;
* behind a clean stop bit, the run beginning at the end of the start bit's
  pulse: that end is the next edge, ``next_age == 2``, and *Y* is *A*, five
  ticks before it: ``age == 7``.

So ``lbase = next_age`` is the start bit's own in every case but the last.
Its ages also come behind a stop pulse whose edge lies five ticks before
*B*, the run beginning on *B*: a stop pulse on two tick samples and three of
high line after it (the rest of the stop bit and any idle line), or three
and two. The two cannot be told apart at the arm. A long start to START
with ``lbase == 2`` and ``age == 7`` is therefore placed for *B* and keeps
*A* in reserve (``long_alt``, reset 0: set in the cycle that places such a
start, cleared at its re-qualification tick and in any cycle that leaves
neither START nor a deferral pending). Its re-qualification, on tick B + 6,
votes the tick samples B + 2 .. B + 6. For a start bit on *B* these are its
pulse on its third to fifth samples, from the clock of the first to that of
the third, and two low samples: a bare run, voted 0, and the frame goes on
placed for *B*. For a start bit on *A* they are data bit 0's first five
samples, all 1, since data bit 0 is high where the filter has not passed the
start bit. A re-qualification with ``long_alt`` that reads 1 at its tick
(not a newest run left to the next clock sample) is therefore no false
start: the frame goes on placed for *A*, to DATA with ``tcnt <= 5`` (tick
B + 6 is tick A + 11) and bit index 0, in START and in a deferral alike
(that deferral's re-qualification tick is not an idle point, as for any
deferral, HUNT). A 1 left to the next clock sample is a false start as for
any start. The timestamp and staleness are those the start took (the edge
register, section 4.4), the same for either placement, and so is the gap
flag.

At OS = 16 ``bv = line``, ``tcnt <= 0`` at the start and nothing of this
exists: the stop strobe is the first stop sample tick. At both, break,
framing and parity use the same sample value of each position.

Data is LSB aligned in the record: bit k of the frame is bit k of ``data``;
bits NB..8 are 0.

**Frame completion.** A frame completes in the stop strobe cycle (one stop bit
or break) or in the second stop's decision cycle (its sample tick at OS =
16, the cycle after it at OS = 8). At the end of that cycle the
receiver loads its frame register and raises ``frame_valid`` (section 4.5).

**Idle gap.** ``idle_ticks`` (12 bits, saturating at 4095, reset 0) counts
ticks spent in HUNT with ``line == 1`` and clears on the HUNT→START cycle. In
the cycle that places the start (that one, or *W* of a deferred start) the
frame's ``gap`` flag is latched as
``idle_gap != 0 && idle_ticks >= idle_gap * OS``. At OS = 8 a start that
comes more than two ticks after its start edge's first tick (``age`` above
2: a flip delayed by a pulse in the start bit, or a long start) latches
``gap_early`` instead: the same condition as it stood in the cycle after
the tick that made ``age`` 2 (``gap_early``, reset 0, loads it in every such
cycle, in every state), where a clean start bit's flip would have come, so
that the start bit's ticks before a late start do not count as idle. A
false start also clears the count (the line was not idle). Idle time starts counting on the return to
HUNT (at OS = 8 the cycle after the last stop decision).

4.4 Start-edge timestamp
------------------------

``ot_capture_ctrl`` keeps a free-running 40-bit counter ``ts`` (section 7),
shared by all channels. Each channel keeps a third flop ``sync_prev`` of the
synchronized line and an edge register that takes the **start edge**: the
first falling edge (``sync == 0 && sync_prev == 1``) after the line has been
high long enough for the filter to pass it. In every receiver state:

* ``high_ticks`` (2 bits, reset 3) counts the tick samples of the present
  high run of ``sync``: 0 in a cycle with ``sync == 0``, else ``+1`` on a
  tick, saturating at 3.
* ``high_early`` (reset 1) loads ``sync_prev`` on the run's first tick sample
  (a tick with ``sync == 1`` and ``high_ticks == 0``): the run began on an
  earlier clock.
* ``edge_lock`` (reset 0) sets when the edge register loads and clears in a
  cycle with ``sync == 1`` and either ``high_ticks == 3`` or a tick with
  ``high_ticks == 2 && high_early``: a high run over three tick samples and
  one clock more, before the first or after the third, the level the filter
  passes (section 4.2). It also clears in an OS = 8 frame completion that
  sets the filter (section 4.3, STOP1), whose stop bit the vote read high.
  It is 0 after every cycle of a disabled channel, which has no ticks to
  judge a high run by, so the first start edge after an enable is taken.
* The edge register loads ``ts`` on a falling edge while ``edge_lock`` is 0,
  and on one in a completion cycle that sets the filter (that load locks
  it again).

In the cycle that places a start (its HUNT→START cycle, a long start, or at
OS = 8 the adoption cycle *W* that defers it, section 4.3) the edge register
is copied into the frame's timestamp, and the edge's staleness (below) into
the frame's. So a pulse shorter than two ticks inside the start bit, which
never flips the filter, never moves the timestamp either; later edges (a
glitch inside the frame) never move it; and a real start edge that falls
while a false start is being rejected, after a high level that the filter
would pass, is the one the next frame takes. A low pulse
before the real edge with less high line between them than releases the
lock (three tick samples and one clock more: so a pulse less than three
ticks before it, and one late in the previous frame's stop bit with little
or no idle line after it) makes the pulse's edge the start edge and the
frame's timestamp; at OS = 8 the
frame's samples still follow the real edge (section 4.3).

The record's timestamp is that value minus ``TsSyncLatency`` (= 2, the
synchronizer's latency), taken modulo 2^40 by the packer. It therefore equals
``ts`` in the cycle **at whose end ``rx_i`` was first sampled low**: the start
edge to one clock (20 ns).

**Frames across an arm.** A capture keeps only frames whose start edge came
after the arm, so every stored timestamp counts from its own capture's arm
and records reach memory in timestamp order per channel. The controller
raises ``ts_clear`` for TsSyncLatency + 1 = 3 cycles: the cycle in which the
arm takes effect and the two after it (an edge latched then was sampled on
``rx_i`` before the new count began). In the channel:

* an edge latched during ``ts_clear`` (or latched before it and not replaced
  since: a falling edge while ``edge_lock`` is set replaces nothing) is
  *stale*;
* a frame that starts on a stale edge, or is in progress or completes during
  ``ts_clear`` (a deferred start is in progress from the cycle that places
  it, section 4.3), is **dropped whole**: the receiver still follows it on the
  line, but it raises no ``data_done``, no stop strobe (so no ``hit`` and no
  trigger), no ``done`` (so no history change) and no record;
* a completed frame still waiting for the packer is discarded at the end of
  the arm cycle, the first ``ts_clear`` cycle; in that cycle the packer
  still grants one such frame as in any cycle: its record is not stored
  (below), but the round-robin pointer moves past its channel (section 6.2),
  so the grant changes the order in which channels that complete together
  later are packed;

and the buffer stores nothing during ``ts_clear`` (``store`` is low), which
drops a record the packer granted just before the arm or in its cycle.

4.5 Frame output
----------------

The receiver holds each completed frame (``frame_t``: ts, data, parity_err,
framing_err, brk, trigger, gap, capt) on ``frame_valid`` / ``frame_ready``
until the packer takes it (``frame_valid && frame_ready`` in a cycle). The
next frame of a channel completes at least 6.5 bit times later, so the
packer's round robin (at most N_CH cycles) always drains in time; the
receiver asserts that a completing frame never finds ``frame_valid`` still
high.

The ``trigger`` field is the receiver's ``hit`` input (the matcher's hit
gated with the controller's ``fire``, section 5.3) in the frame's stop strobe
cycle. The ``capt`` field is 1 when the stop strobe came in a cycle with
``capture`` high (section 7.3). For a frame that completes on its second stop
bit both are taken in the strobe cycle and held in a flop until completion;
a ``ts_clear`` cycle clears the held ``capt`` (the frame is dropped anyway).
A frame dropped under section 4.4 has no strobe, so it never has ``capt``.

**Idle and in flight.** ``idle`` is 1 in every cycle with the receiver in
HUNT, BREAK_WAIT or LINE_WAIT (section 2.3), whatever the line level, except
a HUNT cycle at OS = 8 in which a start may go straight to DATA (a long
start to DATA, a deferred start's re-qualification tick; section 4.3, HUNT).
``inflight`` is combinational from flops::

    inflight = (state == STOP2 && held capt) || (frame_valid && frame.capt)

so it is 0 in the strobe cycle itself, 1 from the next cycle while a
captured two-stop frame waits for its second stop sample and while a
completed captured frame waits for the packer, and 0 again in the cycle
after the packer's grant (or after a ``ts_clear`` cycle).

4.6 Low-run measure (``ot_low_run``)
------------------------------------

At OVERSAMPLE = 8 each channel measures the present low run of ``sync``
against two tick periods, for the long start of section 4.3. In a cycle n
with ``sync == 0``, let n0 be the run's first cycle (``sync`` 0 in n0..n, 1 in
n0 - 1). Then::

    long = (n - n0) * baud_inc >= 2^(ACC_W+1)

that is, the run's clock samples span at least two tick periods P. A pulse
under two ticks covers at most ``ceil(2P)`` clock samples (section 4.2), so
for it n - n0 < 2P and ``long`` is never 1. The measure needs no clock
counter: with K the ticks in cycles n0 + 1 .. n, section 3 gives
``(n - n0) * baud_inc = K * 2^ACC_W + acc(n) - acc(n0)``, so::

    long = (K >= 3) or (K == 2 and acc(n) >= acc(n0))

exactly, at every increment. Registers (reset values in brackets):
``prev`` (1), ``sync`` one cycle earlier; ``run_acc`` (ACC_W bits, 0),
loaded with ``phase`` (``acc``) in a cycle with ``sync == 0`` and ``prev ==
1``; ``run_ticks`` (2 bits, 0), loaded with 0 in that cycle and in every
later cycle of the run with ``min(run_ticks + tick, 3)``. In a cycle with
``sync == 0`` and ``prev == 0``, K is ``min(run_ticks + tick, 3)``; ``long``
is 0 in every other cycle. ``long`` is combinational from flops and ``sync``,
``tick`` and ``phase``. The identity holds for a constant increment; settings
change only at idle points (section 2.3), and a run across a change is
measured with the mixed increments.

5. Trigger
==========

5.1 Matcher (``ot_trig_match``), per channel
--------------------------------------------

The matcher keeps the data of the last three **good** frames (no parity
error, no framing error including the second stop bit, not a break) with a
valid bit each: h0 newest, h1, h2. At each frame completion: a good frame
shifts in (h2 ← h1 ← h0 ← data); any other frame clears all valid bits.
An adoption that changes the settings (section 2.3) and reset clear them
too, and drop a registered compare result; an unchanged adoption touches
neither.

With L = pat_len (clamped, 0..4), byte i of the pattern (i = 0 first in time)
is compared with the frame L-1-i places back, the current frame last::

    pattern byte:   0        1        2        3         (L = 4)
    compared with:  h2       h1       h0       current

    match(x, i) = ((x XOR pat_byte[i]) AND pat_mask[i] AND width_mask) == 0
    width_mask  = (1 << data_bits) - 1

The pattern matches when L > 0, every history entry used is valid, and every
used byte matches. Occurrences may overlap (a history compare, not a sequence
state machine): with pattern A A and frames A A A, the second and third
frames both match.

The compare against the current frame's data is registered one cycle after
the last data bit has been sampled (the receiver flags ``data_done`` when
``data`` is complete). The stop strobe is at least one bit time later, so in
the strobe cycle only the stop sample remains to combine:

::

    pattern_hit = pat_match_q & !parity_err & !framing_err & !brk
    hit = strobe & ( pattern_hit
                   | trig_parity_en  & parity_err
                   | trig_framing_en & framing_err
                   | trig_break_en   & brk )

``hit`` is combinational from flops, high only in the stop strobe cycle. A
second-stop framing error is found after the strobe: it marks the record and
clears the history but neither delays nor retracts the trigger.

5.2 Latency
-----------

``ot_capture_ctrl`` ORs the channels' ``hit``, gates with ``capture`` and the
``fire`` flop (section 5.3) and registers ``trig_o``; nothing on that path
depends on the event count in the strobe cycle. ``trig_o`` rises exactly **one clock after the stop
strobe**, for every channel, pattern and error condition. The strobe is the
first stop sample tick at OVERSAMPLE = 16 and the cycle after it at
OVERSAMPLE = 8 (section 4.3), so ``trig_o`` rises **1 clock** after the first
stop sample tick at 16x and **2 clocks** after it at 8x, the same for every
channel, pattern and error trigger of a build::

    clk        _|~|_|~|_|~|_|~|_|~|_
    tick       __|~~~|_____________      (first stop sample tick, tcnt == OS-1)
    strobe     __|~~~|_____________      (OS = 16)
    hit        __|~~~|_____________      (combinational, same cycle)
    trig_o     ______|~~~~~~~~~~~~~      (LEVEL) or one cycle (PULSE)

    strobe     ______|~~~|_________      (OS = 8: the stop sample settled)
    hit        ______|~~~|_________
    trig_o     __________|~~~~~~~~~

The requirement's limit is 3 clocks, fixed. The top-level test measures the
delay from the model's first stop sample tick, not from a signal of the design.

5.3 Output modes and the n-th event
-----------------------------------

A **trigger event** is a cycle with some channel's ``hit``, ``arm_i`` high and
the controller in PRETRIG or TRIGGERED (several channels' hits in one cycle are
one event). The controller counts the events of a capture from its arm; with
n = ``trig_count`` (0 reads as 1) the n-th event and every event after it
**fire**. Whether the next event fires is a flop (``fire``), prepared from the
count before the strobe, so the fixed one-clock latency of section 5.2 is the
same for every count: the strobe-cycle path is ``hit & fire`` into the
``trig_o`` flop. The first firing event moves the controller to TRIGGERED.

* LEVEL: ``trig_o_next = firing event | (trig_o & arm_i)``: rises at the
  n-th event after arm and holds until ``arm_i`` falls (also after the
  capture stopped on its ``post_count``, section 7.3, while ``arm_i`` stays
  high).
* PULSE: ``trig_o_next = firing event``: one clock for the n-th event and
  each one after it.

Cycle rules. ``capture = (state is PRETRIG or TRIGGERED) & arm_i``; ``event =
capture & (OR of all hit)``. The controller keeps ``evt_left`` (16 bits,
events still to come before the firing one) and the flop ``fire``, both reset
0:

* In the cycle in which an arm takes effect: ``evt_left <= max(n, 1) - 1``
  and ``fire <= (n <= 1)``, with n the ``trig_count`` being latched (the
  pending copy's). No event can fall in that cycle (the state is IDLE or
  HALTED).
* In any other cycle with ``event & !fire``: ``evt_left <= evt_left - 1``
  and ``fire <= (evt_left == 1)``.
* Otherwise both hold. Once set, ``fire`` stays set until the next arm takes
  effect (it never falls within a capture); the count stops.

A **firing event** is ``event & fire``; the first one moves PRETRIG to
TRIGGERED. The controller's ``fire_o = fire & capture`` goes to every channel;
a frame's ``trigger`` field is ``hit & fire_o`` in its stop strobe cycle, so
a record is flagged exactly when its hit was part of a firing event. So with
n = 2 the first event (one cycle, possibly several channels) only decrements
the count; ``trig_o`` rises one clock after the strobe of the second event,
whatever the count, channel or pattern.

A record carries the ``trigger`` flag when its frame's ``hit`` was part of a
firing event. The earlier events of a count (the first n-1) leave no mark in
their records: a flagged record always means "this frame fired, or would
have fired, ``trig_o``", and the **trigger record** of a capture is the
first record with its flag stored in it.

6. Records
==========

6.1 Layout
----------

64 bits, one AXI beat, little-endian in memory, the same for every parameter
set:

======= ============ ===========================================================
bits    field        meaning
======= ============ ===========================================================
39:0    timestamp    clock count of the start edge since arm, modulo 2^40
                     (section 4.4)
48:40   data         received data bits, LSB aligned, unused upper bits 0
51:49   channel      channel number
52      parity_err   parity bit wrong
53      framing_err  a stop bit sampled low (not a break)
54      break        break record (data 0)
55      trigger      frame's hit was part of a firing event (section 5.3)
56      lost         one or more records were dropped just before this one
57      gap          at least ``idle_gap`` x OVERSAMPLE ticks with the line high
                     counted in HUNT before this frame's start (section 4.3);
                     after a frame, from its last stop sample to the filter's
                     flip at this start edge: on a clean line the idle time
                     between the two frames plus half a bit
60:58   lost_count   records dropped before this one, saturating at 7
63:61   reserved     0; bit 63 is the common ``item_cont`` bit: every
                     odeon-trig record is an item of one record (section 7.5)
======= ============ ===========================================================

6.2 Packer (``ot_rec_pack``)
----------------------------

A round-robin arbiter over the N_CH ``frame_valid`` requests grants one per
cycle (``frame_ready`` is the grant, combinational); the pointer, the
channel scanned first, resets to channel 0 and moves past the granted
channel (an arm does not reset it, section 4.4). The packer registers the
record (timestamp corrected, channel number, frame fields, lost fields 0)
and pushes it to the ring one cycle after the grant. Each request is served
within N_CH cycles (asserted). Per-channel order is arrival order, which is timestamp order.

With the record the packer pushes ``push_capt``: the granted frame's
``capt`` bit, registered with the record and high only with ``push``. It is
not part of the record; the buffer uses it in FLUSH (section 7.1) and the
controller counts it as a frame still in flight (section 7.3).

**Timestamp order across the wrap.** The counter and the record field wrap
at 2^40 (about 6.1 hours at 50 MHz). Timestamp order is order modulo 2^40:
for two consecutive records a, b of one channel, b started
``(b.ts - a.ts) mod 2^40`` clocks after a. A reader recovers the full time by
adding 2^40 each time a channel's timestamp is smaller than that channel's
previous one, which is exact while one channel's consecutive start edges are
less than 2^40 clocks apart. Records of different channels are in memory in
packing order, not in timestamp order.

7. Capture buffer and controller
================================

7.1 Buffer (``ot_rec_ring`` on ``ot_ram_1r1w``)
-----------------------------------------------

DEPTH = 2 x max(PRE_DEPTH, S) entries of 64 bits, where S is N_HIT x
ITEM_MAX (section 7.4; N_CH for odeon-trig) rounded up to a power of two
(64 x 64 = 4,096 bits by default, exactly the on-chip array limit), in
flops behind ``ot_ram_1r1w`` (one write port; one read port whose
data appears the cycle after the read request; a read of the address being
written returns the old entry). Three pointers with a wrap bit: write ``wp``,
read ``rp`` (next entry to hand to the writer) and commit ``cp`` (oldest entry
not yet acknowledged on the bus). ``held = wp - cp``, ``avail = wp - rp``.

=============== =============================================================
state           on a push from the packer
=============== =============================================================
IDLE, HALTED,   discarded (not a loss)
FLUSH after
the count
FLUSH after a   a push with ``push_capt`` is taken as in TRIGGERED (written,
disarm          or dropped when the buffer is full); one without it is
                discarded (not a loss)
PRETRIG         if ``pre_depth == 0``: discarded. Else written; if ``held``
                was already ``pre_depth`` the oldest is discarded
                (``rp`` and ``cp`` advance by one, not a loss). The writer
                sees ``avail = 0`` in PRETRIG.
TRIGGERED       written if ``held < DEPTH``; else **dropped**: the drop count
                (saturating at 7) rises and ``ovf_o`` is set. The next written
                record carries ``lost = 1`` and ``lost_count``, and the count
                clears.
=============== =============================================================

So before the trigger the ring keeps the newest ``pre_depth`` records; after
it, the remaining DEPTH - pre_depth entries (at least DEPTH / 2) are
elasticity. They hold at least one item of every front-end lane (S
records), which can all complete in the same cycles while the writer has
freed nothing yet: with a memory that never stalls no record is dropped, for
every legal parameter set. Only memory backpressure drops records. Drops just before the end of a capture may show
only in ``ovf_o``: the next record, which would carry ``lost``, may be one
that is not taken. ``cp`` advances by a burst's length on its OKAY response.
Arming clears all pointers, the drop count and ``ovf_o``.

Signals, per cycle (the ring's ports, section 12): a push is **taken** when
``push & (store | (flush_capt & push_capt))`` and ``clear`` is low (an arm's
cycle restarts the buffer and takes nothing; the controller arms only in IDLE
or HALTED, where neither ``store`` nor ``flush_capt`` is high); ``store`` is
the controller's PRETRIG-or-TRIGGERED-outside-``ts_clear`` signal,
``flush_capt`` its FLUSH-after-a-disarm signal (section 7.3); ``pretrig``
selects the PRETRIG rule, otherwise a taken push follows the TRIGGERED rule.
``stored`` is high in a cycle in which a taken push is written into the
buffer (not when it is discarded for ``pre_depth == 0`` or dropped for a full
buffer), and ``stored_trig`` is that record's ``trigger`` bit (bit 55) with
``stored``; ``dropped_trig`` is the ``trigger`` bit of a taken push dropped
for a full buffer; all three are combinational, for the controller's
post-trigger count.
With ``ITEM_MAX > 1`` these rules decide whole items at their heads, and the
three flags are given for heads only (section 7.5).

7.2 Controller (``ot_capture_ctrl``)
------------------------------------

An **arm request** is a rising edge of ``arm_i`` (``arm_i`` high, its
registered copy low; the copy resets to 0, so ``arm_i`` high when reset is
released is an arm request), remembered while ``arm_i`` stays high. It
**takes effect** in a cycle in which it is pending, the state is IDLE or
HALTED and the writer has nothing outstanding. At the end of that cycle: ``ts <= 0``, the
buffer and the writer restart (address at ``ring_base``, ``wr_ptr_o =
ring_base``), ``ovf_o``, ``bus_err_o``, ``wrap_o``, ``done_o``,
``trig_addr_o`` and ``trig_addr_valid_o`` clear, the event and post-trigger
counts restart (sections 5.3, 7.3), the global configuration is latched from
the pending copy, and the state becomes PRETRIG. An arm request that comes during FLUSH waits until the flush is
done. An arm request still pending when the controller halts is dropped:
after a bus error only a new rising edge of ``arm_i`` re-arms, so a request
made before the error cannot clear ``bus_err_o`` behind the host's back.

::

           arm takes effect                 firing event
   IDLE ----------------------> PRETRIG -------------------> TRIGGERED
    ^  ^                          |                             |
    |  +--- arm_i low (discard) --+                             | count complete
    |                                                           | or arm_i low
    |                                                           v
    +---- writer idle & (no ring | buffer empty & ----------- FLUSH
          (count complete | nothing in flight))
   HALTED <--- SLVERR/DECERR response (from TRIGGERED or FLUSH)
   HALTED --- arm takes effect (new rising edge) ---> PRETRIG

* ``ts`` increments every cycle in every state and wraps at 2^40.
* PRETRIG: records kept in the pre-trigger ring; nothing is written to memory.
* TRIGGERED: entered at the end of the first firing-event cycle (section
  5.3); every record pushed from the next cycle on is post-trigger. The
  writer drains the buffer.
* FLUSH: ``arm_i`` fell after the trigger, or the post-trigger count is
  complete (section 7.3). After a disarm only frames captured before it are
  still taken; after the count nothing is. The writer empties the buffer with
  bursts shorter than BURST_LEN where needed; then IDLE. With ``ring_size``
  below 8 nothing can be written: FLUSH ends once the writer is idle and the
  buffer is discarded.
* HALTED: no new records and no new bursts; bursts already issued complete.
* ``busy_o = (state in PRETRIG, TRIGGERED, FLUSH) | writer not idle``.

7.3 End of a capture, frames in flight
--------------------------------------

A capture ends in one of three ways, and ``done_o`` / ``bus_err_o`` tell the
host which (both clear at the next arm):

=============== ================================================= =========
end             what is stored after it                           status
=============== ================================================= =========
disarm          frames whose stop strobe came while capturing     neither
(``arm_i`` low) (frame ``capt`` bit set) are still stored, even
                when they complete or are packed after the
                disarm; nothing else
post-trigger    nothing: records beyond the count are neither     ``done_o``
count           stored nor counted as losses
bus error       nothing (HALTED)                                  ``bus_err_o``
=============== ================================================= =========

**capt.** A frame's ``capt`` bit is set when its stop strobe comes in a cycle
in which the controller's ``capture`` signal is high (PRETRIG or TRIGGERED,
``arm_i`` high); the receiver keeps it for a two-stop frame like the hit. A
two-stop frame whose first stop bit fired the trigger is therefore stored even
if ``arm_i`` falls before its second stop bit. The flush does not end while
any such frame is still on its way (in the receiver, waiting for the packer,
or in the packer's register): each channel reports it as ``inflight``, the
packer as ``push_capt``. A channel's ``inflight`` must be high from the cycle
after the frame's stop strobe through the cycle of its grant, and the
packer's ``push_capt`` is high in the cycle after the grant, the cycle in
which the buffer takes the record; so a captured frame is seen in flight in
every cycle from the one after its strobe until it is in the buffer.

**post_count.** In TRIGGERED and in FLUSH the controller counts the records written into
the buffer after the trigger record (section 5.3; records stored between the
trigger event and the trigger record, other channels' frames that completed
first, count as neither). When ``post_count`` (non-zero) records have been
written after it, the capture stops: from the next cycle nothing more is
stored, the writer empties the buffer (in FLUSH), and when the flush ends the
controller returns to IDLE and ``done_o`` sets. A record dropped for a full buffer is not a stored
record and does not count. Memory then holds, in order, the records stored
before the trigger record, the trigger record and ``post_count`` records; when
that total fits the memory ring (``ring_size / 8`` records), none is
overwritten. ``arm_i`` may stay high: a new capture needs a new rising edge.

**Cycle rules.** The controller's flops for the end of a capture, all reset 0
and all cleared (``post_left`` loaded) in the cycle in which an arm takes
effect:

* ``trig_seen``: the trigger record has been taken. Sets at the end of the
  first cycle in TRIGGERED or FLUSH with ``stored_trig | dropped_trig``
  (section 7.1). The trigger record is therefore the first record with its
  ``trigger`` bit that the buffer takes, written or dropped for a full buffer.
  A dropped one still starts the count, so the capture ends on its count
  (it is dropped only under memory backpressure: the buffer's spare entries
  hold one item per lane, but with a two-stop trigger frame, pushed a bit
  time after its event, faster channels can complete several frames
  meanwhile); ``trig_lost`` (combinational: that drop, in that
  first cycle) tells the writer, whose ``trig_addr_valid_o`` then stays low
  for the capture, and ``ovf_o`` and the next record's ``lost`` show the drop.
* ``post_left`` (32 bits): loaded with the ``post_count`` being latched at
  arm; decrements by one at the end of each cycle with ``stored & trig_seen``
  and ``post_left != 0`` (the trigger record's own cycle does not count: in
  it ``trig_seen`` is still 0). With ``post_count = 0`` it stays 0: no limit.
* **count complete** (combinational) in a cycle in TRIGGERED or FLUSH with
  ``stored & trig_seen & post_left == 1``: the record written in that cycle
  is the ``post_count``-th after the trigger record.
* ``stop``: sets at the end of a count-complete cycle; holds until the next
  arm.
* ``done`` (``done_o``): sets at the end of the cycle in which FLUSH goes to
  IDLE with ``stop`` set; holds until the next arm. It is never set by a
  disarm alone, and never after a bus error (HALTED is left only by an arm).

Controller outputs, per cycle: ``capture = (PRETRIG or TRIGGERED) & arm_i``;
``store = (PRETRIG or TRIGGERED) & !ts_clear``; ``flush_capt = FLUSH &
!stop``. So in the cycle after count complete nothing is taken.

Transitions, in priority order:

* TRIGGERED: bus error (``bus_err_i``) -> HALTED; else count complete ->
  FLUSH (``stop`` sets); else ``arm_i`` low -> FLUSH. ``bus_err_i`` is the
  writer's flag ``bus_err_o``, set at the end of the error response's cycle,
  so the controller goes to HALTED at the end of the next cycle.
* FLUSH: bus error -> HALTED; else -> IDLE when the writer is idle and
  either ``ring_size`` is below 8, or the buffer is empty and (``stop`` is
  set or no captured frame is in flight: every channel's ``inflight`` low
  and the packer's ``push_capt`` low). A count completing in FLUSH (after a
  disarm) sets ``stop`` and the capture ends on its count: ``done_o`` sets
  when the flush ends.

After a disarm the count goes on in FLUSH, so with pre-trigger records + 1 +
``post_count`` no larger than the memory ring memory never holds more than
those records, however the capture ends. Frames still in flight when
``stop`` sets are not taken; one still waiting for the packer at the next arm
is discarded by ``ts_clear`` (section 4.4).

7.4 Capture path (``ot_capture_path``)
--------------------------------------

``ot_capture_path`` is the protocol-neutral back end that every block
instantiates once: one ``ot_rec_ring``, one ``ot_capture_ctrl`` and one
``ot_axi_writer``, connected to each other as below, and nothing else (no
flop and no logic of its own beyond that wiring). Its behaviour is therefore exactly that of
sections 5.2, 5.3, 7.1 to 7.3 and 8. A block's top holds its front end, its
packer and this unit. Parameter N_HIT is the number of hit and in-flight
inputs, the controller's N_CH: odeon_trig sets it to N_CH. The unit's ports
are in section 12.

Connections between the three units:

====================================== ===============================================
input                                  driven by
====================================== ===============================================
ring ``clear_i``, writer ``start_i``   controller ``arm_start_o``
ring ``store_i``, ``pretrig_i``,       controller ``store_o``, ``pretrig_o``,
``flush_capt_i``                       ``flush_capt_o``
ring ``pre_depth_i``                   controller ``glb_cfg_o.pre_depth`` (latched)
ring ``rd_en_i``, ``commit_i``,        writer ``rd_en_o``, ``commit_o``,
``commit_len_i``                       ``commit_len_o``
controller ``wr_idle_i``,              writer ``idle_o``, ``bus_err_o``
``bus_err_i``
controller ``ring_empty_i``,           ring ``empty_o``, ``stored_o``,
``stored_i``, ``stored_trig_i``,       ``stored_trig_o``, ``dropped_trig_o``
``dropped_trig_i``
writer ``ring_base_i``                 controller ``ring_base_o``
writer ``ring_size_i``,                controller ``glb_cfg_o.ring_size``,
``flush_timeout_i``                    ``glb_cfg_o.flush_timeout`` (latched)
writer ``drain_i``, ``flush_i``,       controller ``drain_o``, ``flush_o``,
``trig_lost_i``                        ``trig_lost_o``
writer ``avail_i``, ``rd_data_i``      ring ``avail_o``, ``rd_data_o``
====================================== ===============================================

From the unit's inputs: ``arm_i``, ``hit_i``, ``inflight_i`` and
``glb_cfg_i`` (the pending global configuration) go to the controller,
``push_i`` and ``push_rec_i`` to the ring, ``push_capt_i`` to both, and
``axi_rsp_i`` to the writer. Its outputs are the controller's ``ts_o``,
``ts_clear_o``, ``arm_start_o``, ``capture_o`` and ``fire_o`` (for the front
end) and ``trig_o``, ``busy_o`` and ``done_o``; the ring's ``ovf_o``; the
writer's ``axi_req_o``, ``wr_ptr_o``, ``bus_err_o``, ``wrap_o``,
``trig_addr_o`` and ``trig_addr_valid_o``. Not used outside the three units:
the controller's ``state_o``, the ring's ``held_o`` (both for tests and debug)
and the latched ``glb_cfg_o`` fields ``ring_base`` (the writer takes
``ring_base_o``), ``trig_mode``, ``post_count`` and ``trig_count`` (the
controller uses its own latched copy).

The unit stops at elaboration on N_HIT below 1, on N_HIT x ITEM_MAX above
32 (the buffer would pass 4,096 bits), and on PRE_DEPTH, BURST_LEN or
MAX_OUTSTANDING outside the legal sets of section 1.1 (BURST_LEN also at
most 256, the AXI4 limit); it gives the buffer its DEPTH (section 7.1) and
the writer ``PTR_W`` (section 12).

7.5 Items of several records
----------------------------

An event of another block may not fit one 64-bit record beside its
timestamp (an SPI word on both lines, a 32-bit ARINC 429 word, a 40-bit
sensor reading). Such an event is an **item**: one record or up to
``ITEM_MAX`` (at most 4) consecutive records of one front end. Every block's
record has the common bit 63, ``item_cont``: 1 on every record of an item but
its last, 0 on the last (and only) one. The item's first record is its
**head**; only a head may carry ``trigger``, ``lost`` and ``lost_count``.
With ``ITEM_MAX = 1`` (odeon-trig) every record is an item, bit 63 is 0 and
everything in sections 7.1 to 8 reads as written there: the buffer ignores
``item_cont`` (it stores bit 63 as it comes) and ``push_len``, and has none of
the item logic below.

The front end pushes an item's records in consecutive cycles, head first,
and gives the item's record count on ``push_len`` with its head (1 to
``ITEM_MAX``; ignored on the others). The buffer applies the rules of
section 7.1 to whole items, deciding at the head:

=============== =============================================================
state           on a head (the rest of the item follows that decision)
=============== =============================================================
PRETRIG         written if ``pre_depth != 0``. Before each record of it is
                written, if ``held >= pre_depth`` and the oldest item in the
                buffer is complete (not the one being written), that whole
                oldest item is discarded (``rp`` and ``cp`` advance by its
                length, not a loss): one item at most per record. So the
                buffer keeps the newest whole items, at most
                ``max(pre_depth, ITEM_MAX)`` records while in PRETRIG, and
                the pre-trigger region always starts at a head. An item
                that the trigger cuts is completed after it with no
                discard, so the records before the trigger item may number
                up to ITEM_MAX - 1 more.
TRIGGERED, and  written if ``held + push_len <= DEPTH`` (a ``push_len``
FLUSH after a   of 0 reads as 1); else the whole item is **dropped**: the drop
disarm (with    count (saturating at 7) rises by one (it counts items),
``push_capt``)  ``ovf_o`` sets, and the next written head carries ``lost``
                and ``lost_count``
other           discarded, with the rest of the item
=============== =============================================================

A record that is not a head is written exactly when its head was written,
whatever the state in its cycle, unless an arm took effect (``clear``) since
the head or takes effect in its cycle: then it is discarded. So a
post-trigger count that completes on a head, a disarm or a state change in
mid-item never cuts an item. The head's check has reserved the item's
entries after the trigger, and before it the buffer never holds more than
``max(pre_depth, ITEM_MAX)``, so the rest always fits; still, the buffer never
writes into a full buffer, so a front end that breaks the rules here (more
records than ``push_len`` gave) cannot overrun it: it loses the excess, split
from its item, and the buffer's assertions flag the fault. The buffer tells a
head from the record before it (``item_cont`` of the previous push, taken or
not), so it stays in step with the front end across arms.

The buffer writes ``lost`` and ``lost_count`` on heads (the drop count of
section 7.1, which clears when a head is written) and 0 on the other records;
a record that is not a head neither counts as a drop nor clears the count.

``avail`` counts only records of complete items: while an item is being
written, its records already in the buffer are not available to the writer.
The writer therefore never writes part of an item that is not wholly in the
buffer; an item may still span two bursts (a burst ends at ``BURST_LEN``, the
4 KB boundary or the ring end), so after a bus error memory below
``wr_ptr_o`` may end with the first records of an item whose rest was not
acknowledged: its last record there has ``item_cont = 1``. ``avail`` still
falls only by the writer's reads or an arm (section 8's writer relies on it).

``stored``, ``stored_trig`` and ``dropped_trig`` are given for heads only:
the controller's trigger record and ``post_count`` count items, and
``trig_addr_o`` is the byte address of the trigger item's head (the writer
looks at the ``trigger`` bit, which only heads carry).

The buffer's cycle rules, all flops reset 0:

* ``mid`` holds ``item_cont`` of the last push (it is not cleared by an
  arm); a push is a head when ``mid`` is 0.
* ``item_keep`` is loaded at each head with whether that head is written,
  and clears with ``clear``; a push with ``mid`` 1 is written when
  ``item_keep`` is 1 and the buffer is not full.
* ``item_busy`` sets at a written head with ``item_cont`` and ``item_wp``
  loads ``wp`` there; ``item_busy`` clears at a written record without
  ``item_cont`` and with ``clear``. ``avail = (item_busy ? item_wp : wp) -
  rp`` (0 in PRETRIG, section 7.1).
* The oldest item is the one being written when ``item_busy`` is 1 and
  ``cp == item_wp``; else it is complete.
* A per-entry flag array holds the ``item_cont`` bit of each written record
  (DEPTH flops); the oldest item's length for the pre-trigger discard
  is 1 plus the number of consecutive set flags from the entry at ``cp``, at
  most ``ITEM_MAX``.

The buffer and ``ot_capture_path`` take parameter ``ITEM_MAX`` (1..4,
default 1, at most PRE_DEPTH) and the input ``push_len_i`` (3 bits);
``ot_capture_path`` stops at elaboration on an ``ITEM_MAX`` outside that set.

8. AXI4 writer (``ot_axi_writer``)
==================================

* 64-bit data, AWSIZE 3 (8 bytes), AWBURST INCR, WSTRB all ones, AWLOCK 0;
  AWID, AWCACHE and AWPROT from the parameters AW_ID, AW_CACHE and AW_PROT. All ``axi_req_o`` fields come from flops;
  the request and response are structs passed as type parameters.
* Address: ``addr = ring_base + off``; ``off`` starts at 0 at arm, advances by
  8 per beat and wraps to 0 at ``ring_size``.
* Burst limit: ``limit = min(BURST_LEN, (ring_size - off) / 8, (4096 - addr
  mod 4096) / 8)``. A burst of ``limit`` beats is issued when ``avail >=
  limit``. A burst of ``avail`` beats (``0 < avail < limit``) is issued in
  FLUSH at once, and otherwise once the flush timer has reached
  ``flush_timeout`` (cycle rules below; ``flush_timeout = 0``: at once).
* Bursts are issued only in TRIGGERED and FLUSH, only while fewer than
  MAX_OUTSTANDING bursts await their response, and never after a bus error.
  No INCR burst crosses a 4 KB boundary or the ring end.
* W beats do not wait for AWREADY: the beats of an issued burst go out in
  order, WLAST on the last, whatever the AW handshake does. Every issued AW
  gets all its beats. Payload is stable while VALID is high and READY low.
* The writer reads the buffer one entry ahead (registered read) so a beat is
  presented every cycle the slave is ready.
* The next burst's address and limit are computed in the two cycles after an
  issue, so bursts issue at most every third cycle: no limit at BURST_LEN 16;
  at BURST_LEN 1, one beat in three cycles with MAX_OUTSTANDING 2, and with
  MAX_OUTSTANDING 1, where each burst also waits for the previous response,
  one beat in five cycles with a slave that accepts at once and answers in
  the cycle after the last beat (the cycle rules below).
* Issue, cycle rules. A burst *issues* in the cycle at whose end its AWVALID
  rises (AWVALID then holds until AWREADY). With ``a`` the buffer's
  ``avail`` less the entries of issued bursts not yet read, as it was in the
  previous cycle (0 in the cycle after an arm), a burst issues in a cycle in
  which the controller is in TRIGGERED or FLUSH, ``bus_err_o`` is low and no
  error response comes, fewer than MAX_OUTSTANDING bursts are issued and
  unanswered before this cycle (a response frees its place from the next
  cycle), AWVALID is low, neither of the two cycles before was an issue,
  ``limit != 0``, and either ``a >= limit`` (``limit`` beats) or ``a > 0``
  and (FLUSH or ``wait >= flush_timeout``) (``a`` beats). The flush
  timer ``wait`` (16 bits, saturating, reset 0) clears at the end of a cycle
  with an arm, an issue or ``a = 0`` and otherwise counts up. So a burst that
  nothing above holds back has AWVALID high within 2 cycles of becoming due
  (``avail`` reaching ``limit``, or FLUSH with ``avail > 0``), and in
  TRIGGERED records that start a wait (``a = 0`` in cycle v, non-zero from
  cycle v + 1) go out in a short burst with AWVALID from cycle v + 2 +
  ``flush_timeout`` unless a full burst takes them first. The first W beat
  of a burst issued in cycle i is presented from cycle i + 3 (two cycles
  after AWVALID rises) or from the cycle after the previous burst's last
  beat is accepted, whichever is later.
* BREADY is high. On an OKAY (or EXOKAY) response the buffer frees the burst's
  entries and ``wr_ptr_o`` becomes ``ring_base + (acknowledged bytes mod
  ring_size)``; when that offset wraps to 0 ``wrap_o`` sets. So memory below
  ``wr_ptr_o`` (and, once wrapped, all of the ring) holds only complete,
  acknowledged records.
* SLVERR or DECERR: ``bus_err_o`` sets; ``wr_ptr_o`` freezes; no new AW; the
  bursts already issued finish their W beats and responses; the controller
  goes to HALTED. The master stops at a burst boundary.
* The writer is **idle** in a cycle in which every burst issued in an
  earlier cycle has had its response in an earlier cycle: idle from the
  cycle after the response of its last burst (FLUSH can then end at the end
  of that cycle, and ``busy_o`` falls one cycle later).
* **Trigger address.** The writer watches the ``trigger`` bit (record bit 55)
  of the beats it sends; the first beat of a capture with that bit set is the
  trigger record. Its byte address is held on ``trig_addr_o``, and
  ``trig_addr_valid_o`` sets when that beat's burst has its OKAY (or EXOKAY)
  response; after an error response for that burst it never sets. Both hold
  until the next arm.
  Cycle rules: the W beats of a capture go out in ring order, so the
  writer keeps the address of the next W beat: ``ring_base`` for the first
  beat after an arm, then +8 per beat accepted (WVALID & WREADY), back to
  ``ring_base`` after the beat at ``ring_base + ring_size - 8``. A flop
  ``trig_found`` (reset 0, cleared at arm) sets at the end of the first cycle
  of the capture in which a beat with bit 55 set is accepted; in that cycle
  ``trig_addr_o`` loads that beat's address (``trig_addr_o`` is 0 from reset
  and from an arm until then). It also sets, with no address, in a cycle
  with the controller's ``trig_lost`` (input ``trig_lost_i``): the trigger
  record was dropped, and a later flagged beat is not it. The writer counts the bursts whose last beat
  was accepted and whose response has not come, so it knows which response
  belongs to the burst holding that beat; ``trig_addr_valid_o`` (reset 0,
  cleared at arm) sets at the end of the cycle of that response if it
  commits the burst: OKAY or EXOKAY, and no error response earlier in this
  capture (the same condition that moves ``wr_ptr_o`` over the burst, so
  ``trig_addr_valid_o`` and that ``wr_ptr_o`` update show in the same
  cycle). After an error response (for that burst or an earlier one) it
  stays 0 until the next arm.
* ``arm_i`` reaches the writer's issue decision only through flops: the
  issue and burst-limit logic use the latched ``ring_size`` and
  ``flush_timeout``, and ``start_i`` is not part of the issue condition (an
  arm takes effect only in IDLE or HALTED, where ``drain_i`` is low). The
  configuration pass-through of the arm cycle carries ``ring_base`` alone,
  so that ``wr_ptr_o`` is ``ring_base`` from the cycle after the arm.
* AW_ID (default 0), AW_CACHE (default 4'b0011: normal non-cacheable
  bufferable, the usual attribute of memory writes) and AW_PROT (default
  3'b000: unprivileged, secure, data) are fixed for every burst.

9. Bad input
============

============================== ============================================ ===========
input                          behaviour                                    where
============================== ============================================ ===========
false start                    dropped silently: no record, no trigger      receiver
parity / framing error         record with its flag                         receiver
break (line low through the    one break record, then none until the line   receiver
stop position)                 has been high one bit time
glitch under two ticks         never starts a frame, never changes a bit    filter, vote
memory backpressure beyond     drop, next record ``lost`` + count,          buffer
the spare entries              ``ovf_o``
SLVERR / DECERR                ``bus_err_o``, halt at a burst boundary      writer,
                               until re-armed                               controller
data_bits outside 5..9,        clamped; parity code 3 is none;              configuration
pat_len > 4, pre_depth >       pat_len 4; pre_depth PRE_DEPTH
PRE_DEPTH
pre-trigger + 1 + post_count   oldest records overwritten (``wrap_o``);     writer
larger than the memory ring    not checked
fewer than trig_count events   no trigger: the ring keeps the newest        controller
                               ``pre_depth`` records, nothing is written
reset in operation             every unit returns to its reset state         all
============================== ============================================ ===========

10. Invariants
==============

* A configuration change takes effect on each channel only at its next idle
  point.
* No record is ever written half-formed: a record is one beat, written whole.
* Records reach memory in timestamp order per channel, order modulo 2^40
  across the counter wrap (section 6.2).
* After a slave error the master stops at a burst boundary.
* Memory below ``wr_ptr_o`` holds only acknowledged records.
* Nothing is stored after the post-trigger count completes; ``done_o`` sets
  only after it.
* ``trig_addr_valid_o`` sets only on the OKAY response that commits the
  burst holding the trigger record.
* A flush after a disarm never ends while a captured frame is in flight.
* ``fire`` never falls within a capture; ``trig_o`` rises only one clock
  after a firing event.

10.1 Formal properties
----------------------

``make formal`` proves the properties below with SymbiYosys on one wrapper
per unit (``formal/fv_<unit>.sv``, tasks in ``formal/<unit>.sby``), reading
the RTL with ``read_slang``. Every proof is unbounded, so no depth needs a
further argument: **PDR** (``abc pdr``) finds an inductive invariant itself;
**k-ind. k** (``smtbmc`` with bitwuzla) checks k steps from reset and an
induction step over k steps, with the lemmas named in the row proved in the
same task. Every trace starts in reset; reset may come again at any time. The
wrappers' ``assume`` statements are the neighbours' and the AXI slave's
obligations, each commented in the wrapper: the controller arms only with the
writer idle and latches the global fields at the arm (``ring_base`` passes
through in the arm cycle, the fields read from ``glb_cfg_o`` change in the
cycle after it); the buffer count falls only by the writer's reads or an arm;
the slave answers a burst only after its AW and last-W handshakes; the writer
frees only entries it has read; no bus error reaches the controller in
PRETRIG; the flush after a disarm (``flush_capt``) comes with neither
``store`` nor ``pretrig``; with ``ITEM_MAX > 1`` the front end pushes an
item's records in consecutive cycles, gives its record count (1 to
``ITEM_MAX``) with its head and sets ``item_cont`` on all its records but the
last (at ``ITEM_MAX = 1`` the buffer ignores both, and they are left free).
All other inputs are free: the controller's
``stored``, ``inflight`` and ``push_capt`` inputs, the writer's
``trig_lost_i`` and read data, the channel's pending copy, ``capture_i`` and
``fire_i``. Each property is also a concurrent assertion in the RTL (last
column), checked in every simulation of ``make test``. A cover task per unit
shows the proved situations are reached (two bursts open, a 4 KB split, an
error with a burst open, a trigger address made valid, a flagged beat after a
lost trigger record, a full ring, a write in the flush after a disarm, a
two-sample pulse, an adoption, an unchanged adoption inside a frame, an
adoption in BREAK_WAIT or LINE_WAIT, a halt and a re-arm, an event that does
not fire, a capture ended by its count with ``done_o``, the end of a flush
after a disarm; for the buffer's items: an item of several records discarded
before the trigger, more than ``pre_depth`` records held before it, records
held back from the writer while their item is written, an item written
across the trigger, an item dropped whole, the rest of an item discarded
after an arm), so no proof is vacuous.

Parameters: writer BURST_LEN 4, MAX_OUTSTANDING 2, PTR_W 4; ring PRE_DEPTH 4
and 32 (the default) at ITEM_MAX 1, PRE_DEPTH 1 at ITEM_MAX 1 with DEPTH 16
(above 2 x PRE_DEPTH, as the capture path sizes it for eight lanes; task
``prove_depth``, every ring row but the item rows by PDR), and for items
PRE_DEPTH 4 at ITEM_MAX 3 and 4 and PRE_DEPTH 2 at ITEM_MAX 2; channel
OVERSAMPLE 8, ACC_W 16; low-run measure ACC_W 8;
controller N_CH 2.
The proofs hold for these values only. They are taken as representative
because the logic under proof has no branch on a parameter value: parameters
set only widths and compare constants (the 4 KB and ring-end limits are
32-bit arithmetic at any BURST_LEN; the ring pointers are the same for every
power of two, proved at 4 and 32, and the item logic is the same for every
ITEM_MAX but for the number of ``item_cont`` flags the discard looks at,
proved at 2, 3 and 4; the channel's adoption does not depend on
the oversampling or accumulator width; hits are ORed over N_CH).
MAX_OUTSTANDING 1 is not proved. The writer's trigger-address rows are
proved in a task of their own (PDR), apart from its AXI4 rows, so that each
search stays short; the channel's ``p_clear_only_on_change`` is proved by
k-induction because PDR did not finish within five minutes on its compare of
the whole configuration. The writer
at its default parameters is not part of ``make formal``: PDR had not
finished after five minutes there. In the ring rows, PDR is the proof at
PRE_DEPTH 4 and k-ind. 3 the one at 32, both at ITEM_MAX 1; every ring row is
proved again by PDR at the three item sets (tasks ``prove_items``,
``prove_items_max``, ``prove_items_min``), and the rows marked "PDR (items)"
only there: at ITEM_MAX 1 every record is an item of its own and they hold
trivially. The RTL assertions of the item rows are built only with
``ITEM_MAX > 1``.

"Nothing is stored after the post-trigger count stops" is proved in two
halves: the controller raises neither ``store_o`` nor ``flush_capt_o`` once
``stop`` is set (``p_stop_stores_nothing``), and the buffer writes a push
only with ``store``, or with ``flush_capt`` and ``push_capt``
(``p_flush_write_captured``); the top level connects the one to the other.

============================= ============== ============= ==================================================
property                      unit           proof         meaning; RTL assertion
============================= ============== ============= ==================================================
``p_aw_stable``               writer         PDR           AW valid and payload held while stalled;
                                                           ``a_aw_stable``
``p_w_stable``                writer         PDR           W valid and payload held while stalled;
                                                           ``a_w_stable``
``p_w_last_exact``            writer         PDR           WLAST on exactly the last beat of each burst;
                                                           ``a_w_last_exact``
``p_w_has_burst``             writer         PDR           no W beat before its burst's AW; ``a_w_after_aw``
``p_aw_len_max``              writer         PDR           at most BURST_LEN beats; ``a_aw_len_max``
``p_aw_no_4k_cross``          writer         PDR           no burst across a 4 KB boundary;
                                                           ``a_aw_no_4k_cross``
``p_aw_in_ring``              writer         k-ind. 4      no burst across the ring end (lemmas ``h_*``);
                                                           ``a_aw_in_ring``
``p_no_aw_after_err``         writer         PDR           no new AW after a slave error until the next arm;
                                                           ``a_no_aw_after_err``
``p_open_max``                writer         PDR           at most MAX_OUTSTANDING bursts presented and
                                                           unanswered; ``a_open_bursts_max``
``p_out_cnt_max``             writer         PDR           the same for the internal count; ``a_out_cnt_max``
``p_rd_en_avail``             writer         PDR           buffer reads only while entries are available;
                                                           ``a_rd_en_avail``
``p_start_idle``              writer         PDR           an arm finds nothing left to read or send;
                                                           ``a_start_idle``
``p_wr_ptr_frozen``           writer         PDR           ``wr_ptr_o`` frozen after a slave error;
                                                           ``a_wr_ptr_frozen``
``p_trig_valid_rise``         writer         PDR           ``trig_addr_valid_o`` rises only the cycle after
                                                           the OKAY (or EXOKAY) response that commits the
                                                           burst of the capture's first flagged W beat (no
                                                           error response earlier in the capture), counted
                                                           at the ports; ``a_trig_valid_rise`` with
                                                           ``a_trig_valid_ok``
``p_trig_valid_on_commit``    writer         PDR           and it does rise then;
                                                           ``a_trig_valid_on_commit``
``p_trig_valid_not_lost``     writer         PDR           it never sets in a capture whose trigger record
                                                           was reported lost (``trig_lost_i``) before any
                                                           flagged beat; ``a_trig_valid_not_lost``
``p_no_write_when_full``      ring           PDR, k-ind. 3 no write when full; ``a_no_write_when_full``
``p_held_le_depth``           ring           PDR, k-ind. 3 at most DEPTH held; ``a_held_le_depth``
``p_rd_only_avail``           ring           PDR, k-ind. 3 the RAM is read only at a written, unread entry,
                                                           never before the trigger; ``a_ram_read_avail``
``p_avail_le_held``           ring           PDR, k-ind. 3 rp between cp and wp; ``a_avail_le_held``
``p_pretrig_nothing_read``    ring           PDR, k-ind. 3 nothing read before the trigger;
                                                           ``a_pretrig_nothing_read``
``p_pretrig_retention``       ring           PDR, k-ind. 3 at most pre_depth held while storing before the
                                                           trigger, with items at most
                                                           ``max(pre_depth, ITEM_MAX)`` (lemma
                                                           ``h_pretrig_held_le_depth``: also while not
                                                           storing); ``a_pretrig_retention``
``p_pretrig_keeps_newest``    ring           PDR, k-ind. 3 before the trigger every head kept (pre_depth not
                                                           0), the oldest item discarded exactly at
                                                           pre_depth (with items: at pre_depth or more);
                                                           ``a_pretrig_keeps_newest``
``p_flush_write_captured``    ring           PDR, k-ind. 3 with ``store`` low (always so in FLUSH) a head
                                                           is written only with ``flush_capt`` and
                                                           ``push_capt``; ``a_flush_write_captured``
``p_avail_falls_by_read``     ring           PDR, k-ind. 3 ``avail_o`` falls only by the writer's reads
                                                           (one per ``rd_en_i``) or in the cycle after an
                                                           arm: what the writer's proof assumes of the
                                                           buffer; ``a_avail_falls_by_read``
``p_item_no_split``           ring           PDR (items)   no item split at the writer's end: the entries
                                                           available to it end at an item's last record;
                                                           ``a_item_avail_at_end``
``p_item_whole``              ring           PDR (items)   a head's decision covers its whole item: the
                                                           rest is written exactly when the head was,
                                                           unless an arm came since;
                                                           ``a_item_follows_head``
``p_item_counted_at_head``    ring           PDR (items)   a record that is not a head is neither stored
                                                           nor dropped on its own (``stored_o``,
                                                           ``dropped_trig_o``, the drop count);
                                                           ``a_item_counted_at_head``
``p_pretrig_at_head``         ring           PDR (items)   before the trigger the held records start at a
                                                           head; ``a_pretrig_at_head``
``p_pretrig_discard_item``    ring           PDR (items)   a pre-trigger discard removes exactly the
                                                           oldest item, up to the next head;
                                                           ``a_pretrig_discard_item``
``p_pretrig_item_rest``       ring           PDR (items)   before the trigger the rest of a kept item
                                                           discards the oldest item at pre_depth or more,
                                                           never the item being written;
                                                           ``a_pretrig_item_rest``
``p_halt_on_bus_err``         controller     PDR           a bus error while capturing or flushing halts;
                                                           ``a_halt_on_bus_err``
``p_arm_only_idle``           controller     PDR           an arm only with ``arm_i`` high, the writer idle,
                                                           in IDLE or HALTED; ``a_arm_only_idle``
``p_state_legal``             controller     PDR           named states only; ``a_state_legal``
``p_halt_drops_arm``          controller     PDR           an arm pending at a halt is dropped;
                                                           ``a_halt_drops_arm``
``p_trig_after_event``        controller     PDR           ``trig_o`` the cycle after each firing event
                                                           (section 5.3); ``a_trig_after_event``
``p_trig_rise_after_event``   controller     PDR           ``trig_o`` rises only the cycle after a firing
                                                           event; ``a_trig_rise_on_firing``
``p_fire_held``               controller     PDR           ``fire`` never falls within a capture, only when
                                                           an arm takes effect; ``a_fire_monotonic``
``p_stop_stores_nothing``     controller     PDR           once the post-trigger count has stopped the
                                                           capture, neither ``store_o`` nor
                                                           ``flush_capt_o``; ``a_stop_stores_nothing``
``p_done_after_count``        controller     PDR           ``done_o`` only with ``stop`` set, in IDLE;
                                                           ``a_done_after_count`` with ``a_done_in_idle``
``p_flush_end_no_inflight``   controller     PDR           a flush not stopped by the count, with
                                                           ``ring_size`` of 8 or more, ends only after a
                                                           cycle with no channel's ``inflight`` and no
                                                           ``push_capt``;
                                                           ``a_flush_end_nothing_in_flight``
``p_active_change_at_idle``   channel        PDR           the active configuration changes only after a
                                                           cycle in HUNT, BREAK_WAIT or LINE_WAIT;
                                                           ``a_active_change_at_idle`` with
                                                           ``a_idle_at_idle_point``
``p_active_held``             channel        PDR           it changes only on an adoption; ``a_active_held``
``p_adopt_at_idle``           channel        PDR           an adoption that changes the settings (the
                                                           receiver's ``adopt_i``, the matcher's
                                                           ``clear_i``) needs the pending flag and the idle
                                                           flag; ``a_change_at_idle``
``p_idle_flag_at_idle_point`` channel        PDR           the receiver's idle flag only in HUNT,
                                                           BREAK_WAIT or LINE_WAIT (the 8x exception of
                                                           section 2.3 is not part of the proof);
                                                           ``a_idle_at_idle_point`` (``ot_uart_rx``)
``p_clear_only_on_change``    channel        k-ind. 4      an unchanged adoption never clears the trigger
                                                           history: the matcher's ``clear_i`` always comes
                                                           with a change of the active configuration;
                                                           ``a_clear_only_on_change``
``p_pulse_no_flip``           glitch filter  PDR           from a saturated count, a pulse of any length
                                                           flips the output only when it covers three tick
                                                           samples and a clock sample before the first of
                                                           them or after the third;
                                                           ``a_flip_on_tick_prev`` with
                                                           ``a_flip_after_tick``
``p_flip_needs_three``        glitch filter  PDR           a flip comes on the third tick sample against the
                                                           output level at the earliest;
                                                           ``a_flip_needs_three``
``p_set_high``                glitch filter  PDR           after a set the output is 1, ``line_q`` 1, no
                                                           flip waits and the count is 3, or 2 where the
                                                           set cycle's tick sampled 0; ``a_set_high``
``p_set_output_unchanged``    glitch filter  PDR           a set leaves the output of its own cycle as the
                                                           state gave it
``p_low_long_exact``          low-run        PDR           ``long_o`` is 1 exactly when the present low run
                              measure                      has lasted (n - n0) clocks with (n - n0) x
                                                           ``baud_inc`` at least 2^(ACC_W+1), against a
                                                           wide reference sum; ``a_long_exact``
``p_low_long_holds``          low-run        PDR           once 1, ``long_o`` stays 1 while the line stays
                              measure                      low; ``a_long_holds``
============================= ============== ============= ==================================================

The glitch-filter wrapper constrains its input to one pulse against the
saturated level (the count saturated, no flip waiting, the line at that
level in the cycle before), of any length in clock samples, then the level
for good, with the ticks free in every cycle and the set free before the
pulse and absent from it on. Since a pulse shorter than two
tick periods never covers three tick samples and a clock sample beyond them
(section 4.2), ``p_pulse_no_flip`` gives target 3's filter half for every
tick period. The RTL assertion ``a_flip_needs_three`` is the design-side
form (a flip comes on the third tick sample against the output level since
the count last saturated at it, at the earliest), which the wrapper proves
as well. Its cover task reaches a two-sample pulse, a flip abandoned after a
pulse of exactly three tick samples, a flip completed through
``flip_wait``, a flip by a pulse that starts off a tick, a set from the low
level and in a waiting flip, and a pulse after a set.

The low-run wrapper instantiates the tick generator with it at ACC_W 8 and a
free increment held constant after reset, with a free line, and compares
``long_o`` with a reference that adds the increment once per clock of the run
after its first, in a register wide enough not to wrap, and holds a flag once
that sum reaches 2^(ACC_W+1) (PDR did not finish within five minutes against
a clock count times the increment, which needs a multiplier). A second task
(``prove_ref``, k-induction, lemmas ``h_ref_*``) proves that sum equal to the
run's clock count, saturated at 2^(ACC_W+1), times the increment. Its cover
task reaches ``long`` through the phase compare (K 2) and through K 3, and a
run that ends one clock before it. In simulation ``a_long_exact`` checks the
same sum from the phase's steps, with ``a_tick_is_carry`` the tick
generator's side of the identity.

11. Targets and how they are measured
=====================================

======= ======================================================= =====================
target  figure (the requirement's)                              measured by
======= ======================================================= =====================
T1      ``trig_o`` rises no more than 3 clocks after the        top-level test against
        first-stop-bit sample strobe of a matching frame, the   the model's first stop
        same delay for every channel and pattern (and every     sample tick
        ``trig_count``: one clock at 16x, two at 8x, section    (``make test``)
        5.2)
T2      16x oversampling, 8 data bits, 2 stop bits, sender off  2,000 random frames
        by ±2%: zero byte errors                                per channel and offset
                                                                (``make test``)
T3      pulses shorter than two oversample ticks (about         filter, receiver and
        1.08 µs at 115,200 baud) never start a frame and never  channel unit tests,
        change a data bit                                       a top-level test
                                                                (``make test``)
clock   50 MHz closed on sky130hd, slow and fast corners        ``make pnr``, then
                                                                ``make netlist``
======= ======================================================= =====================

12. Unit interfaces
===================

These port lists are binding: units and their tests are written from them.
Types ``ch_cfg_t``, ``cfg_t``, ``frame_t`` and ``uart_rec_t`` (the record
layout of section 6) are from ``ot_uart_pkg``; ``glb_cfg_t``, ``cap_state_e``
and ``rec_t`` (a record with only the common fields named: ``trigger``,
``lost``, ``lost_count``) from ``ot_pkg``. Every unit also has ``clk_i`` and
``rst_ni``. Module parameters use the requirement's names; ``PTR_W =
$clog2(DEPTH) + 1`` (7 by default, DEPTH of section 7.1) is the width of every buffer count
and burst length below. Widths in brackets; one bit where none is given.

``ot_sync_2ff #(WIDTH = 1, RESET_VALUE = '1)``
  in ``d_i[WIDTH]``; out ``q_o[WIDTH]``.

``ot_ram_1r1w #(DEPTH = 64, WIDTH = 64)``
  in ``wr_en_i``, ``wr_addr_i[$clog2(DEPTH)]``, ``wr_data_i[WIDTH]``,
  ``rd_en_i``, ``rd_addr_i``; out ``rd_data_o[WIDTH]`` (registered: the
  entry read in the cycle of ``rd_en_i``, held until the next read).

``ot_tick_gen #(ACC_W = 24)``
  in ``baud_inc_i[ACC_W]``; out ``tick_o``, ``phase_o[ACC_W]`` (``acc``,
  a flop).

``ot_low_run #(ACC_W = 24)``
  in ``tick_i``, ``phase_i[ACC_W]`` (the tick generator's ``phase_o``),
  ``line_i`` (synchronized); out ``long_o`` (``long`` of section 4.6,
  combinational).

``ot_glitch_filter``
  in ``tick_i``, ``line_i`` (synchronized), ``set_i`` (the receiver's
  ``filt_set_o``, section 4.2, "Set"); out ``line_o`` (filtered: ``line``
  of section 4.2, combinational from flops and ``line_i``).

``ot_uart_rx #(OVERSAMPLE = 16)``
  in ``tick_i``, ``line_i`` (filtered), ``sync_i`` (synchronized, unfiltered,
  for the timestamp and, at OVERSAMPLE 8, the sample vote), ``ts_i[40]``, ``ts_clear_i`` (the controller's
  ``ts_clear_o``, section 4.4), ``cfg_i`` (``ch_cfg_t``, active, already
  clamped), ``hit_i`` (the matcher's hit gated with the controller's
  ``fire``, same cycle as ``strobe_o``: the frame's ``trigger`` field),
  ``capture_i`` (the controller's ``capture``: the frame's ``capt`` bit at
  its strobe), ``adopt_i`` (an adoption in this cycle: no start; at
  OVERSAMPLE 8 a start deferred, and ignored in a cycle without ``idle_o``),
  ``low_long_i`` (the low-run measure's ``long_o`` at OVERSAMPLE 8, for the
  long start; unused at 16),
  ``frame_ready_i``;
  out ``filt_set_o`` (at OVERSAMPLE 8, a frame completion with ``s == 1``
  on a low filtered line, section 4.3, STOP1; 0 at 16), ``idle_o`` (HUNT,
  BREAK_WAIT or LINE_WAIT, but not a cycle at 8 in which a start may go
  straight to DATA, section 4.5), ``inflight_o`` (a frame
  with ``capt`` set is between its strobe and the packer's grant), ``data_done_o`` (one cycle, the
  cycle after the last data bit was sampled: ``data_o`` is complete),
  ``data_o[9]`` (data assembled so far, LSB aligned once complete; held until
  the next frame starts), ``strobe_o`` (stop strobe), ``par_err_o``,
  ``framing_o``, ``brk_o`` (strobe-cycle classification, combinational, valid
  with ``strobe_o``), ``done_o`` (one cycle: the frame completed in this
  cycle), ``done_good_o`` (with ``done_o``: no parity error, no framing error
  on either stop bit, not a break), ``frame_valid_o``, ``frame_o``
  (``frame_t``, loaded at the end of the ``done_o`` cycle).

``ot_trig_match``
  in ``cfg_i`` (``ch_cfg_t``, active, clamped), ``clear_i`` (an adoption that changes
  the settings),
  ``data_done_i``, ``data_i[9]``, ``strobe_i``, ``par_err_i``,
  ``framing_i``, ``brk_i``, ``done_i``, ``done_good_i``; out ``hit_o``
  (combinational, only with ``strobe_i``). History shifts on ``done_i &&
  done_good_i`` with ``data_i``; clears on ``done_i && !done_good_i`` and on
  ``clear_i``.

``ot_cfg_shadow #(N_CH = 4, type cfg_t = ot_pkg::cfg_t)``
  in ``cfg_i`` (``cfg_t``), ``apply_i``, ``adopt_i[N_CH]``; out
  ``pend_o[N_CH]``, ``pend_cfg_o`` (``cfg_t``, the pending copy; reset to
  ``ChCfgReset`` per channel and ``GlbCfgReset``).

``ot_channel #(OVERSAMPLE = 16, ACC_W = 24)``
  in ``rx_i`` (raw), ``pend_cfg_i`` (``ch_cfg_t``), ``pend_i``,
  ``ts_i[40]``, ``ts_clear_i``, ``capture_i``, ``fire_i``,
  ``frame_ready_i``; out ``adopt_o`` (one cycle: the channel
  adopts ``pend_cfg_i`` at the end of this cycle, changed or not; the
  receiver's ``adopt_i`` and the matcher's ``clear_i`` are the changing
  adoption, section 2.3), ``hit_o`` (ungated:
  the controller counts events from it), ``inflight_o``,
  ``frame_valid_o``, ``frame_o`` (``frame_t``).

``ot_rec_pack #(N_CH = 4)``
  in ``frame_valid_i[N_CH]``, ``frame_i`` (``frame_t [N_CH-1:0]``); out
  ``frame_ready_o[N_CH]``, ``push_o``, ``push_rec_o`` (``uart_rec_t``, lost
  fields 0), ``push_capt_o`` (the pushed frame's ``capt``, only with
  ``push_o``).

``ot_rec_ring #(PRE_DEPTH = 32, ITEM_MAX = 1, DEPTH = 2 * PRE_DEPTH)``
  in ``clear_i``, ``store_i`` (PRETRIG or TRIGGERED, not during ``ts_clear``), ``pretrig_i``,
  ``pre_depth_i[6]`` (raw; the ring clamps), ``push_i``, ``push_rec_i``
  (``rec_t``), ``push_len_i[3]`` (the item's record count, with its head;
  section 7.5), ``rd_en_i`` (hand the entry at ``rp`` to the writer and
  advance ``rp``; only while ``avail_o > 0``), ``commit_i``,
  ``commit_len_i[PTR_W]`` (free that many entries at ``cp``),
  ``push_capt_i`` (the packer's ``push_capt_o``), ``flush_capt_i`` (FLUSH
  after a disarm: take pushes with ``push_capt_i``);
  out ``avail_o[PTR_W]``, ``held_o[PTR_W]``, ``rd_data_o[64]`` (the cycle
  after ``rd_en_i``), ``empty_o`` (``held == 0``), ``ovf_o`` (sticky),
  ``stored_o`` (a head is written in this cycle), ``stored_trig_o`` (its
  trigger bit, with ``stored_o``), ``dropped_trig_o`` (the trigger bit of a
  head dropped for a full buffer), all combinational (sections 7.1, 7.5).
  ITEM_MAX is 1..4 and at most PRE_DEPTH (section 7.5); at 1 the ring ignores
  ``push_len_i`` and ``item_cont``. DEPTH (entries) is a power of two, at
  least 2 x PRE_DEPTH and at most 64; ``ot_capture_path`` sets it as in
  section 7.1.

``ot_capture_ctrl #(N_CH = 4)``
  in ``arm_i``, ``hit_i[N_CH]``, ``glb_cfg_i`` (``glb_cfg_t``, pending),
  ``wr_idle_i``, ``ring_empty_i``, ``bus_err_i`` (the writer's sticky flag),
  ``inflight_i[N_CH]`` (the channels' ``inflight_o``), ``push_capt_i`` (the
  packer's), ``stored_i``, ``stored_trig_i``, ``dropped_trig_i`` (the ring's);
  out ``ts_o[40]``, ``trig_o``, ``state_o`` (``cap_state_e``),
  ``arm_start_o`` (one cycle: the arm takes effect at the end of it),
  ``ts_clear_o`` (that cycle and the TsSyncLatency cycles after it, section
  4.4),
  ``glb_cfg_o`` (the copy latched at arm; in the arm cycle still the old
  one), ``store_o``, ``pretrig_o``, ``drain_o``
  (TRIGGERED or FLUSH), ``flush_o``, ``busy_o``, ``capture_o``, ``fire_o``
  (section 5.3), ``flush_capt_o``, ``done_o`` (section 7.3),
  ``ring_base_o[32]`` (the latched ``ring_base``; in the arm cycle itself
  ``glb_cfg_i.ring_base``, so the writer restarts at the new base on the same
  edge), ``trig_lost_o`` (section 7.3).

``ot_axi_writer #(BURST_LEN = 16, MAX_OUTSTANDING = 2, PTR_W = 7, AW_ID = 0, AW_CACHE = 4'b0011, AW_PROT = 3'b000, type axi_req_t, type axi_rsp_t)``
  in ``start_i`` (arm: offset 0, ``wr_ptr_o <= ring_base_i``, sticky flags
  and the trigger address clear), ``ring_base_i[32]`` (the controller's
  ``ring_base_o``), ``ring_size_i[32]``, ``flush_timeout_i[16]`` (latched:
  the new values from the cycle after ``start_i``),
  ``drain_i``, ``flush_i``, ``avail_i[PTR_W]``, ``rd_data_i[64]``,
  ``axi_rsp_i``, ``trig_lost_i`` (the controller's ``trig_lost_o``); out
  ``rd_en_o``, ``commit_o``, ``commit_len_o[PTR_W]``,
  ``axi_req_o``, ``wr_ptr_o[32]``, ``bus_err_o``, ``wrap_o``, ``idle_o``,
  ``trig_addr_o[32]``, ``trig_addr_valid_o`` (section 8, from flops).
  AW_ID is ``logic [3:0]``, AW_CACHE ``logic [3:0]``, AW_PROT
  ``logic [2:0]``.

``ot_capture_path #(N_HIT = 4, PRE_DEPTH = 32, ITEM_MAX = 1, BURST_LEN = 16, MAX_OUTSTANDING = 2, AW_ID = 0, AW_CACHE = 4'b0011, AW_PROT = 3'b000, type axi_req_t, type axi_rsp_t)``
  the buffer, controller and writer with the connections of section 7.4;
  ``PTR_W`` as above for the DEPTH it gives the buffer.
  In ``arm_i``, ``hit_i[N_HIT]``, ``inflight_i[N_HIT]`` (the front end's,
  section 7.3), ``push_i``, ``push_rec_i`` (``rec_t``), ``push_len_i[3]``
  (section 7.5), ``push_capt_i`` (the packer's), ``glb_cfg_i`` (``glb_cfg_t``, the pending copy); out ``ts_o[40]``,
  ``ts_clear_o``, ``arm_start_o``, ``capture_o``, ``fire_o`` (the
  controller's, for the front end); ``axi_req_o``, in ``axi_rsp_i``; out
  ``trig_o``, ``wr_ptr_o[32]``, ``ovf_o``, ``bus_err_o``, ``busy_o``,
  ``wrap_o``, ``done_o``, ``trig_addr_o[32]``, ``trig_addr_valid_o`` (the
  top's ports of section 1.2). Every output is its unit's output unchanged.
  N_HIT is ``int unsigned`` (default ``NHitDefault``); the other parameters
  as ``ot_axi_writer`` and ``ot_rec_ring``, the types defaulting to
  ``ot_pkg::axi_req_t`` and ``ot_pkg::axi_rsp_t``.

``odeon_trig #(N_CH, OVERSAMPLE, ACC_W, PRE_DEPTH, BURST_LEN, MAX_OUTSTANDING, AW_ID, AW_CACHE, AW_PROT, type cfg_t, type axi_req_t, type axi_rsp_t)``
  the ports of section 1.2.

13. Test plan
=============

Unit tests run each unit alone against the Python model in ``tests/model``
(written from this document); top-level tests run ``odeon_trig`` with
cocotbext-uart's UartSource on the lines, cocotbext-axi's AxiRam as memory
(random ready stalls, injected error responses), and sigrok-cli's UART decoder
as an independent check of the line dump against memory. Every random test
has a fixed, named seed. Builds use random initial state and assertions on.

Each cover point below is observed from the design's own signals: by the SV
``cover property`` (or covergroup bin set) of the same name in
``tests/cover/<unit>_cover.sv``, bound into the unit in coverage builds,
every bin of which must be hit; or, for a measured figure (the points listed
in ``tests/cover/measured.txt``: tick drift, the rate figures, the 8x glitch
measurement and the trigger latency), by the test check named there. ``make coverage`` reads the
hits from the merged coverage data and fails on a point not hit.

============================ =========================================================
cover point                  meaning
============================ =========================================================
cp_tick_drift                1,000,000 clocks of ticks equal floor(N*inc/2^24)
cp_tick_drift_acc_w          the drift check at ACC_W 16 and 32
cp_tick_consecutive          ticks on consecutive cycles
cp_filter_two_sample_pulse   a two-sample pulse does not flip the filter
cp_filter_three_sample_pulse a pulse of three tick samples and one clock sample
                             beyond them flips it
cp_filter_flip_wait_done     a flip completed through ``flip_wait``: the clock
                             after the third tick still shows the new level
cp_filter_flip_abandoned     a flip abandoned: a pulse of exactly three tick
                             samples, the line back in the cycle after the third
cp_rx_all_formats            5..9 data bits x none/even/odd x 1/2 stop bits
cp_rx_false_start            a start dropped at re-qualification
cp_rx_false_start_edge       real start edge during a false start keeps its timestamp
cp_rx_glitch_start_under     glitch just under the limit inside the start bit
cp_rx_glitch_start_over      glitch just over the limit inside the start bit
cp_rx_start_edge_held        a falling edge in the start bit, before the filtered
                             start, held off by the edge lock: the frame keeps the
                             timestamp of its first falling edge
cp_rx_start_edge_stale       the same with that first edge stale (an arm between it
                             and the held edge): the frame is dropped whole
cp_rx_start_edge_early       a falling edge on the clock after the third tick sample
                             of a high run that began on a clock before its first,
                             after a false start: the lock releases on that tick
                             (``high_early``), the frame takes that edge
cp_rx_t3_pulse               a low pulse on exactly three tick samples, from the
                             first one's clock to the third one's (the longest
                             under two ticks): on an idle line no start, in a high
                             data bit just before its sample the bit reads 1;
                             also at the top level, at OVERSAMPLE 16 and 8 (T3)
cp_rx_parity_err             parity error recorded
cp_rx_framing_err            framing error, first and second stop bit
cp_rx_framing_resync         last stop bit held low: one record, resync on next start
cp_arm_across_frame          a frame whose start edge precedes the arm is dropped whole
cp_halt_drops_arm            an arm pending at a bus error is dropped; a new edge re-arms
cp_flush_no_ring             ring_size below 8: the flush ends, nothing is written
cp_rx_break                  break, and a long break giving one record
cp_rx_gap                    idle-gap flag set and not set
cp_rx_b2b_plus2              back-to-back frames at +2% with one stop bit
cp_rx_rate_minus2            2,000 8N2 frames at -2%, zero errors (T2)
cp_rx_rate_plus2             2,000 8N2 frames at +2%, zero errors (T2)
cp_rx_rate_os8               T2's figure at OVERSAMPLE 8: the largest sender
                             offset each way with 0 errors in 2,000 8N2 frames
cp_rx_t3_os8                 T3 at OVERSAMPLE 8: a pulse under two ticks at every
                             tick phase of every bit position, 1,040 frames
cp_rx_late_fix_data          at OVERSAMPLE 8, a data bit whose vote ends in a bare
                             run on its own tick, settled by the next clock
                             sample: the bit changes, and it keeps its value
cp_rx_late_false_start       at OVERSAMPLE 8, a re-qualification settled by the
                             next clock sample, which is high: a false start one
                             cycle after the tick
cp_rx_late_stop              at OVERSAMPLE 8, a first or second stop sample whose
                             vote ends in a bare run on its own tick, settled by
                             the next clock sample: it changes (no false framing
                             error or break), and it keeps its value
cp_rx_negative_lead          at OVERSAMPLE 8, a start with ``est`` 0 or 1 (the
                             first start edge after an enable, on a line low
                             before it, or a frame right behind a low pulse at
                             the end of a stop bit): ``tcnt`` starts at
                             8 + lead and wraps to 0, the frame is received as
                             sent
cp_rx_next_edge              at OVERSAMPLE 8, a start whose samples follow the
                             next edge (``base`` below ``age``): with the start
                             edge before *S* (a low pulse in the stop bit) and
                             with it on *S* or the tick after it; and a start
                             with ``est`` 5 (lead 3)
cp_rx_stop_set               at OVERSAMPLE 8, a frame completion with the last
                             stop sample 1 on a low filtered line: the filter
                             is set, the edge lock clears, the frame behind it
                             is received as sent with its own start edge
cp_rx_vote_after             at OVERSAMPLE 8, a sample whose run of three votes
                             (not the newest) has the other level on the clock
                             before its first vote and its own on the clock
                             after its last: the run is kept, not overturned
cp_rx_edge_tick_high         at OVERSAMPLE 8, a start whose edge's first tick
                             samples high (a high pulse over it): ``age``
                             counts from that tick
cp_rx_long_start             at OVERSAMPLE 8, a long start to START (``base``
                             2: a seven-sample start bit with a high pulse on
                             its third to fifth tick samples), one to DATA
                             (``base`` 6 or 7), and one refused by its
                             re-qualification sample
cp_rx_long_alt               at OVERSAMPLE 8, a long start with its start
                             edge in reserve whose re-qualification passes on
                             the next edge, and one that turns to the start
                             edge, to DATA
cp_rx_long_adopt             at OVERSAMPLE 8, a long start to START deferred
                             by an adoption cycle
cp_rx_defer_tick             at OVERSAMPLE 8, a deferred start with a tick
                             counted in a later adoption cycle, one with a
                             tick counted in its start cycle, and one whose
                             re-qualification comes in HUNT (passed and
                             failed)
cp_rx_start_firm             at OVERSAMPLE 8, a HUNT cycle with a start
                             straight to DATA (a long start past its
                             re-qualification, a deferred re-qualification)
                             and ``idle`` 0 in it
cp_low_run_long              ``long`` reached with K == 2 (the phase compare)
                             and with K == 3, and a run that ends one clock
                             short of it
cp_match_len_1_4             pattern lengths 1 to 4 with masks
cp_match_overlap             overlapping occurrences
cp_match_clear               history cleared by an error, a break, a changing
                             adoption
cp_cfg_apply_midframe        apply during a frame on one channel, others running
cp_cfg_apply_twice           two applies before adoption
cp_cfg_adopt_break_wait      adoption in BREAK_WAIT: no record, one break record,
                             frames after the line idles under the new settings
cp_cfg_adopt_line_wait       adoption in LINE_WAIT, the receiver still waits for
                             the line to rise
cp_cfg_adopt_start_cycle     a changing adoption in the cycle of a start holds
                             it one cycle; an unchanged one does not
cp_cfg_unchanged_history     apply of unchanged settings (also with baud_inc
                             bits above ACC_W): history and pattern kept
cp_cfg_unchanged_midframe    unchanged settings adopted at once during a frame
cp_cfg_disable_low_line      channel disabled, or enabled, while its line is
                             held low: no record from the low stretch
cp_cfg_zero_inc_disabled     enable with baud_inc 0 in its low ACC_W bits adopts
                             as disabled
cp_rx_capt                   capt at the strobe, kept through a second stop bit
cp_rx_inflight               inflight from the cycle after the strobe to the grant
cp_acc_w_top                 top-level smoke traffic at ACC_W 32 and 16 (test_top_smoke variants)
cp_ring_pre_depth_0_1_32     pre-trigger retention at 0, 1 and 32
cp_ring_full_drop            drop, lost and lost_count, ovf_o
cp_ring_wrap_at_trigger      buffer pointers wrap at the trigger instant
cp_axi_split_ring_end        burst split at the ring end
cp_axi_split_4k              burst split at a 4 KB boundary
cp_axi_two_outstanding       two bursts awaiting response
cp_axi_err_halt              SLVERR and DECERR halt at a burst boundary
cp_mem_wrap_at_trigger       memory ring wrap coinciding with the trigger
cp_trig_latency              trig_o one clock after the model's first stop
                             sample tick, every channel, pattern, parity,
                             framing and break (T1); two clocks at OVERSAMPLE 8
cp_reset_in_operation        reset during frames and bursts
cp_trig_nth                  trig_count 0, 1, 2, 3, 300 and 65535: only the n-th
                             and later events fire, flag records and move to
                             TRIGGERED; T1 one clock (two at OVERSAMPLE 8) for
                             every count and channel
cp_post_count_stop           the count completes in TRIGGERED and in FLUSH after
                             a disarm; nothing taken after it; ``done_o`` at the
                             flush end, held with ``arm_i`` high, cleared by an arm
cp_post_count_0_1            ``post_count`` 0 (no limit) and 1
cp_post_count_fill           pre-trigger + 1 + ``post_count`` records exactly fill
                             the memory ring: ``wrap_o``, nothing overwritten
cp_post_count_wrap           a count larger than the memory ring: it wraps
cp_post_count_drops          full-buffer drops while the count runs: not counted,
                             ``lost`` on the next stored record
cp_post_count_disarm         disarm before the count is reached: ``done_o`` low
cp_flush_waits_in_flight     a flush after a disarm waits for ``inflight`` and
                             ``push_capt``; after the count it does not
cp_ring_flush_capt           FLUSH after a disarm takes only ``push_capt`` pushes
                             (written or dropped); ``stored_o``/``stored_trig_o``
cp_capt_disarm               ``arm_i`` falls between the stop bits of the two-stop
                             frame that fired the trigger: it is in memory
cp_capt_count_end            captured frames in flight when the count completes
                             are not stored; the trigger record always is
cp_trig_addr_wrap            trigger record on the memory ring's last word and on
                             its first word after a wrap; wraps before and after it
cp_trig_addr_err             an error response on (or before) the trigger record's
                             burst: ``trig_addr_valid_o`` never sets
cp_axi_aw_attr               AWID, AWCACHE and AWPROT from non-default parameters
cp_ts_wrap                   records of every channel on both sides of the 2^40
                             timestamp wrap (counter deposited by the testbench)
============================ =========================================================
