=====================================================
odeon-i2c: I2C decode, trigger and capture front end
=====================================================

.. contents::
   :local:
   :depth: 2

1. Overview
===========

odeon-i2c is the I2C companion of odeon-trig (``doc/spec.rst``) for the same
bench logic analyzer, a block of its own with its own top, file list, tests
and flow settings. It is a passive monitor of one I2C bus: it watches the two
open-drain lines ``scl_i`` and ``sda_i`` as logic levels from a line
receiver, recognizes START, repeated START and STOP conditions, decodes every
address byte (7-bit, 10-bit, general call, START byte, Hs-mode master code)
and data byte with its ACK or NACK, follows clock stretching of any length, flags misplaced
conditions, bits without a START and a stuck bus, raises ``trig_o`` a fixed
time after an enabled event, and writes one 64-bit record per event, with the
full 40-bit timestamp, to instrument memory through an AXI4 write master. One
clock, ``clk_i``, 50 MHz; one active-low asynchronous reset.

The capture path is odeon-trig's, used unchanged through its ports: the
synchronizer wrapper and ``ot_capture_path`` with N_HIT = 1 and ITEM_MAX = 1
(buffer ``ot_rec_ring``, controller ``ot_capture_ctrl``, writer
``ot_axi_writer``; ``doc/spec.rst`` sections 7, 7.5 and 8 apply word for
word, with "frame" read as "I2C event" and "stop strobe" as "event cycle").
Everything I2C-specific is in ``rtl/i2c/`` with the prefix ``oi_``.

::

  scl_i, sda_i -> ot_sync_2ff -> 2 x oi_spike_filter -> oi_cond_det ---------------+
                  (WIDTH 2)      (majority of 2L+1    edges, SCL high run, START/  |
                                  samples, L = 0..7)  STOP qualification, bit      |
                                                      sample, bus timeout, event   |
                                                      timestamps, arm window       |
                                                        | cond, bit, timeout       |
                                                        v                          |
                                                    oi_byte_dec                    |
                                                    bus state, bytes, ACK, 10-bit, |
                                                    general call, START byte,      |
                                                    partial bytes -> events a, b   |
                                                        |                          |
                                          +-------------+-------------+            |
                                          v                           v            |
                                    oi_trig_match                oi_rec_pack       |
                                    address match, NACK,         2-entry record    |
                                    data pattern, enables        FIFO, kind        |
                                          | hit   ^ fire         enables           |
             cfg_i, cfg_apply_i           |       |                 | push         |
                   |                      |       |        .........v...........   |
                   v                      |       |        : ot_rec_ring       :   |
             oi_cfg_shadow      ..........v.......|........:   (ot_ram_1r1w)   :   |
             (pending copy;     : ot_capture_ctrl <-------->  ot_axi_writer    :   |
              bus part adopted  : trig_o, busy_o, done_o,    axi_req_o/rsp_i,  :   |
              at an idle point; : 40-bit time base ts ------ wr_ptr_o, wrap_o, :---+
              global part at    :                            bus_err_o, ...    :
              arm)              :.............. ot_capture_path (N_HIT = 1) ...:

``odeon_i2c`` is the top: the units above and ``ot_capture_path``, wiring
only. Every unit is one module in one file; ``oi_pkg`` holds the I2C types,
defaults, record layout and the clamp; the shared types (``glb_cfg_t``,
``rec_t``, AXI structs, ``cap_state_e``) come from ``ot_pkg``.

1.1 Parameters
--------------

=============== ======= ================= ==========================================
parameter       default legal             meaning
=============== ======= ================= ==========================================
PRE_DEPTH       32      1..32, a power    pre-trigger records kept; buffer is
                        of two            2 x PRE_DEPTH x 64 bits, at most 4,096
BURST_LEN       16      1..PRE_DEPTH      beats in a full AXI burst
MAX_OUTSTANDING 2       1..2              AXI write bursts awaiting a response
AW_ID           0       4 bits            AWID of every burst
AW_CACHE        0011    4 bits            AWCACHE
AW_PROT         000     3 bits            AWPROT
cfg_t           oi_pkg  struct            configuration type ``oi_cfg_t``
                                          (``bus`` of ``oi_bus_cfg_t``, ``glb``
                                          of ``ot_pkg::glb_cfg_t``)
axi_req_t,      ot_pkg  struct            AXI4 write request and response types
axi_rsp_t
=============== ======= ================= ==========================================

The top stops at elaboration on an illegal set: PRE_DEPTH, BURST_LEN and
MAX_OUTSTANDING through its ``ot_capture_path`` (``doc/spec.rst`` 7.4), the
width of ``cfg_t`` and of the record (one 64-bit beat) itself. The meanings
are those of ``doc/spec.rst`` section 1.1.

1.2 Top-level ports
-------------------

================= ===== ============== =============================================
port              dir   type           meaning
================= ===== ============== =============================================
clk_i             in    logic          50 MHz clock
rst_ni            in    logic          asynchronous assert, synchronous release
scl_i             in    logic          raw, unsynchronized SCL level (line
                                       receiver output; high = released)
sda_i             in    logic          raw, unsynchronized SDA level
cfg_i             in    cfg_t          configuration, sampled on ``cfg_apply_i``
cfg_apply_i       in    logic          one-clock request to take ``cfg_i``
arm_i             in    logic          level: high = capture armed
trig_o            out   logic          trigger output, from a flop
axi_req_o         out   axi_req_t      AW, W, B-ready; every field from a flop
axi_rsp_i         in    axi_rsp_t      AW-ready, W-ready, B channel
wr_ptr_o          out   [31:0]         byte address after the last acknowledged
                                       burst
ovf_o             out   logic          sticky: a record was dropped (buffer full)
bus_err_o         out   logic          sticky: SLVERR or DECERR seen on AXI
busy_o            out   logic          capture armed, flushing or bursts in flight
wrap_o            out   logic          sticky: the memory ring has wrapped
done_o            out   logic          sticky: the capture stopped on its
                                       ``post_count`` and its flush ended
trig_addr_o       out   [31:0]         byte address of the trigger record
trig_addr_valid_o out   logic          ``trig_addr_o`` holds (its burst was
                                       acknowledged OKAY)
================= ===== ============== =============================================

``trig_o`` to ``trig_addr_valid_o`` have exactly the meanings of the
odeon-trig ports of the same names (``doc/spec.rst`` sections 1.2, 5.3, 7,
8): they come from the same units. ``bus_err_o`` is the AXI error flag; an
I2C bus error (section 10) is a record kind and a trigger, never this port.
``cfg_i``, ``cfg_apply_i`` and ``arm_i`` are synchronous to ``clk_i``.

1.3 Conventions
---------------

As in ``doc/spec.rst`` 1.3: every unit is registered, a "cycle" is one
``clk_i`` period, a value "in cycle n" is what a flop holds between rising
edges n and n+1, and every rule is stated per cycle so that a cycle-based
model reproduces the RTL bit for bit. T is the clock period (20 ns). ``scl``
and ``sda`` without suffix are the **conditioned lines**, the spike filters'
outputs (section 3); ``scl_q`` and ``sda_q`` are their values in the previous
cycle (flops, reset 1). L is the active ``filter_len``. P = 3 and Q = 6 are
the condition detector's setup and hold windows (section 4), fixed constants
``CondSetup`` and ``CondHold`` of ``oi_pkg``.

1.4 Integration rules
---------------------

* ``rst_ni``, ``cfg_i``, ``cfg_apply_i``, ``arm_i``, the AXI slave, the ring
  base and size and the 2^40 time base: as ``doc/spec.rst`` 1.4.
* ``scl_i`` and ``sda_i`` are asynchronous logic levels from a line receiver
  (the block never drives the bus). An unused block has both tied high and
  stays disabled.
* The bus meets the timing of section 4.3 (the I2C-bus specification's
  minimum times, taken as the intervals between the transitions at these two
  pins) for error-free decoding.

2. Configuration
================

``oi_cfg_t`` is ``{bus, glb}``: ``bus`` is ``oi_bus_cfg_t`` (below), ``glb``
is ``ot_pkg::glb_cfg_t``, exactly odeon-trig's global part (``doc/spec.rst``
2.2), used by the shared units only.

2.1 Bus fields (``oi_bus_cfg_t``)
---------------------------------

Declared in this order in ``oi_pkg`` (first field = most significant bits of
the packed struct).

================== ======= ======= ===============================================
field              width   reset   meaning and out-of-range handling
================== ======= ======= ===============================================
enable             1       0       0: decoder held in its reset state: no
                                   events, no records, no triggers
filter_len         3       3       spike filter L (section 3.2): a pulse seen on
                                   at most L samples never passes; 0: off
addr7_val          7       0       7-bit address to match
addr7_mask         7       0       1 = compare this address bit
addr_rw            2       ANY     R/W select of both address matches: 0 ANY,
                                   1 WRITE (R/W bit 0), 2 READ (R/W bit 1);
                                   3 reads as ANY
addr10_val         10      0       10-bit address to match
addr10_mask        10      0       1 = compare this address bit
pat_len            3       0       0..4 data bytes in the pattern sequence,
                                   0: no pattern trigger; 5..7 read as 4
pat_byte[0..3]     4 x 8   0       pattern bytes, [0] first in time
pat_mask[0..3]     4 x 8   0       1 = compare this bit
trig_start_en      1       0       a START fires a trigger
trig_rstart_en     1       0       a repeated START fires a trigger
trig_stop_en       1       0       a STOP fires a trigger
trig_addr7_en      1       0       a 7-bit address match fires a trigger
trig_addr10_en     1       0       a 10-bit address match fires a trigger
trig_addr_nack_en  1       0       a NACK after an address byte fires (not
                                   after a START byte or an Hs-mode master
                                   code, never acknowledged by design)
trig_data_nack_en  1       0       a NACK after a data byte of a write
                                   transfer fires (a slave refusing data;
                                   a master-receiver NACKs the last byte of
                                   every read, section 8.1)
trig_bus_err_en    1       0       an I2C bus error (PARTIAL, NO_START, STOP
                                   right after START) fires
trig_timeout_en    1       0       a bus timeout fires
rec_cond_en        1       1       keep START, RSTART and STOP records
rec_addr_en        1       1       keep address records (kinds 3..8, 13)
rec_data_en        1       1       keep DATA records
rec_err_en         1       1       keep PARTIAL, NO_START and TIMEOUT records
bus_timeout        24      0       bus timeout in clocks (section 4.6), 0: off
================== ======= ======= ===============================================

A record of a kind whose ``rec_*_en`` is 0 is still kept when it carries the
``trigger`` bit, so the trigger record of a capture always reaches the buffer
and the post-trigger count can start (``doc/spec.rst`` 7.3). The data
pattern trigger is on when ``pat_len`` is not 0.

**Clamp.** Applied when the bus part is adopted, so the active copy holds
legal values only: ``pat_len`` 5..7 to 4, ``addr_rw`` 3 to ANY; every other
field copied as it is.

2.2 When a change takes effect
------------------------------

``cfg_apply_i`` high in cycle *a* copies all of ``cfg_i`` into the pending
copy of ``oi_cfg_shadow`` at the end of cycle *a* and sets the pending flag
``pend``. A later apply before adoption replaces the pending copy (the latest
apply wins); an apply in an adoption cycle leaves the flag set.

The bus part is **adopted** with a change only at an **idle point**: no
transaction is in progress and nothing is being qualified. With ``state`` the
decoder's state (section 5.1), ``pending`` and ``cand`` the condition
detector's pending and new candidate (section 4.2) and ``timeout`` its
timeout strobe (section 4.6), all of this cycle::

    idle    = !enable | (state != BUSY & !pending & !cand & !timeout)
    same    = clamp(pending.bus) == active bus copy, every field and bit
    off     = !clamp(pending.bus).enable        the pending copy disables
    adopt   = pend & (idle | same | off)  the flag clears at the end of the cycle
    change  = adopt & !same             the active copy loads clamp(pending.bus)
    fchange = change & (clamp(pending.bus).filter_len != active filter_len)

So the idle points are: the bus free after a STOP or from reset (FREE), bits
without a START being ignored (STRAY), the bus-timeout state (TIMEOUT), and
any state while disabled. The new settings are used from the cycle after
``change`` (the bus timeout's compare value one cycle later, section 4.1);
an idle decoder runs on them from cycle *a+2*. An adoption that changes
nothing (``same``) happens in any state and touches only the flag, so an
apply that changes only the global part never disturbs a transaction. A
changing adoption clears the trigger history (section 8.2); the decoder's
byte state is already clear at an idle point.

**A disable is adopted at once.** A pending copy whose clamped bus part has
``enable`` 0 is adopted in any state (``off``), inside a transaction too:
from the next cycle the decoder is held in its reset state (the cut
transaction gives no PARTIAL and no further record), the detector is not
live (a pending candidate is cancelled, section 4.1) and the change clears
the trigger history. Records of earlier event cycles still in the packer
are pushed as usual. So software can always recover a stuck bus without a
reset: apply a copy with ``enable`` 0, then the wanted one.

A stuck bus does not block an apply: a line held low with SCL not moving
for ``bus_timeout`` clocks brings the decoder to TIMEOUT, an idle point.
With ``bus_timeout`` 0 (off) a bus that stops inside a transaction holds a
changing apply that keeps the decoder enabled until its STOP; that is the
price of unlimited clock stretching. A disable is never held (above).

**A filter change blinds the decoder.** A new ``filter_len`` changes the
filter's window at once, which moves the conditioned lines' view of the past
by the difference of the two lengths. So that no edge is seen twice or out
of order, ``fchange`` starts a **blind** period of ``BlindCycles`` = 8 cycles
(the cycles after it): the condition detector sees no edge, no bit and no
stall in them and takes the lines as they are at its end (section 4.1). A
condition or bit on the bus within those 160 ns is missed (the transaction
that follows is then seen as bits without a START, section 5); nothing else
is changed.

The global part is taken from the pending copy when an arm takes effect
(``doc/spec.rst`` 7.2) and held until the next one.

3. Line conditioning
====================

3.1 Synchronizer (``ot_sync_2ff``)
----------------------------------

One ``ot_sync_2ff`` of WIDTH 2 (bit 0 ``scl_i``, bit 1 ``sda_i``), reset to
1 (the released bus). A pin change first sampled at the end of cycle s shows
on the synchronized line in cycle s + 2 (``TsSyncLatency`` = 2). Nothing
else reads the raw lines.

3.2 Spike filter (``oi_spike_filter``), one per line
----------------------------------------------------

A majority vote over the last 2L + 1 synchronized samples. The filter keeps
``hist``, the previous 14 synchronized samples (``hist[0]`` the newest, all
reset 1), shifted every cycle whatever L is. With ``sync`` the synchronized
line in this cycle::

    window = {sync, hist[0], ..., hist[2L-1]}             2L + 1 samples
    out   <= (number of ones in window) >= L + 1          out reset 1
    hist  <= {hist[12:0], sync}
    line_o = out                                          from a flop

The vote is registered so that its adder tree does not sit in front of the
condition detector (``FilterRegLatency`` = 1). So L = 0 is a one-cycle delay
(``line_o`` is ``sync`` of the cycle before). For every L:

* a clean edge (the line steady on both sides) shows on ``line_o`` exactly
  L + 1 cycles after it shows on ``sync``, for both polarities: a passing pulse
  keeps its width, and SCL and SDA keep their relative timing;
* a pulse seen on at most L samples never reaches ``line_o`` (the other
  L + 1 samples of any window hold the steady level);
* one such pulse within the 2L + 1 samples around an edge of the same line
  moves that edge by at most its own number of samples, earlier (a pulse of
  the new level just before the edge) or later (a bounce of the old level
  just after it). This bound, not the filter length, sets the spike margins
  of section 4.3: a counter filter that restarts on every bounce would move
  the edge by up to L - 1 further cycles.
* Two pulses on one line within 2L + 1 samples of each other may add up and
  pass; the I2C-bus specification's spikes are single pulses.

Because ``hist`` always holds the raw samples, a change of L never creates a
level that was not on the line; it only shifts the view (section 2.2).

3.3 The default length from tSP
-------------------------------

The I2C-bus specification and user manual (UM10204), section 6.1, table 10,
requires Fast-mode and Fast-mode Plus inputs to suppress spikes of 0 to
50 ns (tSP). Let m = 2 ns be the allowance for the synchronizer's sampling
window and clock jitter (a pin change within m of a clock edge may be taken
by that edge or by the next). A pulse of width w may be read on at most
ceil((w + 2m) / T) samples: a 50 ns spike on at most ceil(54 / 20) = 3. L = 3
removes it, so **the default is L = 3**: it removes every pulse up to
L T - 2m = 56 ns and passes every pulse of at least (L + 1) T + 2m = 84 ns.
L = 2 would pass a 50 ns spike that straddles three clock edges.

With the filter at L the shortest SCL phase that is always seen is
(L + 1) T + 2m: 84 ns at the default, 164 ns at L = 7, both well below the
shortest tHIGH of Fast-mode Plus (260 ns).

4. Conditions, bits and the bus timeout (``oi_cond_det``)
=========================================================

4.1 Per-cycle rules
-------------------

The detector works on the conditioned lines. Its flops, all reset as given:
``scl_q``, ``sda_q`` (1), ``hrun`` (2 bits, 0), ``smp`` (1), ``rseen`` (0),
``cphase`` (0), ``qcnt`` (3 bits, 0), ``qdir`` (0), ``qts`` (40 bits, 0),
``qstale`` (0), ``rts`` (40 bits, 0), ``rstale`` (0), ``tcnt`` (24 bits, 0),
``ton`` (0), ``tlim`` (24 bits, 2^24 - 1), ``blind`` (4 bits,
``BlindCycles``), ``since_arm`` (4 bits, 15). With ``ts`` the
controller's time base, ``arm_start`` its arm strobe, and ``in_to`` the
decoder's ``state == TIMEOUT``::

    C        = TsSyncLatency + FilterRegLatency + L = 3 + filter_len
    ts_corr  = (ts - C) mod 2^40                        timestamp of this cycle
    window   = arm_start | (since_arm < C)              section 4.5
    live     = enable & (blind == 0)
    rise     = live & scl & !scl_q
    fall     = live & !scl & scl_q
    sda_edge = live & (sda != sda_q)
    stall    = !(scl & sda) & (scl == scl_q)            a line low, SCL still
    timeout  = live & ton & !in_to & stall & tcnt >= tlim
    pending  = qcnt != 0
    cancel   = pending & (!live | !scl | sda_edge | timeout)
    cond     = pending & !cancel & qcnt == Q            a condition is recognized
    cand     = sda_edge & scl & hrun == P & !pending & !in_to & !timeout
    bit      = fall & rseen & !cphase                   a bit is committed
    bus_free = scl & sda

    scl_q     <= scl;   sda_q <= sda
    hrun      <= (scl & blind == 0) ? min(hrun + 1, P) : 0
    smp       <= (scl & hrun < P) ? sda : smp
    rseen     <= scl & live & (rseen | rise)
    cphase    <= scl & (cphase | cond | timeout)
    qcnt      <= cand ? 1 : (pending & !cancel & !cond) ? qcnt + 1 : 0
    qdir      <= cand ? sda : qdir                      1: SDA rose (STOP)
    qts       <= cand ? ts_corr : qts
    qstale    <= cand ? window : (qstale | arm_start)
    rts       <= rise ? ts_corr : rts
    rstale    <= rise ? window : (rstale | arm_start)
    tcnt      <= (live & stall) ? min(tcnt + 1, 2^24 - 1) : 0
    ton       <= bus_timeout != 0
    tlim      <= (bus_timeout - 1) mod 2^24
    blind     <= fchange ? BlindCycles : (blind != 0 ? blind - 1 : 0)
    since_arm <= arm_start ? 0 : min(since_arm + 1, 15)

Outputs in the same cycle: ``cond`` with ``cond_stop = qdir``, ``cond_ts =
qts`` and ``cond_stale = qstale | arm_start``; ``bit`` with ``bit_val =
smp``, ``bit_ts = rts`` and ``bit_stale = rstale | arm_start``; ``timeout``
with ``tmo_ts = ts_corr``, ``tmo_stale = window``, ``tmo_scl_low = !scl`` and
``tmo_sda_low = !sda``; ``bus_free``; ``pend = pending | cand`` for the idle
point.

In words:

* ``hrun`` counts the cycles SCL has been high before this one, up to P; if
  r is the first cycle of an SCL high phase, ``hrun`` is 0 in cycle r and P
  from cycle r + P on.
* **Bit value.** ``smp`` takes SDA in each of the first P cycles of a high
  phase (r .. r + P - 1), so a bit's value is SDA in cycle r + P - 1 (or in
  the last cycle of a shorter phase). An SDA change in those cycles is a
  late data change: it only moves the bit's value.
* **Candidate.** An SDA change in a cycle n with SCL high since at least
  P cycles (n >= r + P) is a candidate condition: START if SDA fell, STOP if
  it rose. A cancelled candidate leaves nothing behind.
* **Qualification.** The candidate is a condition exactly when SCL stays
  high and SDA stays put in the Q cycles n + 1 .. n + Q; ``cond`` is then
  high in cycle n + Q, the condition's **event cycle**. If SCL falls in
  that window the SDA change was a data change at the falling edge (hold
  time 0): no condition, and the bit committed at that fall keeps its
  sampled value. If SDA moves again the pair was a pulse shorter than Q on
  SDA: neither edge is a condition (the second edge is not a candidate
  either).
* **Bit commit.** A high phase whose rising edge was seen (``rseen``) and in
  which no condition was recognized (``cphase``) is a bit, committed in the
  cycle of its falling edge, the bit's event cycle. A high phase that holds
  a condition (the SCL pulse before a repeated START or a STOP), or in
  which a timeout came, is not a bit.
* The blind period clears ``hrun`` and ``rseen`` and holds ``tcnt`` at 0, so
  after it a condition needs P fresh cycles of SCL high and a bit a fresh
  rising edge; a disabled detector clears ``rseen`` too.
* **Blind after reset.** ``blind`` resets to ``BlindCycles``, so the detector
  is blind in the first 8 cycles after reset. The synchronizer and the
  filters reset to the released bus and show a line that is low at reset
  only 3 + L cycles later (6 at the reset L = 3); without the blind period
  that flush would be an SDA edge, and with SCL high a START that never
  happened. After it the detector takes the lines as they are. A filter
  length adopted right after reset restarts the blind period (section 2.2);
  its flush ends at most 10 cycles after reset, and a candidate needs P
  cycles of SCL high after a blind period, so no flushed edge is taken for
  a condition.
* ``hrun`` counts while the detector is disabled (it is cleared only by SCL
  low and the blind period), on purpose: the detector's view of the lines
  is their real level outside a blind period, so an SDA edge seen in the
  first live cycles after an enable, with SCL high for P cycles before it,
  is a real candidate.
* **Timeout compare.** ``ton`` and ``tlim`` are ``bus_timeout != 0`` and
  ``bus_timeout - 1`` of the previous cycle, registered so that the 24-bit
  decrement and zero test are not in front of the event logic. A new
  ``bus_timeout`` therefore reaches the timeout rule one cycle after the
  other bus settings: a changing adoption in cycle c uses the new settings
  from c + 1 and the new timeout from c + 2.

4.2 The condition rule and why it is safe
-----------------------------------------

SDA may change at the very instant SCL falls (the data hold time tHD;DAT
may be 0), and the two synchronizers may resolve such near-simultaneous
edges in either order, so the conditioned SDA may change one or two cycles
before the conditioned SCL falls. Judged at the SDA edge alone, that data
change would be a START or a STOP. The rule therefore recognizes a
condition only from what the bus does after the SDA edge: **an SDA edge is
a condition when SCL has been high for at least P = 3 cycles before it and
stays high, with SDA steady, for the Q = 6 cycles after it.** A data change
at a falling edge is followed by the SCL fall within at most two cycles; a
real START, repeated START or STOP is followed by at least tHD;STA (or tBUF
before the next START) of SCL high, never less than 12 cycles. The setup
window P does the same at the other end of the high phase: a data change
that arrives late (just after SCL rose, possible only when a spike moves an
edge) is absorbed into the bit's value rather than taken for a condition,
while a real condition comes at least tSU;STA or tSU;STO after SCL rose.

The cost is latency: a condition's event cycle is Q cycles after its SDA
edge is seen, so triggers on conditions come Q cycles later than triggers
on bytes (section 8.3). The condition's timestamp is that of its SDA edge.

4.3 Margins per speed mode
--------------------------

Let an interval of D ns between two pin transitions be seen as a difference
of e cycles between the cycles in which the two changes first show on the
conditioned lines. With the sampling uncertainty m (section 3.3) and both
lines through identical filters::

    ceil((D - 2m) / T) - 1  <=  e  <=  ceil((D + 2m) / T)

Let r be the first cycle of an SCL high phase, f the first cycle of the
following low phase, n the cycle of an SDA edge. The rule needs (section
4.1): a real condition n - r >= P = 3 and f - n >= Q + 1 = 7 (and the next
SDA edge at least Q + 1 cycles later); a data change near the falling edge
f - n <= Q = 6; a data change before the rising edge n <= r + P - 1 = r + 2;
a bit sampled right, the last data change before r + 2 and the next after it.

Seen intervals at the I2C-bus specification's minimum times (UM10204,
section 6.1, table 10), D from the table, e the smallest seen value:

============ ===================== ===================== =====================
interval     Standard-mode         Fast-mode             Fast-mode Plus
============ ===================== ===================== =====================
tHD;STA      4.0 us: e >= 199      0.6 us: e >= 29       0.26 us: e >= 12
tSU;STA      4.7 us: e >= 234      0.6 us: e >= 29       0.26 us: e >= 12
tSU;STO      4.0 us: e >= 199      0.6 us: e >= 29       0.26 us: e >= 12
tBUF         4.7 us: e >= 234      1.3 us: e >= 64       0.5 us: e >= 24
tHIGH        4.0 us: e >= 199      0.6 us: e >= 29       0.26 us: e >= 12
tLOW         4.7 us: e >= 234      1.3 us: e >= 64       0.5 us: e >= 24
tSU;DAT      250 ns: e >= 12       100 ns: e >= 4        50 ns: e >= 2
============ ===================== ===================== =====================

A data change at the SCL falling edge, from one clock before it (20 ns, a
violation the targets include) to any time after: the conditioned SDA edge
comes at most ceil(24 / 20) = 2 cycles before the conditioned SCL fall.

Spare cycles of each rule (how far the bus may be worse than the minimum
before the rule fails), without spikes, and with one spike of up to 50 ns
(3 samples, moving one edge by up to 3 cycles, section 3.2) in the window of
one of the two edges involved:

==================================== ========== ========== ========== ===========
rule                                 Standard   Fast       Fast+      Fast+, one
                                                                      spike
==================================== ========== ========== ========== ===========
START/Sr setup: tSU;STA seen - P     231        26         9          6
STOP setup: tSU;STO seen - P         196        26         9          6
START/Sr hold: tHD;STA seen - (Q+1)  192        22         5          2
STOP hold: tBUF seen - (Q+1)         227        57         17         14
data change at the fall: Q - 2       4          4          4          1
data change before the rise:         14         6          4          1
(r + 2) - (r - tSU;DAT seen)
bit sample to next change:           194        24         7          4
tHIGH seen - 2 - P
==================================== ========== ========== ========== ===========

Every figure is positive: at each mode's minimum times, with data changing
anywhere from one clock before the falling edge on, no data change is taken
for a condition, no real condition is missed and every bit is sampled after
its data settled and before it changes, also with a 50 ns spike next to any
one edge. The figures in ns are 20 times these. Not covered: spikes on
*both* lines within the same window (a spike delaying the SCL fall and one
advancing the SDA change together move the pair by up to 6 cycles, beyond
Q), two spikes on one line within 2L + 1 samples (section 3.2), and the
block's view of slow edges: rise and fall times are the line receiver's
business, the intervals above are those at the pins.

4.4 Timestamps
--------------

Every event carries ``ts_corr`` of the cycle that names it (the SDA edge of a
condition, the rising edge of a bit, the timeout cycle): the controller's
time base minus C = 3 + L. For a clean edge that cycle is C cycles after the
pin change was first sampled, so the timestamp **equals ``ts`` in the cycle
at whose end the pin was first sampled at its new level**, to one clock: the
full 40 bits, the resolution and width of odeon-trig's. The correction uses
the L of the cycle in which the edge is seen; since L changes only with a
blind period (section 2.2), every edge seen afterwards went through the new
filter only.

4.5 Events across an arm
------------------------

A capture keeps only events named by a cycle after its arm, so no stored
timestamp is negative (wrapped) and memory stays in timestamp order. As in
odeon-spi (its section 4.4), ``since_arm`` counts the cycles since the last
arm: in a cycle that names an event (an SDA candidate, an SCL rise, a
timeout) ``window`` is 1 exactly when the arm is in this cycle or
``ts - C`` would be before the arm. An event is **stale** when ``window``
was 1 in its naming cycle or an arm took effect in any later cycle up to
and including its event cycle: ``qstale`` and ``rstale`` carry this for a
candidate and a high phase, the decoder for a byte (section 5.2). A stale
event gives no record and no hit; it moves the decoder's and the matcher's
state like any other (it is a real bus event).

4.6 Bus timeout
---------------

``tcnt`` counts consecutive **stall** cycles: some line low and no SCL edge.
A normal SCL low phase, clock stretching of any length, SDA held low by a
byte of zeros (SCL keeps toggling) or SDA low with SCL high after a START
are stalls or stall-free as they come; any SCL edge or the released bus
(both lines high) restarts the count. In a stall cycle outside TIMEOUT that
is at least the ``bus_timeout``-th consecutive one (``bus_timeout``
non-zero), ``timeout`` is high: SCL or SDA has been held low for at least
``bus_timeout`` clocks. The compare is ``>=``, not ``==``, so a timeout set
or lowered while a line is already stuck longer than the new value fires at
once (in the second cycle after the adoption, section 4.1) instead of never;
it fires once, since the decoder is in TIMEOUT from the next cycle
(``in_to``) until both lines are high, which restarts the count. It cancels
a pending candidate. The decoder records
it once and ignores the bus until both lines are high (section 5.1). Clock
stretching of any length is decoded with ``bus_timeout`` 0 (off) or longer
than the stretch.

5. Byte decoder (``oi_byte_dec``)
=================================

5.1 States
----------

============ ==================================================================
state        meaning
============ ==================================================================
FREE         bus free: after reset, a STOP, disable, or the end of TIMEOUT
BUSY         in a transaction, after a START or repeated START
STRAY        bits came with no START: ignored until a START or STOP
TIMEOUT      after a bus timeout: nothing until both lines are high
============ ==================================================================

Flops (reset): ``state`` (FREE), ``bit_cnt`` (4 bits, 0, written k below:
bits of the current byte committed, the ACK bit being the ninth), ``sh`` (8
bits, 0), ``hs`` (0: an Hs-mode master code was seen, section 5.2), ``bidx``
(FIRST: the next byte is the address byte; SECOND: the second byte of a
10-bit address; DATA), ``nobits`` (0), ``x_rw``, ``x_ten`` (0: the
transfer's direction and addressing), ``x_a98`` (2 bits, 0), ``last10``
(10 bits, 0), ``last10_v`` (0), ``bts`` (40 bits, 0), ``bstale`` (0).

While ``enable`` is 0 every flop is held at its reset value and no event
comes. Otherwise, per cycle, the first matching row acts (``cond``,
``bit`` and ``timeout`` never come in one cycle: ``cond`` needs SCL high,
``bit`` an SCL fall, ``timeout`` no SCL edge and no ``cond``):

===================== =============================================== =================
cycle with            events (slot a, slot b)                         next state
===================== =============================================== =================
``timeout``           a: PARTIAL if BUSY and k != 0; b: TIMEOUT        TIMEOUT
state TIMEOUT         none                                            FREE if
                                                                      ``bus_free``
``hs``, ``cond``,     b: STOP                                         FREE
STOP
``hs``                none (Hs-mode traffic is not decoded)           BUSY
``cond``, START       a: PARTIAL if BUSY and k != 0; b: RSTART if     BUSY
                      BUSY, else START
``cond``, STOP        a: PARTIAL if BUSY and k != 0; b: STOP, ``err`` FREE
                      = BUSY & ``nobits``
``bit``, FREE         b: NO_START                                     STRAY
``bit``, STRAY        none                                            STRAY
``bit``, BUSY, k < 8  none: ``sh <= {sh[6:0], bit_val}``, k + 1       BUSY
``bit``, BUSY, k == 8 b: the byte (section 5.2), k <= 0               BUSY
===================== =============================================== =================

At a START or repeated START: ``k <= 0``, ``bidx <= FIRST``, ``nobits <=
1``, ``x_rw``, ``x_ten``, ``x_a98 <= 0``. At every bit in BUSY: ``nobits <=
0``; at the first bit of a byte (k == 0): ``bts <= bit_ts``, ``bstale <=
bit_stale``; in every other cycle ``bstale <= bstale | arm_start``. At a
STOP, a timeout and while disabled: ``k <= 0``, ``last10_v <= 0``, ``hs <=
0``. In ``hs`` a START or repeated START and a bit give no event and move
no flop but ``bstale``, so no PARTIAL comes either; the STOP's ``err`` is 0.
A
condition recognized in STRAY or FREE is START or STOP (no repeated START
outside a transaction).

The decoder's ``idle_o`` is the idle point of section 2.2; ``in_to_o`` is
``state == TIMEOUT``.

5.2 Bytes and addresses
-----------------------

Bits are MSB first: after eight bits ``sh`` holds the byte; the ninth bit is
the ACK bit, ``nack = bit_val`` (1: not acknowledged). The byte's event
cycle is the falling edge of its ACK bit, its timestamp ``bts`` (the rising
edge of its first bit), its stale flag ``bstale | arm_start``. Its kind and
fields, with B = ``sh``:

========== ======================================= ===============================
bidx       byte                                    kind; fields; then
========== ======================================= ===============================
FIRST      B == 0000 0000                          GCALL; rw 0, ten 0;
                                                   ``last10_v <= 0``; DATA
FIRST      B == 0000 0001                          START_BYTE; rw 1, ten 0;
                                                   ``last10_v <= 0``; DATA
FIRST      B[7:3] == 11110, B[0] == 0              ADDR10_HI; rw 0, ten 1,
                                                   a98 = B[2:1]; SECOND
FIRST      B[7:3] == 11110, B[0] == 1,             ADDR10_RD; rw 1, ten 1,
           ``last10_v`` and ``last10[9:8]`` ==     a98 = B[2:1], byte =
           B[2:1]                                  ``last10[7:0]``; DATA
FIRST      B[7:3] == 11110, B[0] == 1, otherwise   ADDR10_HI; rw 1, ten 1,
                                                   a98 = B[2:1]; DATA
FIRST      B[7:3] == 00001                         HS_CODE; rw 0, ten 0;
                                                   ``last10_v <= 0``, ``hs <=
                                                   1``; DATA
FIRST      any other                               ADDR7; rw = B[0], ten 0;
                                                   ``last10_v <= 0``; DATA
SECOND     any, ACK                                ADDR10_LO; rw 0, ten 1,
                                                   a98 = ``x_a98``; ``last10 <=
                                                   {x_a98, B}``, ``last10_v <=
                                                   1``; DATA
SECOND     any, NACK                               ADDR10_LO; rw 0, ten 1,
                                                   a98 = ``x_a98``; ``last10_v
                                                   <= 0``; DATA
DATA       any                                     DATA; rw = ``x_rw``, ten =
                                                   ``x_ten``, a98 0
========== ======================================= ===============================

An address record sets ``x_rw``, ``x_ten`` and ``x_a98`` to its own rw, ten
and a98 (ADDR10_LO keeps rw 0). Every byte record carries ``nack``; the
``byte`` field is B except for ADDR10_RD.

So a 10-bit write is S, ADDR10_HI (11110 a9 a8 0), ADDR10_LO (a7..a0), data;
a 10-bit read is that, then Sr and the prefix alone with R/W 1: ADDR10_RD,
which **names the last 10-bit address**: its record holds a9..a0 (``a98``
and ``byte``) of the last acknowledged ADDR10_LO of this bus-busy period,
whose high bits the prefix repeats (the I2C-bus specification keeps that
slave addressed until a STOP: a slave that a 10-bit write addressed answers
a later read prefix with its high bits after a repeated START; a NACKed
second byte addressed no slave, so it names nothing and ends the context).
A read prefix with no such address is ADDR10_HI with rw 1. A 7-bit address,
a general call, a START byte or an Hs-mode master code ends the 10-bit
context, as does a STOP or a timeout; a read prefix with other high bits
does not end it (ADDR10_HI, rw 1). The general call (first byte 0x00),
the START byte (0x01, which no device acknowledges) and the Hs-mode master
codes (0000 1XXX, section 5.3.2 of UM10204: never acknowledged by design,
XXX naming the master) are named as kinds of their own; every other
reserved address is an ADDR7 record.

**Hs-mode is not decoded.** After a master code the master switches to
Hs-mode (up to 3.4 MHz) at the repeated START that follows, and stays in it
until a STOP. Its SCL phases (down to 60 ns) are below what the filter and
the condition windows pass (sections 3.3 and 4.3), so the decoder does not
try: after an HS_CODE record (``hs``) it gives no event until the STOP,
which gives a STOP record (``err`` 0) and ends ``hs``; a timeout still gives
its TIMEOUT record. Hs-mode traffic thus shows as HS_CODE, then STOP.

**Partial byte.** A START, STOP or timeout in BUSY with k != 0 cuts the
current byte: event a is PARTIAL with ``count = k - 1`` (k = 1..8 bits
received, the eighth being the R/W or last data bit; a condition during the
ACK clock's high phase leaves k = 8), ``byte = sh << (8 - k)`` (the bits
received where a full byte has them, the others 0), its timestamp ``bts``
and stale flag ``bstale | arm_start``. It precedes the event that cut it.

**Bits with no START.** A bit committed in FREE (after reset, a STOP, an
enable or the end of a timeout, with no START seen) gives one NO_START
event, timestamped with that bit's rising edge; the decoder then ignores
every bit in STRAY until a START (a START record, and decoding) or a STOP
(a STOP record). So attaching the analyzer to a busy bus gives one NO_START
record and the next transaction whole.

5.3 Events
----------

The decoder hands two event slots per cycle to the matcher and the packer,
``ev_a`` (only ever PARTIAL) and ``ev_b``, each an ``oi_event_t``: ``valid``,
``kind``, ``byte``, ``info`` (3 bits, section 6), ``a98``, ``err``, ``ts``,
``stale``, all combinational from flops and the detector's outputs in the
event cycle. ``err`` is 1 on PARTIAL, NO_START, TIMEOUT and a STOP right
after a START. Fields not named for a kind are 0.

6. Records
==========

6.1 Layout
----------

64 bits, one AXI beat, little-endian in memory. Bits 55, 56, 60:58 and 63 are
the common fields at the shared positions (``doc/spec.rst`` 6.1 and 7.5).
Every I2C record is an item of one record: ``item_cont`` is 0,
``push_len`` 1, ITEM_MAX 1.

======= ============ ===========================================================
bits    field        meaning
======= ============ ===========================================================
39:0    timestamp    the event's ``ts`` (section 4.4): clock count since arm of
                     the pin change that names the event, modulo 2^40
47:40   byte         the byte, MSB at bit 47 (table below)
51:48   kind         event kind, ``oi_kind_e`` (table below)
54:52   info         byte kinds: bit 52 ``nack``, 53 ``rw``, 54 ``ten``;
                     PARTIAL: ``count`` (bits received minus 1); TIMEOUT:
                     bit 52 SCL low, 53 SDA low at the timeout; else 0
55      trigger      the event's own hit was part of a firing event
56      lost         one or more records were dropped just before this one
57      err          bad input (section 10)
60:58   lost_count   records dropped before this one, saturating at 7
62:61   a98          address bits 9:8 of a 10-bit address record, else 0
63      item_cont    0
======= ============ ===========================================================

6.2 Kinds
---------

==== =========== ============================= =================================
code kind        timestamp                     byte, info, a98, err
==== =========== ============================= =================================
0    START       SDA falling edge              0
1    RSTART      SDA falling edge              0
2    STOP        SDA rising edge               0; err 1 right after a START or
                                               repeated START (no bit between)
3    ADDR7       first SCL rise of the byte    byte; nack, rw = byte[0], ten 0
4    GCALL       first SCL rise of the byte    0x00; nack, rw 0
5    START_BYTE  first SCL rise of the byte    0x01; nack, rw 1
6    ADDR10_HI   first SCL rise of the byte    11110 a9 a8 rw; nack, rw, ten 1,
                                               a98
7    ADDR10_LO   first SCL rise of the byte    a7..a0; nack, rw 0, ten 1, a98
8    ADDR10_RD   first SCL rise of the byte    a7..a0 of the named address;
                                               nack, rw 1, ten 1, a98
9    DATA        first SCL rise of the byte    byte; nack, the transfer's rw
                                               and ten
10   PARTIAL     first SCL rise of the byte    bits received; count; err 1
11   NO_START    SCL rise of the stray bit     0; err 1
12   TIMEOUT     the timeout cycle             0; SCL low, SDA low; err 1
13   HS_CODE     first SCL rise of the byte    0000 1XXX; nack, rw 0, ten 0
==== =========== ============================= =================================

Codes 14 and 15 never occur. Records of one capture are in strictly
increasing timestamp order (section 7.2), so a reader unwraps the 40-bit
count as for odeon-trig (``doc/spec.rst`` 6.2).

7. Packer (``oi_rec_pack``)
===========================

7.1 Rules
---------

For each slot x (a, b) in a cycle: the record ``rec_x`` is built from the
event with ``trigger = trig_x`` (section 8.1) and lost fields 0, and::

    group_en(kind) = rec_cond_en (START, RSTART, STOP) | rec_addr_en (3..8, 13)
                   | rec_data_en (DATA) | rec_err_en (PARTIAL, NO_START, TIMEOUT)
    keep_x         = ev_x.valid & !ev_x.stale & (group_en(kind) | trig_x)

The packer is a FIFO of two entries, each a record and its ``capt`` bit
(``capture`` of the controller in the event cycle), all reset empty. Per
cycle: if it holds an entry, the oldest is pushed (``push_o``, ``push_rec_o``,
``push_capt_o = capt`` of that entry) and leaves; at the end of the cycle the
kept records of this cycle enter, a before b. ``inflight_o`` is the OR of
``capt`` over the entries held in this cycle. So a record is pushed in the
cycle after its event cycle, or one cycle later behind a record of the same
or the previous event cycle.

7.2 Order, and why nothing is lost
----------------------------------

Several events can complete close together: a PARTIAL and the condition
that cut it in one cycle, a timeout right after a byte. Per cycle the
decoder gives at most two events, and two only in a cycle of ``cond`` or
``timeout`` with a byte cut. The spacing of event cycles, from section 4.1:

* bits need an SCL fall, so bit events are at least two cycles apart;
* after a ``cond`` cycle c (SCL high) the next bit event needs the end of
  that high phase, a rise and a fall: cycle c + 3 at the earliest; the next
  ``cond`` needs a new candidate after c: c + 1 + Q at the earliest;
* after a bit event the next ``cond`` needs a rise and P + Q further cycles;
* a ``timeout`` needs a stall cycle with no SCL edge after the last bit
  event, and then TIMEOUT holds every event back until both lines are high;
  a ``cond`` just before a timeout leaves k = 0, so that timeout is one
  event.

So a cycle that brings two records finds at most one entry, which is pushed
in that cycle, and any cycle that brings one finds at most one: the FIFO
never holds more than two entries and never overflows (asserted), and every
kept record reaches the buffer one or two cycles after its event.

Records leave in event order, a before b within a cycle, and their
timestamps increase strictly in that order: a condition's timestamp (its SDA
edge n) follows every earlier event's (a byte or PARTIAL named by a rise
before n, a bit whose fall committed before n); a byte's first rise follows
the condition that opened it (qualified while SCL was still high) and the
previous byte's ACK fall; a timeout's cycle follows every event before it;
PARTIAL, named by its first rise, precedes the condition or timeout that cut
it. Across a filter change in cycle c the blind period keeps this: every event
after it is named by a cycle at least c + BlindCycles + 1 = c + 9 (edges,
rises and stalls are not seen before), so its timestamp is at least
c + 9 - 10 = c - 1; every event before it is named by a cycle before c, so
its timestamp is at most c - 1 - 3 = c - 4 (section 2.2). Across an arm, stale events are dropped (section 4.5). **Timestamp
order in memory is event order, for every input and setting**; the packer
asserts it for the records of each capture.

8. Trigger (``oi_trig_match``)
==============================

8.1 Conditions
--------------

With ``e`` = ``ev_b`` of this cycle, ``B`` its byte, ``A10 = {e.a98, B}``
and the active settings::

    rw_ok(rw) = addr_rw == ANY | (addr_rw == WRITE & !rw) | (addr_rw == READ & rw)
    m7   = e.kind in {ADDR7, GCALL, START_BYTE, HS_CODE}
           & ((B[7:1] ^ addr7_val) & addr7_mask) == 0 & rw_ok(e.rw)
    m10  = e.kind in {ADDR10_LO, ADDR10_RD}
           & ((A10 ^ addr10_val) & addr10_mask) == 0 & rw_ok(e.rw)
    is_addr = e.kind in 3..8, 13
    pm[i]   = ((B ^ pat_byte[i]) & pat_mask[i]) == 0
    pat_hit = e.kind == DATA & xmatch & Lp != 0
              & (Lp == 1 ? pm[0] : prog[Lp-2] & pm[Lp-1])
    hit_b = e.valid & !e.stale & ( e.kind == START & trig_start_en
          | e.kind == RSTART & trig_rstart_en | e.kind == STOP & trig_stop_en
          | m7 & trig_addr7_en | m10 & trig_addr10_en
          | is_addr & e.kind not in {START_BYTE, HS_CODE} & e.nack
            & trig_addr_nack_en
          | e.kind == DATA & !e.rw & e.nack & trig_data_nack_en
          | pat_hit
          | (e.kind == NO_START | e.kind == STOP & e.err) & trig_bus_err_en
          | e.kind == TIMEOUT & trig_timeout_en )
    hit_a = ev_a.valid & !ev_a.stale & trig_bus_err_en           (PARTIAL)
    hit   = hit_a | hit_b
    trig_a = hit_a & fire;   trig_b = hit_b & fire

``hit`` goes to the controller's ``hit_i`` (N_HIT = 1), which gates it with
``capture``, counts events and fires exactly as ``doc/spec.rst`` 5.3 states
(several hits in one cycle are one event); ``fire`` is its ``fire_o``. A
record's ``trigger`` bit is its own slot's ``trig``. The START byte and the
Hs-mode master code are left out of the address-NACK trigger because they
are never acknowledged by design (for the master code UM10204 section
5.3.2). The
data-NACK trigger is limited to write transfers (the transfer's ``rw`` 0):
there a NACK is a slave refusing data, while in a read the master-receiver
NACKs the last byte to end the transfer (UM10204 section 3.1.6), so a
data-NACK trigger on reads would fire on every normal read.

8.2 Data pattern history
------------------------

The matcher keeps ``xmatch`` (the current transfer's address matched) and
``prog[0..2]`` (``prog[j]``: the last j + 1 data bytes of this transfer
matched pattern bytes 0..j), all reset 0. Lp is the clamped ``pat_len``.
Per cycle, from ``ev_b`` (stale or not: the history follows the bus)::

    clear = change | e.valid & e.kind in {START, RSTART, STOP, TIMEOUT}
    xmatch <= clear ? 0 : (e.valid & is_addr) ? (m7 | m10) : xmatch
    prog   <= (clear | e.valid & is_addr) ? 0
            : (e.valid & e.kind == DATA & xmatch) ? {prog[1] & pm[2], prog[0] & pm[1], pm[0]}
            : prog

So a pattern is matched on the data bytes of one transfer to a matching
address (``m7`` for a 7-bit address, general call, START byte or master
code, ``m10`` for
a complete 10-bit address; an ADDR10_HI alone matches nothing), its history
restarts at every START and repeated START, occurrences may overlap (with
pattern A A and data A A A the second and third bytes hit), NACKed data
bytes count, and a partial byte never moves it. With masks 0 every address
matches, so a pattern on any transfer is ``addr7_mask = addr10_mask = 0``
with ``addr_rw`` ANY.

8.3 Latency
-----------

``hit`` is combinational in the event cycle, from flops and the conditioned
lines; the controller registers ``trig_o``. So ``trig_o`` rises **exactly
one clock after the event cycle**:

============================================ ====================== ===================
event (as seen on the conditioned lines)     event cycle            trig_o after the
                                                                    event at the filter
                                                                    output
============================================ ====================== ===================
address match, NACK after address or data,   SCL fall of the ACK    1 clock
data pattern                                 bit
NO_START                                     SCL fall of the bit    1 clock
bus timeout, PARTIAL cut by a timeout        the timeout cycle      1 clock
START, RSTART, STOP, STOP after START,       SDA edge + Q           Q + 1 = 7 clocks
PARTIAL cut by a condition
============================================ ====================== ===================

::

    clk         _|~|_|~|_|~|_|~|_|~|_
    scl (cond.) ~~~|_______________       falling edge of the ACK bit
    bit, hit    ___|~~~|___________       (combinational, same cycle)
    trig_o      _______|~~~~~~~~~~~       (LEVEL) or one cycle (PULSE)

For conditions the requirement's 3 clocks are missed on purpose: a START or
STOP is known only once SCL has stayed high for Q cycles after the SDA edge
(section 4.2), so its trigger comes Q + 1 = 7 clocks after that edge at the
filter output, the same for every condition trigger and for the bus errors
found at a condition. A shorter Q would take data changes at a spiked
falling edge for conditions (section 4.3).

From the pin, with s the cycle at whose end the pin change was first sampled,
the synchronizer adds 2 and the filter L + 1 cycles (section 3), so
``trig_o`` is high from cycle s + 4 + L (bytes, NO_START, timeout) or
s + 10 + L (conditions):

=========== ============ ============ =========== ============ ============
filter_len  bytes        conditions   filter_len  bytes        conditions
=========== ============ ============ =========== ============ ============
0           4            10           4           8            14
1           5            11           5           9            15
2           6            12           6           10           16
3 (default) 7            13           7           11           17
=========== ============ ============ =========== ============ ============

(clocks from the sampling clock edge to ``trig_o`` high; from the
asynchronous pin change add 0 to 1 clock.)

9. Capture path (shared units)
==============================

``ot_capture_path`` (``doc/spec.rst`` sections 7.4 and 12) with N_HIT = 1,
ITEM_MAX = 1, and these connections:

===================== =========================================================
unit port             driven by, or driving
===================== =========================================================
``hit_i[0]``          ``oi_trig_match.hit_o``
``inflight_i[0]``     ``oi_rec_pack.inflight_o``
``push_i``,           ``oi_rec_pack.push_o``, ``push_rec_o`` (an ``oi_rec_t``
``push_rec_i``        passed as ``ot_pkg::rec_t``: the same 64 bits)
``push_len_i``        1
``push_capt_i``       ``oi_rec_pack.push_capt_o``
``glb_cfg_i``         the pending copy's ``glb``
``ts_o``              ``oi_cond_det.ts_i``
``arm_start_o``       ``oi_cond_det.arm_start_i``, ``oi_byte_dec.arm_start_i``
``capture_o``         ``oi_rec_pack.capture_i``
``fire_o``            ``oi_trig_match.fire_i``
``ts_clear_o``        not used (the detector's own window, section 4.5)
===================== =========================================================

Its AXI ports and status outputs are the top's ports of the same names. So
the arm, trigger modes, the n-th trigger event (``trig_count``), the
post-trigger count, the trigger record and address, the flush after a
disarm, drops with ``lost``, and AXI errors behave as in odeon-trig, with
one record per event. A captured record is in flight (``inflight_o`` or
``push_capt_o``) in every cycle from the one after its event cycle until it
is in the buffer.

10. Bad input
=============

================================ ========================================== =============
input                            behaviour: record, flag                    where
================================ ========================================== =============
START or STOP in the middle of   PARTIAL record (bits received, ``count``,  decoder
a byte                           ``err``), then the condition's record;
                                 bus-error trigger
STOP right after a START or      STOP record with ``err``; bus-error        decoder
repeated START                   trigger (and the STOP trigger)
bits with no START before them   one NO_START record with ``err``, then     decoder
                                 nothing until a START or STOP; bus-error
                                 trigger
SCL or SDA held low, SCL not     one TIMEOUT record with ``err`` and the    detector,
moving, for ``bus_timeout``      low lines (after a PARTIAL if a byte was   decoder
clocks                           cut), then nothing until both lines are
                                 high; timeout trigger
spike of up to 50 ns on either   removed by the filter at L >= 3: no bit    filter,
line                             changed, no condition made or hidden       detector
                                 (section 4.3)
SDA changing with SCL high,      a pulse on SDA during SCL high: ignored    detector
back within Q cycles
data change up to one clock      not a condition (section 4.3)              detector
before the SCL falling edge
two spikes within 2L + 1         may pass as one pulse                      filter
samples on one line, or spikes
on both lines at one edge
bus faster than section 4.3      bits may be wrong or conditions missed;    detector
                                 the decoder never fails otherwise
SCL high phase shorter than P    still a bit, value SDA in its last cycle   detector
``pat_len`` > 4, ``addr_rw`` 3   clamped; ``addr_rw`` 3 is ANY              configuration
``filter_len`` changed           160 ns blind period (section 2.2)          detector
Hs-mode transfer after a master  HS_CODE record, then nothing until the     decoder
code (0000 1XXX)                 STOP record (section 5.2)
reset with a line low            blind for 8 cycles after reset: the        detector
                                 filters' flush is no edge (section 4.1)
memory backpressure, AXI         as ``doc/spec.rst`` section 9              shared units
errors, short ring, too few
events
reset in operation               every unit returns to its reset state      all
================================ ========================================== =============

11. Invariants
==============

Each is a concurrent assertion (``OT_ASSERT``) in the unit named, checked in
every simulation:

* The active bus copy moves only after an idle point or to a disabled copy,
  and then to the clamp of the latest apply; after an idle point (or with a
  disabling copy pending) it always equals that clamp; a filter length
  change always comes with ``fchange``: ``a_moves_only_at_idle``,
  ``a_idle_adopts``, ``a_filter_move_blinds`` (shadow). An enabled
  transaction is decoded under one set of settings: ``a_change_at_idle``
  (decoder).
* A condition is recognized only after SCL has been high for P cycles
  before its SDA edge and Q cycles after it, with SDA steady
  (``a_cond_needs_windows``), and always when that holds for an edge that
  started a qualification (``a_cond_complete``, detector). A bit is
  committed exactly at the SCL fall of a high phase whose rise was seen and
  which held no condition or timeout, against reference flags of the phase
  kept by the assertion logic: ``a_bit_exact``, ``a_no_bit_in_cond_phase``.
* ``cond``, ``bit`` and ``timeout`` never come in the same cycle:
  ``a_one_event_source``.
* A timeout comes exactly in the stall cycles, outside TIMEOUT, that are at
  least the ``bus_timeout``-th of their run (the previous cycle's
  ``bus_timeout``, section 4.1), against a reference stall count:
  ``a_timeout_exact`` (detector).
* TIMEOUT gives one TIMEOUT record and no event until both lines are high:
  ``a_timeout_once`` (decoder).
* A PARTIAL event only with a condition or timeout, with 1..8 bits:
  ``a_partial_with_cut``.
* k (``bit_cnt``) ``<= 8`` and 0 outside BUSY: ``a_bit_count``.
* START, RSTART and NO_START agree with the transaction state rebuilt from
  the decoder's own event stream, and after an HS_CODE only STOP or TIMEOUT
  comes: ``a_cond_kind_by_history``, ``a_hs_silent``; a read prefix names
  exactly the last acknowledged ADDR10_LO of the busy period, from the same
  stream: ``a_addr10_read_ref`` (decoder).
* The pattern trigger hits exactly when the last Lp data bytes of a transfer
  to a matching address match, against a reference history of the data
  bytes: ``a_pattern_ref`` (matcher).
* The packer never holds more than two records and never overflows:
  ``a_fifo_no_overflow``; it pushes exactly the kept records, built from
  their events, in event order, each one or two cycles after its event
  cycle, stale events never, against a reference queue: ``a_push_ref``.
* **Timestamp order in memory is event order**: every record of a capture
  has a timestamp strictly after the previous one's (modulo 2^40, steps
  below 2^39), checked while the previous record is less than 2^38 cycles
  old, so that legal quiet gaps of any length never fire it: ``a_ts_order``
  (packer).
* No stale event gives a hit: ``a_stale_silent`` (matcher).
* A firing hit gives a pushed trigger record one or two cycles later, a
  pushed trigger record always had one, and ``trig_o`` rises only one clock
  after a hit: ``a_trigger_rec_follows_fire``, ``a_trigger_rec_has_fire``,
  ``a_trig_after_hit`` (top).

No formal proofs of the I2C units exist yet (``make formal`` does not cover
this block).

12. Targets and how they are measured
=====================================

The tests are cocotb on Verilator (``tests/i2c/``, run by ``make test``),
with a Python model written from this document (``tests/model/i2c_model.py``)
predicting every record and trigger cycle.

======= ======================================================= =====================
target  figure (the requirement's)                              measured by
======= ======================================================= =====================
I1      zero decode errors over 2,000 random transactions at    top-level test, one
        each of Standard-mode (100 kHz), Fast-mode (400 kHz)    run per mode
        and Fast-mode Plus (1 MHz), every bus timing at the     (``make test``);
        I2C-bus specification's minimum for that mode, data     records in memory
        hold time 0, SDA edges placed from one clock before to  against the model
        one clock after the SCL falling edge, clock stretching  and sigrok-cli's
        at random, filter at its default                        I2C decoder
I2      spikes up to 50 ns on either line, at random points     top-level test with
        including during SCL high, never change a decoded bit   a spike injector
        and never make or hide a START or STOP, filter at its   (``make test``)
        default (section 4.3 states the spacing assumed)
I3      ``trig_o`` a fixed number of clocks after the event at  top-level test against
        the filter output, at most 3: 1 clock for byte events,  the model's event
        NO_START and timeout; 7 clocks for conditions and the   cycle, every trigger
        bus errors found at a condition (Q + 1, section 8.3,    kind and L = 0, 3, 7
        requirement missed for these); pin to ``trig_o``        (``make test``)
        4 + L and 10 + L clocks
clock   50 MHz on sky130hd, slow and fast corners               ``flow/i2c``:
                                                                ``make synth
                                                                BLOCK=i2c``,
                                                                ``make pnr
                                                                BLOCK=i2c``
======= ======================================================= =====================

**I3 is missed for condition triggers.** The figure the requirement sets
stays 3 clocks; conditions take Q + 1 = 7 for the reason of section 4.2.

13. Unit interfaces
===================

These port lists are binding: units and their tests are written from them.
``oi_bus_cfg_t``, ``oi_cfg_t``, ``oi_event_t``, ``oi_rec_t``, ``oi_kind_e``
are from ``oi_pkg``; ``glb_cfg_t``, ``rec_t`` from ``ot_pkg``. Every unit
also has ``clk_i`` and ``rst_ni``. Widths in brackets; one bit where none is
given. ``cfg_i`` of the I2C units is the active, clamped bus copy.

``oi_spike_filter``
  in ``line_i`` (synchronized), ``len_i[3]`` (``filter_len``); out ``line_o``
  (conditioned, from a flop).

``oi_cfg_shadow #(type cfg_t = oi_pkg::oi_cfg_t)``
  in ``cfg_i`` (``cfg_t``), ``apply_i``, ``idle_i`` (the decoder's
  ``idle_o``); out ``pend_o``, ``adopt_o``, ``change_o``, ``fchange_o``
  (section 2.2), ``bus_cfg_o`` (``oi_bus_cfg_t``, active, clamped; reset
  ``OiBusCfgReset``), ``glb_cfg_o`` (``glb_cfg_t``, the pending copy's
  ``glb``; reset ``GlbCfgReset``).

``oi_cond_det``
  in ``scl_i``, ``sda_i`` (conditioned), ``cfg_i``, ``fchange_i``,
  ``in_to_i`` (the decoder's ``in_to_o``), ``ts_i[40]``, ``arm_start_i``;
  out ``cond_o``, ``cond_stop_o``, ``cond_ts_o[40]``, ``cond_stale_o``,
  ``bit_o``, ``bit_val_o``, ``bit_ts_o[40]``, ``bit_stale_o``,
  ``timeout_o``, ``tmo_ts_o[40]``, ``tmo_stale_o``, ``tmo_scl_low_o``,
  ``tmo_sda_low_o``, ``bus_free_o``, ``pend_o`` (section 4.1).

``oi_byte_dec``
  in ``cfg_i``, the detector's outputs of the same names (``cond_i``,
  ``cond_stop_i``, ``cond_ts_i``, ``cond_stale_i``, ``bit_i``,
  ``bit_val_i``, ``bit_ts_i``, ``bit_stale_i``, ``timeout_i``,
  ``tmo_ts_i``, ``tmo_stale_i``, ``tmo_scl_low_i``, ``tmo_sda_low_i``,
  ``bus_free_i``, ``pend_i``), ``arm_start_i``; out ``idle_o``, ``in_to_o``,
  ``ev_a_o``, ``ev_b_o`` (``oi_event_t``, section 5.3).

``oi_trig_match``
  in ``cfg_i``, ``change_i``, ``ev_a_i``, ``ev_b_i``, ``fire_i``; out
  ``hit_o``, ``trig_a_o``, ``trig_b_o`` (combinational, section 8.1).

``oi_rec_pack``
  in ``cfg_i``, ``ev_a_i``, ``ev_b_i``, ``trig_a_i``, ``trig_b_i``,
  ``capture_i``, ``arm_start_i`` (for the order check); out ``push_o``,
  ``push_rec_o`` (``oi_rec_t``, lost fields 0), ``push_capt_o``,
  ``inflight_o`` (section 7, from flops).

``odeon_i2c #(PRE_DEPTH, BURST_LEN, MAX_OUTSTANDING, AW_ID, AW_CACHE, AW_PROT, type cfg_t, type axi_req_t, type axi_rsp_t)``
  the ports of section 1.2.

Shared units: as ``doc/spec.rst`` section 12.

14. Test plan
=============

Unit tests run each I2C unit alone against a Python model written from this
document; top-level tests run ``odeon_i2c`` with a bus driver written for
this block (cocotbext-i2c where it fits; the bench adds minimum timings per
mode, data changes around the falling edge, clock stretching, spikes,
misplaced conditions, stray bits and stuck lines), cocotbext-axi's AxiRam as
memory (random ready stalls, injected SLVERR and DECERR), and sigrok-cli's
I2C decoder on a VCD of the line samples as an independent check of the
bytes in memory. Every random test has a fixed, named seed. Builds use
random initial state and assertions on.

=============================== ========================================================
cover point                     meaning
=============================== ========================================================
cp_filter_off                   L = 0: conditioned line equals the synchronized line
cp_filter_pulse_l               a pulse of L samples removed, L + 1 passes (L = 1, 3, 7)
cp_filter_edge_shift            a pulse of up to L samples next to an edge moves it by
                                at most its length, both sides
cp_filter_len_change            filter_len changed: blind period, nothing seen twice
cp_start_stop                   START and STOP on a free bus
cp_rstart                       repeated START inside a transaction
cp_cond_at_min_setup_hold       conditions at tSU;STA, tHD;STA, tSU;STO, tBUF minima of
                                each mode: recognized
cp_data_change_at_fall          SDA change from one clock before to one clock after
                                the SCL fall: never a condition
cp_late_data_change             SDA change in the first P cycles of SCL high: bit value
cp_sda_pulse_scl_high           SDA pulse shorter than Q with SCL high: no condition
cp_cancel_by_scl                candidate cancelled by SCL falling at Q - 1 and Q;
                                recognized at Q + 1
cp_addr7_rw                     7-bit addresses, read and write, ACK and NACK
cp_gcall                        general call
cp_start_byte                   START byte, dummy ACK, repeated START
cp_addr10_write                 ADDR10_HI, ADDR10_LO, data
cp_addr10_read                  10-bit write then Sr + prefix read: ADDR10_RD names
                                the last address
cp_addr10_read_unknown          read prefix with no, another or a NACKed last
                                address: ADDR10_HI
cp_data_ack_nack                data bytes acknowledged and not, both directions
cp_clock_stretch                stretching at random, and longer than bus_timeout
cp_partial_start                START after 1..8 bits: PARTIAL, count, bits
cp_partial_stop                 STOP after 1..8 bits
cp_partial_in_ack_high          condition during the ACK clock's high phase: 8 bits
cp_stop_after_start             STOP right after START and after Sr: err
cp_no_start                     bits after reset, enable and STOP: one NO_START record
cp_stray_until_start            STRAY left by START and by STOP
cp_timeout_scl                  SCL held low: one TIMEOUT record, SCL low bit
cp_timeout_sda                  SDA held low with SCL high: one TIMEOUT record
cp_timeout_partial              timeout inside a byte: PARTIAL then TIMEOUT
cp_timeout_recover              both lines high ends TIMEOUT; next START decoded
cp_timeout_off                  bus_timeout 0: no timeout on a stuck bus
cp_timeout_set_while_stuck      bus_timeout set or lowered on a line stuck longer:
                                TIMEOUT in the second cycle after the adoption
cp_reset_line_low               reset with SCL high and SDA low: no START
cp_two_records_one_cycle        PARTIAL and condition in one cycle; FIFO holds two
cp_addr7_match_mask_rw          7-bit match under mask with each addr_rw value
cp_addr10_match                 10-bit match on ADDR10_LO and ADDR10_RD
cp_nack_triggers                NACK after address, after write data; START byte,
                                master code and read data (last byte NACKed) excluded
cp_hs_code                      Hs-mode master code: HS_CODE record, nothing until the
                                STOP record
cp_pattern_len_1_4              pattern lengths 1..4 under mask
cp_pattern_overlap              overlapping occurrences
cp_pattern_restart              a sequence across a repeated START does not hit
cp_pattern_addr_filter          data of a non-matching transfer never hits
cp_trig_each_kind               every trigger enable alone fires on its event
cp_rec_kind_enables             each rec_*_en off; a triggering record still kept
cp_cfg_apply_in_transfer        apply during a transaction adopts after the STOP
cp_cfg_apply_in_timeout         apply on a stuck bus adopts in TIMEOUT
cp_cfg_apply_same               unchanged bus part adopts at once, transfer untouched
cp_disable_in_transfer          disable mid-transaction and on a bus stuck inside a
                                transaction with bus_timeout 0: adopted at once
cp_event_across_arm             condition and byte spanning an arm: dropped whole
cp_ts_conditions_bytes          timestamps of conditions, bytes, PARTIAL, NO_START,
                                TIMEOUT against the pin, L = 0, 3, 7
cp_ts_order                     timestamps strictly increasing in memory, every input
cp_i1_modes                     2,000 random transactions per mode at minimum timings,
                                zero decode errors (I1)
cp_i2_spikes                    random 50 ns spikes on both lines, including SCL high:
                                zero errors (I2)
cp_i3_latency                   trig_o one clock after byte events, Q + 1 after
                                condition events, every kind, L = 0, 3, 7 (I3)
cp_capture_path                 pre-trigger depth, post_count, trig_count, trigger
                                address, flush after a disarm, through odeon_i2c
cp_ring_full_drop               drop, lost and lost_count on I2C records
cp_axi_err_halt                 SLVERR and DECERR halt at a burst boundary
cp_sigrok_match                 sigrok-cli's I2C decoder agrees with memory
cp_reset_in_operation           reset during transactions and bursts
=============================== ========================================================
