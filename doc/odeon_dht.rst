============================================================================
odeon-dht: single-wire humidity sensor decode, trigger and capture front end
============================================================================

.. contents::
   :local:
   :depth: 2

1. Overview
===========

odeon-dht is the DHT companion of odeon-trig (``doc/spec.rst``) for the same
bench logic analyzer, a block of its own with its own top, file list, tests
and flow settings. It watches ``N_CH`` single-wire data lines, each the one
open-drain line between a host and a DHT-style humidity and temperature
sensor (AM2302/DHT22 or DHT11). It never drives a line. On each line it
follows the host's start pulse, the sensor's response, the 40 data bits coded
by the width of each high pulse and the sensor's final low; it checks every
pulse against its window, the checksum, the sensor's response and the line's
idle and stuck-low conditions; it decodes humidity and temperature into one
signed fixed-point form; it raises ``trig_o`` one clock after an enabled
condition of a reading; and it writes each reading as one item of two 64-bit
records, with the full 40-bit timestamp of the host start's falling edge, to
instrument memory through an AXI4 write master. One clock, ``clk_i``,
50 MHz; one active-low asynchronous reset.

The capture path is odeon-trig's, used unchanged through its ports: the
synchronizer wrapper and ``ot_capture_path`` with N_HIT = N_CH and
ITEM_MAX = 2 (buffer ``ot_rec_ring``, controller ``ot_capture_ctrl``, writer
``ot_axi_writer``; ``doc/spec.rst`` sections 7, 7.5, 8 and 12 apply word for
word, with "frame" read as "reading" and "stop strobe" as "decision cycle",
section 7.2). Everything DHT-specific is in ``rtl/dht/`` with the prefix
``oh_``.

::

  dht_i[N_CH] -> ot_sync_2ff -> N_CH x oh_line_filter -> N_CH x oh_pulse_timer
                 (WIDTH N_CH)   (level passes after      (edges, level length
                                 L = CLK_PER_US clocks)   in microseconds)
                                                               | fall, rise, us
                                                               v
               cfg_i, cfg_apply_i                       N_CH x oh_reader <--- oh_value_dec
                     |                                  host start, response,  (per channel:
                     v                                  40 bits, final low,    decode, checksum
               oh_cfg_shadow ---- active channel ------>windows, timeouts,     sum, threshold
               (pending copy;     settings              stale, hit, capt,      compares; all
                channel part                            held reading           registered)
                adopted per                                | hit[N_CH]  | valid, reading
                channel at its                             |            v
                idle point;             ...................|....... oh_rec_pack
                global part at arm)     : ot_capture_ctrl <+        : round-robin, one
                                        : trig_o, busy_o,           : item of two records
                                        : done_o, 40-bit ts  ot_rec_ring <- push, len 2
                                        :                    ot_axi_writer -> axi_req_o,
                                        :........ ot_capture_path ......:    wr_ptr_o, ...
                                                  (N_HIT = N_CH, ITEM_MAX = 2)

``odeon_dht`` is the top: the units above and ``ot_capture_path``, wiring
only. Every unit is one module in one file; ``oh_pkg`` holds the DHT types,
the data-sheet defaults, the record layout and the clamp; the shared types
(``glb_cfg_t``, ``rec_t``, AXI structs) come from ``ot_pkg``.

1.1 Parameters
--------------

=============== ======= ================= ==========================================
parameter       default legal             meaning
=============== ======= ================= ==========================================
N_CH            4       1..8              sensor lines watched
CLK_PER_US      50      20..63            ``clk_i`` cycles per microsecond: the
                                          microsecond of every window, and the
                                          filter length L (section 3.2)
PRE_DEPTH       32      2..32, a power    pre-trigger records kept; buffer is
                        of two            2 x max(PRE_DEPTH, 2 x N_CH rounded up
                                          to a power of two) x 64 bits, at most
                                          4,096 (doc/spec.rst 7.1); at least 2: one
                                          item of two records
BURST_LEN       16      1..PRE_DEPTH      beats in a full AXI burst
MAX_OUTSTANDING 2       1..2              AXI write bursts awaiting a response
AW_ID           0       4 bits            AWID of every burst
AW_CACHE        0011    4 bits            AWCACHE
AW_PROT         000     3 bits            AWPROT
cfg_t           oh_pkg  struct            configuration type ``oh_cfg_t``
                                          (``ch[8]`` of ``oh_ch_cfg_t``, ``glb``
                                          of ``ot_pkg::glb_cfg_t``)
axi_req_t,      ot_pkg  struct            AXI4 write request and response types
axi_rsp_t
=============== ======= ================= ==========================================

The block is specified for a 50 MHz clock, so CLK_PER_US is 50 in the
product; other values scale every microsecond of this document (a test may
run at 20 to shorten simulations; the targets of section 12 are stated and
measured at 50). The lower limit 20 is what the packer's argument of section
7.3 needs at N_CH = 8; the upper limit is the 6-bit sub-microsecond count.

The top stops at elaboration on an illegal set: N_CH, CLK_PER_US, the width
of ``cfg_t`` and of the records (one 64-bit beat each) itself; PRE_DEPTH,
BURST_LEN and MAX_OUTSTANDING through its ``ot_capture_path``
(``doc/spec.rst`` 7.4; ITEM_MAX 2 needs PRE_DEPTH >= 2). The meanings of the
capture parameters are those of ``doc/spec.rst`` section 1.1.

1.2 Top-level ports
-------------------

================= ===== ============== =============================================
port              dir   type           meaning
================= ===== ============== =============================================
clk_i             in    logic          50 MHz clock
rst_ni            in    logic          asynchronous assert, synchronous release
dht_i             in    [N_CH]         raw, unsynchronized level of each sensor's
                                       data line (line receiver output; high =
                                       released)
cfg_i             in    cfg_t          configuration, sampled on ``cfg_apply_i``
cfg_apply_i       in    logic          one-clock request to take ``cfg_i``
arm_i             in    logic          level: high = capture armed
trig_o            out   logic          trigger output, from a flop
axi_req_o         out   axi_req_t      AW, W, B-ready; every field from a flop
axi_rsp_i         in    axi_rsp_t      AW-ready, W-ready, B channel
wr_ptr_o          out   [31:0]         byte address after the last acknowledged
                                       burst
ovf_o             out   logic          sticky: an item was dropped (buffer full)
bus_err_o         out   logic          sticky: SLVERR or DECERR seen on AXI
busy_o            out   logic          capture armed, flushing or bursts in flight
wrap_o            out   logic          sticky: the memory ring has wrapped
done_o            out   logic          sticky: the capture stopped on its
                                       ``post_count`` and its flush ended
trig_addr_o       out   [31:0]         byte address of the trigger item's head
trig_addr_valid_o out   logic          ``trig_addr_o`` holds (its burst was
                                       acknowledged OKAY)
================= ===== ============== =============================================

``trig_o`` to ``trig_addr_valid_o`` have exactly the meanings of the
odeon-trig ports of the same names (``doc/spec.rst`` sections 1.2, 5.3, 7, 8):
they come from the same units. ``bus_err_o`` is the AXI error flag; a bad
reading (section 5) is a record flag and a trigger, never this port.
``cfg_i``, ``cfg_apply_i`` and ``arm_i`` are synchronous to ``clk_i``.

1.3 Conventions
---------------

As in ``doc/spec.rst`` 1.3: every unit is registered, a "cycle" is one
``clk_i`` period, a value "in cycle n" is what a flop holds between rising
edges n and n+1, and every rule is stated per cycle so that a cycle-based
model reproduces the RTL bit for bit. T is the clock period (20 ns), P is
CLK_PER_US (50) and L the filter length, L = P. "The line" without suffix is
a channel's **conditioned line**, its filter output (section 3); "a fall"
and "a rise" are its edges. "us" is the channel's count of whole
microseconds the line has held its present level (section 4). Times in the
tables are microseconds (us) unless a unit is given.

1.4 Integration rules
---------------------

* ``rst_ni``, ``cfg_i``, ``cfg_apply_i``, ``arm_i``, the AXI slave, the ring
  base and size and the 2^40 time base: as ``doc/spec.rst`` 1.4.
* Each ``dht_i`` bit is the asynchronous logic level of one sensor's data
  line from a line receiver; the block never drives it. An unused line is
  tied high and its channel left disabled.
* The host and sensor meet the data-sheet timing of section 4.2 (each pulse
  as measured between the transitions at this pin) for error-free decoding.
  One sensor per line (the protocol has no addressing).
* A DHT11 host holds its start low for at most 60 ms (the default
  ``start_max``; the DHT11 data sheet gives no maximum, hosts hold 18 to
  25 ms). A longer start gives a window error on the start (the reading is
  still decoded), and one that reaches ``tmo`` (65,535 us by default, the
  largest value of the 16-bit microsecond fields and timer, section 4.2) a
  timeout. A host whose start can exceed 60 ms sets ``start_max`` up to
  65,534; no start may reach 65.535 ms.

2. Configuration
================

``oh_cfg_t`` is ``{ch, glb}``: ``ch`` is an array of eight ``oh_ch_cfg_t``
(``ch[0]`` for channel 0; entries at and above N_CH are ignored), ``glb`` is
``ot_pkg::glb_cfg_t``, exactly odeon-trig's global part (``doc/spec.rst``
2.2), used by the shared units only.

2.1 Channel fields (``oh_ch_cfg_t``)
------------------------------------

Declared in this order in ``oh_pkg`` (first field = most significant bits of
the packed struct). Times are in microseconds. A window or time field of 0
reads as the format's data-sheet default of section 4.2 (the clamp, below),
so a channel needs only ``enable`` and ``fmt`` to run.

=============== ===== ======= ===================================================
field           width reset   meaning
=============== ===== ======= ===================================================
enable          1     0       0: channel off: no reading, no record, no hit
fmt             1     0       sensor format, ``oh_fmt_e``: 0 DHT22 (AM2302),
                              1 DHT11: the defaults and the decoding
start_min       16    0       host start low: shortest in its window
start_max       16    0       host start low: longest in its window
rel_min         8     0       host release (high before the response):
                              shortest
rel_max         8     0       host release: longest; a line still high after
                              it is **no response**
resp_min        8     0       sensor response low and high: shortest
resp_max        8     0       sensor response low and high: longest
lo_min          8     0       bit low and final low: shortest
lo_max          8     0       bit low and final low: longest
hi_min          8     0       bit high: shortest
hi_max          8     0       bit high: longest
thr             8     0       bit high of at least ``thr`` us is a 1, shorter
                              a 0
idle            8     0       a high of ``idle`` us in a reading cuts it
                              short; the line is idle after ``idle`` us high
tmo             16    0       a low of ``tmo`` us is a **timeout**
trig_en         9     0       trigger enables, ``oh_trig_en_t`` (below)
hum_hi_thr      17    0       signed, 0.1 %RH: humidity above it hits
hum_lo_thr      17    0       signed, 0.1 %RH: humidity below it hits
temp_hi_thr     17    0       signed, 0.1 degree C: temperature above it hits
temp_lo_thr     17    0       signed, 0.1 degree C: temperature below it hits
=============== ===== ======= ===================================================

``oh_trig_en_t``, in this order (bit 8 first): ``tmo``, ``cut``, ``win``,
``no_resp``, ``cks``, ``temp_lo``, ``temp_hi``, ``hum_lo``, ``hum_hi``
(bit 0). Each enables the condition of the same name (section 5).

**Clamp.** Applied when a channel's part is adopted, so the active copy holds
usable values only: every one of ``start_min`` to ``tmo`` that is 0 is
replaced by its default for the ``fmt`` of the copy adopted (table of
section 4.2); every other field and every non-zero value is copied as it
is. A window whose
minimum is above its maximum is not corrected: every pulse of that kind is
then out of its window (section 9).

2.2 When a change takes effect
------------------------------

``cfg_apply_i`` high in cycle *a* copies all of ``cfg_i`` into the pending
copy of ``oh_cfg_shadow`` at the end of cycle *a* and sets every channel's
pending flag ``pend[c]``. A later apply before adoption replaces the pending
copy (the latest apply wins); an apply in a channel's adoption cycle leaves
its flag set.

Each channel adopts its part on its own::

    idle[c]   = !enable | state in {OFF, WAIT_IDLE} | (state == IDLE & !fall)
    same[c]   = clamp(pending.ch[c]) == active[c], every field and bit
    adopt[c]  = pend[c] & (idle[c] | same[c])     the flag clears at the end of the cycle
    change[c] = adopt[c] & !same[c]               active[c] loads clamp(pending.ch[c])

So a changing adoption comes only at the channel's **idle point**: no reading
in progress and none starting in this cycle; an unchanged one (``same``)
comes in any state and touches nothing but the flag, so an apply that
changes only the global part or another channel never disturbs a reading.
The new settings are used from the cycle after ``change``. A reading in
progress finishes under the settings it started with. The reader follows the
active ``enable`` (section 4.3): in a cycle with ``enable`` 0 it goes to OFF,
in OFF with ``enable`` 1 to WAIT_IDLE; IDLE and WAIT_IDLE are kept by a
change that leaves the channel enabled. The pulse timer is not touched (it
measures the line, not the settings).

The global part is taken from the pending copy when an arm takes effect
(``doc/spec.rst`` 7.2) and held until the next one.

3. Line conditioning
====================

3.1 Synchronizer (``ot_sync_2ff``)
----------------------------------

One ``ot_sync_2ff`` of WIDTH N_CH (bit c ``dht_i[c]``), reset to 1 (the
released line). A pin change first sampled at the end of cycle s shows on
the synchronized line in cycle s + 2 (``TsSyncLatency`` = 2). Nothing else
reads the raw lines.

3.2 Line filter (``oh_line_filter``), one per channel
-----------------------------------------------------

``out`` (reset 1) and ``cnt`` (6 bits, reset 0); L = CLK_PER_US (a
parameter, not a setting). Per cycle, with ``sync`` the synchronized line::

    line_o = out
    if sync == out:        cnt <= 0
    elif cnt >= L - 1:     out <= sync; cnt <= 0
    else:                  cnt <= cnt + 1

A new level passes once it has been seen on L consecutive samples and then
shows exactly L cycles after it first appeared on ``sync``; both edges of a
clean pulse are delayed alike, so the pulse keeps its width. A pulse seen on
at most L - 1 samples never reaches ``line_o`` and leaves ``out`` and the
next edge's timing untouched (the count restarts when ``sync`` returns).
Every level on ``line_o`` lasts at least L cycles.

3.3 The filter limit from the shortest legal pulse
--------------------------------------------------

The shortest legal pulse on the line is the host release, Tgo >= 20 us
(section 4.2; the shortest bit high, TH0, is 22 us). Two things bound the
filter length:

* it must stay far below that pulse, so that a legal pulse is never near
  the filter: L T <= 20 us / 20 = 1 us;
* a glitch next to an edge moves the edge (below), and that distortion plus
  the microsecond quantization (section 4.1, less than 1 us) must stay inside
  the guard band G = 5 us by which every default window is wider than the
  data sheet's figure (section 4.2).

A glitch (a pulse seen on at most L - 1 samples) right after an edge, with
the old level returning, restarts the filter's count: the edge shows up to
2L - 2 cycles later than it would have (the glitch's distance from the edge
plus its own length, each at most L - 1). A glitch before an edge with at
least one sample of the old level between is removed and does not move the
edge. So a single glitch at each edge of a pulse changes its measured width
by at most 2L - 2 cycles either way, under 2 us at L = 1 us; with the
quantization the measured microseconds are within 3 us of the pin's, inside
G. **The limit is L = 1 us** (L = P = 50 cycles). With m = 2 ns for the
synchronizer's sampling window and clock jitter (a pin change within m of a
clock edge may be taken by that edge or by the next), a pulse of w ns is
seen on at most ceil((w + 2m) / T) samples and on at least
ceil((w - 2m) / T) - 1:

* every pulse of at most (L - 1) T - 2m = **976 ns** is removed: the
  **filter's limit** of target D3;
* every pulse of at least L T + 2m = 1,004 ns passes.

Two glitches on one line closer than L samples to each other may add up and
pass; a train of glitches right after an edge delays that edge until L
cycles after the last of them. Target D3 places glitches at least 2L apart.

4. Reading a sensor
===================

4.1 Pulse timer (``oh_pulse_timer``), one per channel
-----------------------------------------------------

Flops: ``line_q`` (reset 1), ``sub`` (6 bits, reset 0), ``us`` (16 bits,
reset 0). Per cycle, with ``line`` the conditioned line::

    fall = line_q & !line          combinational outputs
    rise = !line_q & line
    edge = fall | rise
    line_q <= line
    sub    <= edge ? 1 : (sub == P - 1) ? 0 : sub + 1
    us     <= edge ? 0 : (sub == P - 1) ? min(us + 1, 65535) : us

If the line changed in cycle e0 (``edge`` there), then in cycle e0 + k
``us = floor(k / P)`` (saturating at 65,535) and ``sub = k mod P``. So in
the cycle e1 of the edge that ends a level which began at e0, ``us`` is the
level's length in whole microseconds, floor((e1 - e0) / P); in any cycle
without an edge it is the whole microseconds the present level has lasted.
The timer runs whatever the settings (a disabled channel too).

4.2 Protocol figures and default windows
----------------------------------------

The figures are from the Aosong "Temperature and humidity module AM2302
Product Manual" (single-bus communication section, its table of single-bus
signal characteristics) and from the DHT11 "Humidity and temperature sensor"
data sheet (Aosong; its communication-process section: start signal,
response, data bits, end signal). The DHT11 data sheet gives typical figures
only; where it gives no tolerance the AM2302's tolerance of the same nominal
figure is taken (the two sensors share the protocol). The default window of
each pulse is the data sheet's minimum less G = 5 us and its maximum plus
G (section 3.3); ``thr`` is the middle between the longest "0" and the
shortest "1".

========== ================================= ==================== =====================
pulse      line level, who drives it         AM2302 / DHT22       DHT11
                                             min / typ / max      figures used
========== ================================= ==================== =====================
Tbe        low, host start                   800 / 1,000 / 20,000 at least 18,000 (no
                                                                  maximum given)
Tgo        high, host release before the     20 / 30 / 200        20 to 40
           response
Trel       low, sensor response              75 / 80 / 85         80 (75 / 85 taken)
Treh       high, sensor response             75 / 80 / 85         80 (75 / 85 taken)
TLOW       low, before each bit              48 / 50 / 55         50 (48 / 55 taken)
TH0        high, bit "0"                     22 / 26 / 30         26 to 28 (22 / 30
                                                                  taken)
TH1        high, bit "1"                     68 / 70 / 75         70 (68 / 75 taken)
Ten        low, sensor's final low           45 / 50 / 55         50 (45 / 55 taken)
========== ================================= ==================== =====================

Default settings (the clamp's values for a field of 0):

=========== ===================== =========== =========== =============================
field       covers                DHT22       DHT11       derivation
=========== ===================== =========== =========== =============================
start_min   Tbe                   795         17,995      Tbe min - G
start_max   Tbe                   20,005      60,000      DHT22: Tbe max + G; DHT11: no
                                                          maximum given, 60 ms chosen
                                                          (hosts hold 18 to 25 ms;
                                                          section 1.4)
rel_min     Tgo                   15          15          Tgo min - G
rel_max     Tgo                   205         205         Tgo max + G, the AM2302's
                                                          200 for both: a DHT11's
                                                          "20 to 40" is typical only,
                                                          and hosts and parts answer
                                                          up to 200 us in the commonly
                                                          published figures
resp_min    Trel, Treh            70          70          75 - G
resp_max    Trel, Treh            90          90          85 + G
lo_min      TLOW, Ten             40          40          min(48, 45) - G
lo_max      TLOW, Ten             60          60          55 + G
hi_min      TH0, TH1              17          17          TH0 min - G
hi_max      TH0, TH1              80          80          TH1 max + G
thr         0 / 1 threshold       49          49          (30 + 68) / 2
idle        idle / cut-short      100         100         above every high inside a
                                                          transmission (Treh, TH1 at
                                                          most 85 + G = 90)
tmo         stuck-low timeout     25,000      65,535      above start_max; DHT11: the
                                                          field's and the timer's
                                                          largest value
=========== ===================== =========== =========== =============================

Data: 40 bits, most significant bit first: bytes B0 .. B4 in order of
arrival. AM2302: B0 B1 the humidity in 0.1 %RH (16 bits), B2 B3 the
temperature in 0.1 degree C with bit 15 the sign (sign and magnitude), B4
the checksum. DHT11: B0 humidity integral, B1 humidity decimal, B2
temperature integral, B3 temperature decimal, B4 the checksum. Checksum: the
low 8 bits of B0 + B1 + B2 + B3.

4.3 Reader states (``oh_reader``)
---------------------------------

=========== ========== =====================================================
state       line       meaning
=========== ========== =====================================================
OFF         any        channel disabled (reset state)
WAIT_IDLE   any        after enable, a timeout or no response: waiting for
                       the line to be high for ``idle`` us (after no
                       response: ``idle`` us past the end cycle)
IDLE        high       waiting for a host start
START       low        host start low (Tbe)
REL         high       host release, waiting for the sensor (Tgo)
RESP_LO     low        sensor response low (Trel)
RESP_HI     high       sensor response high (Treh)
BIT_LO      low        low before bit k (TLOW), k = 0..39
BIT_HI      high       high of bit k (TH0 or TH1)
END_LO      low        sensor's final low after 40 bits (Ten)
=========== ========== =====================================================

A **reading** is in progress in START to END_LO. Flops (reset): ``state``
(OFF), ``k`` (6 bits, 0: bits received), ``raw`` (40 bits, 0), ``cks_err``,
``no_resp``, ``win_err``, ``cut``, ``tmo`` (0), ``err_phase`` (3 bits, 0),
``err_bit`` (6 bits, 0), ``ts_rd`` (40 bits, 0), ``stale`` (0), ``hit_done``
(0), ``trig`` (0), ``capt`` (0), ``since_arm`` (7 bits, 127), ``nr_wait``
(0) and the held reading (section 4.7).

Per cycle, under the active settings (clamped) and with ``fall``, ``rise``,
``us`` from the timer, in state (first matching row acts; a row with an edge
comes before the row without)::

    state      condition              action                                 next
    ---------- ---------------------- -------------------------------------- ---------
    OFF        -                      -                                      OFF
    WAIT_IDLE  line & !edge &         -                                      IDLE
               us >= wait_us
    IDLE       fall                   start (below)                          START
    START      rise                   check(start_min, start_max, P_START)   REL
               !edge & us >= tmo      end: tmo                               WAIT_IDLE
    REL        fall                   check(rel_min, rel_max, P_REL)         RESP_LO
               !edge & us > rel_max   end: no_resp                           WAIT_IDLE
    RESP_LO    rise                   check(resp_min, resp_max, P_RESP_LO)   RESP_HI
               !edge & us >= tmo      end: tmo                               WAIT_IDLE
    RESP_HI    fall                   check(resp_min, resp_max, P_RESP_HI)   BIT_LO
               !edge & us >= idle     end: cut                               IDLE
    BIT_LO     rise                   check(lo_min, lo_max, P_BIT_LO)        BIT_HI
               !edge & us >= tmo      end: tmo                               WAIT_IDLE
    BIT_HI     fall                   check(hi_min, hi_max, P_BIT_HI);       BIT_LO, or
                                      bit (below)                            END_LO if
                                                                             k == 39
               !edge & us >= idle     end: cut                               IDLE
    END_LO     rise                   check(lo_min, lo_max, P_END_LO);       IDLE
                                      end: complete
               !edge & us >= tmo      end: tmo                               WAIT_IDLE

with the actions:

* **start** (the reading's first cycle): ``ts_rd <= (ts - C) mod 2^40``
  (section 4.5), ``stale <= window``, ``k <= 0``, ``raw <= 0``, every check
  flag, ``err_phase``, ``err_bit``, ``hit_done``, ``trig`` and ``capt``
  ``<= 0``.
* **check(min, max, phase)**: the pulse just ended is **out of its window**
  when ``us < min`` or ``us > max``. Then ``win_err <= 1`` and, if
  ``win_err`` was 0, ``err_phase <= phase`` and ``err_bit <= k`` (the first
  window error is named). The reading goes on.
* **bit**: the value is ``b = (us >= thr)``; ``raw[39 - k] <= b``,
  ``k <= k + 1``. With k == 39 this is the **last-bit cycle**: ``cks_err <=
  (sum != {raw[7:1], b})`` (section 4.4).
* **end**: the reading ends in this cycle (its **end cycle**): the flag named
  is set for the record (``tmo``, ``no_resp``, ``cut``; none for a complete
  reading), and the held reading is loaded unless the reading is stale
  (section 4.7).

**Waiting for idle after no response.** In the no_resp end cycle the line
has already been high for ``rel_max + 1`` us, more than ``idle`` with the
defaults, so the idle wait is counted from there: ``nr_wait`` (flop, reset 0)
and, per cycle::

    wait_us  = nr_wait ? rel_max + 1 + idle : idle      (16 bits, at most 511)
    nr_wait <= end_no_resp | (nr_wait & state == WAIT_IDLE & !edge &
                              next state == WAIT_IDLE)

so WAIT_IDLE after no response leaves ``idle`` x P cycles after the end
cycle if the line stays high; any edge in WAIT_IDLE clears ``nr_wait``, and
then the line must be high ``idle`` us after its last edge, as after a
timeout. A late sensor response (a fall after the no_resp end cycle), with
every high of its transmission shorter than ``idle``, is passed over whole:
no reading starts until the line has idled after it. Only a response
beginning ``rel_max + 1 + idle`` us or more after the host's release (306 us
with the defaults, against the data sheets' 200) is read as a new host
start.

Phase codes (``oh_phase_e``): P_START 0, P_REL 1, P_RESP_LO 2, P_RESP_HI 3,
P_BIT_LO 4, P_BIT_HI 5, P_END_LO 6. ``err_bit`` is k at the error: the bit
number for P_BIT_LO and P_BIT_HI, 40 for P_END_LO, 0 before the bits.

In a cycle with ``enable`` 0 no row acts and the next state is OFF; in OFF
with ``enable`` 1 the next state is WAIT_IDLE (so a disabling change moves
an idle reader to OFF at the end of the cycle after the change, in which no
reading can start). A changing adoption
(section 2.2) comes only at an idle point, where no row but WAIT_IDLE's and
IDLE's fall can act, and the fall excludes it. So:

* every reading starts at a fall on an idle line (high for at least
  ``idle`` us since enable or a timeout, for ``idle`` us past a no-response
  end cycle, or since the end of a complete or cut reading), and every
  reading ends: each state has an edge row and a timer row, and the timer
  saturates above every limit;
* a reading is **cut short** when the line idles (high for ``idle`` us)
  after the response low with fewer than 40 bits; **no response** when the
  line is still high ``rel_max`` us after the host start ended: one record,
  then WAIT_IDLE ignores the line until it has idled (above), so a late or
  failed response never starts a reading of its own; a **timeout**
  when the line has been low for ``tmo`` us in any low state: one record
  (the reading's, with ``tmo``), then WAIT_IDLE ignores the line until it
  has been high for ``idle`` us again;
* a lone low pulse on an idle line (at least 1 us long, so it passes the
  filter) is a reading: its host start is out of its window and it ends as
  no response; every such pulse at least ``rel_max + 1 + idle`` us after
  the previous one is recorded (a pulse closer to it falls in the wait).

``idle_o = idle[c]`` of section 2.2.

4.4 Decoding and the fixed-point values (``oh_value_dec``)
----------------------------------------------------------

With bytes B0 = ``raw[39:32]``, B1 = ``raw[31:24]``, B2 = ``raw[23:16]``,
B3 = ``raw[15:8]``, B4 = ``raw[7:0]``, the decoder computes in every cycle,
from the reader's ``raw`` flops, and registers (flops, reset 0)::

    sum  <= (B0 + B1 + B2 + B3) mod 256
    hum  <= fmt == DHT22 ? {B0, B1}                              (unsigned, 0..65,535)
                         : 10 * B0 + B1                          (0..2,805)
    temp <= fmt == DHT22 ? (raw[23] ? -raw[22:8] : raw[22:8])    (-32,767..32,767)
                         : 10 * B2 + B3                          (0..2,805)
    cmp  <= { temp < temp_lo_thr, temp > temp_hi_thr,
              hum  < hum_lo_thr,  hum  > hum_hi_thr }            signed 17-bit compares
                                                                 of the registered hum, temp

**The fixed-point form**: ``hum`` and ``temp`` are signed 17-bit integers
(``ValW`` = 17) in units of 0.1 (0.1 %RH and 0.1 degree C): the value is
code / 10. A DHT22 temperature below zero is negative, so the signed compares
order it correctly; DHT11 values (integral and decimal byte, the decimal byte
being tenths) are 10 x integral + decimal, taken by that formula whatever
the decimal byte holds.

Timing: the values and sums are two flop stages behind ``raw``, and the
reader reads ``sum`` and ``cmp`` only in its last-bit cycle. Bits 0..31 (the
values) are final from bit 31's fall, and every later bit needs a low and a
high of at least L cycles each (section 3.2), so in the last-bit cycle
``sum`` and ``cmp`` are those of the final B0..B3: a model may compute them
from the reading's final bits.

4.5 Timestamp and the arm window
--------------------------------

The reading's timestamp names the cycle in which the host start's falling
edge was first sampled at the pin: the controller's time base in the
reading's start cycle less C = TsSyncLatency + L = 2 + P cycles (52 at
P = 50). L is a parameter, so C is a constant: a clean fall first sampled at
the end of cycle s is the start cycle s + C, and ``ts_rd = ts(s)``, to one
clock, the full 40 bits, odeon-trig's resolution. A glitch right after the
fall makes the timestamp late by up to 2L - 2 cycles (section 3.3), never
early.

**Readings across an arm.** As in odeon-spi (its section 4.4), a capture
keeps only readings named by a cycle after its arm. ``since_arm`` counts the
cycles since the last arm (saturating; 127 is above every C)::

    since_arm <= arm_start ? 0 : min(since_arm + 1, 127)
    window     = arm_start | (since_arm < C)

In the start cycle ``stale <= window``; in every other cycle of the reading
``stale <= stale | arm_start``; ``stale_now = stale | arm_start`` in a cycle
that is not a start cycle. A reading whose ``stale_now`` is set in its end
cycle is **stale**: it gives no record; a stale reading gives no hit
(section 6). It moves the reader like any other.

**A held reading is discarded by an arm**, as odeon-trig's completed frame
still waiting for the packer (``doc/spec.rst`` 4.4): ``valid`` clears at the
end of an ``arm_start`` cycle (section 4.7), so a reading of the old time
base never reaches the new capture. A reading the packer granted in the arm
cycle or before has its head pushed by the cycle after the arm cycle and
its data record by the one after that, both in the controller's
``ts_clear`` window (the arm cycle and the two after it), in which the
buffer stores nothing and clears a partly written item (``doc/spec.rst``
7.5): it is not stored either. No reading is kept in the arm cycle
(``stale_now``), so none is granted after it with the old time base.

**Timestamp order.** On one channel, readings start in strictly increasing
cycles (each at a fall in IDLE, after the previous reading ended) and C is
constant, so within one time base the timestamps of a channel's readings
strictly increase, modulo 2^40, for every input. The records of one channel
leave the packer in reading order (section 7), so per channel memory is in
timestamp order.

4.6 Check flags
---------------

==================== ============================================================= ==============
flag                 set when                                                      trigger when
==================== ============================================================= ==============
``cks_err``          40 bits received and the checksum B4 differs from the low 8   last-bit cycle
                     bits of B0 + B1 + B2 + B3
``no_resp``          the line still high ``rel_max`` us after the host start       its end cycle
                     (no sensor response in its window)
``win_err``          some pulse out of its window (``err_phase``, ``err_bit``      the cycle of
                     name the first)                                               the edge ending
                                                                                   the pulse
``cut``              the line high for ``idle`` us after the response low, fewer   its end cycle
                     than 40 bits received
``tmo``              the line low for ``tmo`` us                                   its end cycle
==================== ============================================================= ==============

``count`` (the record's, ``k`` at the end) tells how many bits came. A
complete reading has ``count`` 40 and none of ``no_resp``, ``cut``,
``tmo``; ``cks_err`` is only ever set with ``count`` 40; ``no_resp``,
``cut`` and ``tmo`` exclude each other.

4.7 Held reading and the hand-off to the packer
-----------------------------------------------

In the end cycle of a reading that is not stale (``keep = end &
!stale_now``), at its end, the reader loads its **held reading** (an
``oh_reading_t``: ``ts_rd``, ``fmt`` of the active copy, ``raw`` with the
bit of this cycle, ``count``, the check flags as set by this cycle,
``err_phase``, ``err_bit``, ``hit = hit_done | hit_now``, ``trigger = trig |
(hit_now & fire)``, ``capt = capt | capture``) and sets ``valid`` (flop,
reset 0). ``valid`` clears at the end of a cycle with the packer's ``ready``
or with ``arm_start`` (the held reading is discarded, section 4.5), and no
``keep`` (``keep`` and ``arm_start`` never meet: ``stale_now``). The reader
asserts that ``keep`` never meets ``valid`` with ``ready`` low (section 7.3
shows why it cannot).

``capt`` (the reading's capture bit, the UART frame's ``capt`` of
``doc/spec.rst`` 7.3): set at the end of the reading's hit cycle when
``capture`` is high there, and ORed with ``capture`` of its end cycle. So a
reading whose hit fired the trigger is stored even when ``arm_i`` falls
before the reading ends, and a reading with no hit is captured by its end.
``inflight_o = (reading in progress & capt & !stale) | (valid & held
capt)``: from the cycle after the hit (or after the end cycle) through the
packer's grant cycle; the packer's ``push_capt`` covers the two push cycles
that follow, so a captured reading is seen in flight in every cycle until
its item is in the buffer (or until an arm discards it).

5. Trigger
==========

5.1 Conditions and the hit (``oh_reader``)
------------------------------------------

A reading gives at most one **hit**, in the first cycle in which one of its
enabled conditions arises::

    cond_now = { tmo_end, cut_end, win_now, no_resp_end, cks_now,
                 val_now & cmp }                  9 bits, order of oh_trig_en_t
    hit_now  = !stale_now & !hit_done & |(cond_now & trig_en)

with ``win_now`` a check that finds its pulse out of its window in this
cycle, ``tmo_end``, ``cut_end``, ``no_resp_end`` the end rows of those
names, and in the last-bit cycle only ``cks_now`` (the checksum comparison
of section 4.3 fails) and ``val_now`` = 1 (the four value compares ``cmp``
of section 4.4 count). ``hit_done <= hit_done | hit_now``, ``trig <= trig |
(hit_now & fire)``, ``capt <= capt | (hit_now & capture)`` (all cleared at
start). ``hit_o = hit_now`` goes to the controller's ``hit_i[c]``; the
controller ORs the channels' hits, gates with ``capture``, counts events and
fires exactly as in ``doc/spec.rst`` 5.3 (``trig_count`` counts hitting
readings, a cycle with hits on several channels being one event), and
``fire`` is its ``fire_o``. Value triggers count on every reading that
reaches its last bit, checksum good or not (the record's ``cks_err`` tells).

5.2 Latency (target D2)
-----------------------

The event that ends a reading's last bit is the **last-bit cycle**: the
cycle in which the conditioned line shows the fall that ends bit 39's high.
``hit`` is combinational in that cycle (from flops, the timer's ``us`` and
the conditioned line) and the controller registers ``trig_o``, so for value
and checksum triggers ``trig_o`` rises **exactly one clock after the
last-bit cycle**, for every channel, format and trigger kind, within D2's
limit of 3 clocks. The last-bit cycle stays this conditioned-line event (the
same reading as odeon-trig's sample strobe); beside it, **from the pin**:
with the fall that ends bit 39 first sampled at the end of cycle s, the
last-bit cycle is s + C = s + P + 2 and ``trig_o`` is high from cycle
s + P + 3, so ``trig_o`` rises (P + 2) T after the sampling clock edge and
(P + 2) T to (P + 3) T after the pin's fall (plus the 2 ns sampling window
m): **52 to 53 clocks, 1.04 to 1.06 us, at P = 50** (P + 2 to P + 3 clocks
in general, 22 to 23 at P = 20). The synchronizer and the 1 us
filter, which the reading cannot bypass, are the whole difference; a glitch
right after that fall adds up to 2L - 2 cycles (section 3.3). The
other kinds also rise one clock after the cycle that names them:

=============== ============================================================
kind            ``trig_o`` rises one clock after
=============== ============================================================
value, cks      the last-bit cycle
win             the cycle of the edge (conditioned) that ends the pulse
no_resp         the first cycle with ``us > rel_max`` in REL: (rel_max + 1) P
                cycles after the rise that ended the host start (the timer
                restarts at that rise, so there is no microsecond phase)
cut             ``idle`` x P cycles after the last rise (conditioned)
tmo             ``tmo`` x P cycles after the last fall (conditioned)
=============== ============================================================

So the time-out kinds come (rel_max + 1) P + 1, idle x P + 1 and tmo x P + 1
clocks after the conditioned edge that began the level, exactly: 10,301,
5,001 and 1,250,001 clocks for a DHT22's defaults. A reading with an
earlier enabled condition has already hit (section 5.1): D2 concerns the
value and checksum triggers of readings without one.

6. Records
==========

6.1 Layout
----------

A reading is one **item** of two 64-bit records (``doc/spec.rst`` 7.5,
ITEM_MAX = 2): the head, then the data record, pushed in consecutive
cycles, ``push_len`` 2 with the head. Bits 55, 56, 60:58 and 63 are the
common fields at the shared positions; the buffer writes ``lost`` and
``lost_count`` on the head and 0 on the data record.

Head (``oh_head_t``):

======= ============ ===========================================================
bits    field        meaning
======= ============ ===========================================================
39:0    timestamp    ``ts_rd``: the host start's falling edge at the pin, clock
                     count since arm modulo 2^40 (section 4.5)
42:40   channel      channel number
43      fmt          format the reading was decoded with (0 DHT22, 1 DHT11)
44      cks_err      checksum wrong (40 bits received)
45      no_resp      no sensor response
46      win_err      some pulse out of its window
47      cut          cut short: the line idled before 40 bits
48      tmo          the line was low for ``tmo`` us
54:49   count        bits received, 0..40
55      trigger      the reading's hit was part of a firing event
56      lost         one or more items were dropped just before this one
57      hit          the reading had an enabled condition (hit), fired or not
60:58   lost_count   items dropped before this one, saturating at 7
62:61   reserved     0
63      item_cont    1: the data record follows
======= ============ ===========================================================

Data record (``oh_data_t``):

======= ============ ===========================================================
bits    field        meaning
======= ============ ===========================================================
39:0    raw          the 40 bits, bit 39 the first received (B0's MSB); bits
                     not received are 0
42:40   err_phase    phase of the first window error (``oh_phase_e``), 0 if
                     none
48:43   err_bit      k at the first window error, 0 if none
54:49   reserved     0
55      trigger      0
56      lost         0 (the buffer writes 0)
57      reserved     0
60:58   lost_count   0 (the buffer writes 0)
62:61   reserved     0
63      item_cont    0: the item's last record
======= ============ ===========================================================

The decoded values are rebuilt from ``raw`` and ``fmt`` by the formulas of
section 4.4; the record does not repeat them.

7. Packer (``oh_rec_pack``)
===========================

7.1 Rules
---------

The packer takes the channels' held readings, one at a time, and pushes each
as an item of two records. Flops (reset): ``cnt`` (2 bits, 0: records of the
current item still to push), ``head``, ``data`` (64 bits each, 0), ``capt``
(0), ``last`` (ceil(log2 N_CH) bits, at least 1; reset N_CH - 1: the
channel granted last). Per cycle::

    free     = cnt <= 1                          nothing left, or the last push now
    grant    = the first c in last+1, last+2, ..., last+N_CH (mod N_CH)
               with valid[c], if free and any valid
    ready[c] = (c == grant)
    push     = cnt != 0
    push_rec = cnt == 2 ? head : data
    push_len = 2                                 read by the buffer with the head only
    push_capt = push & capt

    on a grant:   head, data <= the records of reading[grant] (channel = grant),
                  capt <= reading[grant].capt, cnt <= 2, last <= grant
    otherwise:    cnt <= push ? cnt - 1 : cnt

So a granted reading's head is pushed in the cycle after its grant and its
data record in the cycle after that, in which the next grant can come: items
go back to back, one every two cycles.

7.2 Order
---------

Each channel's readings reach the packer in their order (one held reading
per channel, a new one only after the previous one was granted), and the
packer pushes items in grant order, so **per channel the items are in
reading order, hence timestamp order** (section 4.5), and the buffer keeps
push order. Across channels the order is the round-robin grant order: a
channel's reading is pushed at most 2 N_CH cycles after its end cycle, but
readings of different lengths end in an order unrelated to their starts, so
memory is **not** in timestamp order across channels; a reader sorts by
``timestamp`` after taking ``channel`` into account.

7.3 Why nothing is lost
-----------------------

* A reading ends at least L + 1 cycles after the previous reading of its
  channel ended: after an end the next reading needs a fall (at the earliest
  in the next cycle) and then either an edge (the level lasts at least L
  cycles, section 3.2) or a timer row (at least 1 us = P = L cycles).
* With round-robin each other channel is granted at most once before a
  waiting channel, and a grant comes every second cycle at the latest while
  any channel waits: a reading held at the end of its end cycle x is granted
  by cycle x + 2 N_CH (the packer may be one cycle into another item at
  x + 1).
* 2 N_CH <= 16 < L + 1 = 21 at N_CH = 8 and the smallest legal CLK_PER_US,
  20. So a held reading is always granted before its channel can end the
  next one, and the packer never holds more than one item: nothing is lost
  before the buffer (asserted in the reader and the packer). Losses in the
  buffer (a full buffer after the trigger) drop whole items and are counted
  by ``lost``, ``lost_count`` and ``ovf_o`` as ``doc/spec.rst`` 7.1 and 7.5
  state.

8. Capture path (shared units)
==============================

``ot_capture_path`` with N_HIT = N_CH, ITEM_MAX = 2 and the top's
PRE_DEPTH, BURST_LEN, MAX_OUTSTANDING, AW_ID, AW_CACHE, AW_PROT and AXI
types. Connections:

=============================== ===============================================
capture path input              driven by
=============================== ===============================================
``arm_i``                       top ``arm_i``
``hit_i[c]``                    reader c's ``hit_o``
``inflight_i[c]``               reader c's ``inflight_o``
``push_i``, ``push_rec_i``,     packer ``push_o``, ``push_rec_o``,
``push_len_i``, ``push_capt_i`` ``push_len_o``, ``push_capt_o``
``glb_cfg_i``                   shadow ``glb_cfg_o`` (pending copy's ``glb``)
``axi_rsp_i``                   top ``axi_rsp_i``
=============================== ===============================================

Its ``ts_o``, ``arm_start_o``, ``capture_o`` and ``fire_o`` go to every
reader; ``ts_clear_o`` is not used by the DHT units (the readers' own window
and their discard of a held reading at ``arm_start``, section 4.5, replace
it), but its window is what keeps an item granted in the arm cycle or before
out of the buffer: the buffer stores nothing while ``ts_clear`` is high
(``doc/spec.rst`` 7.3), and such an item's two pushes fall in it. Its other
outputs are the top's ports of the same names. The pre-trigger retention,
the n-th event, the post-trigger count (which counts items), the trigger
item and address, the flush after a disarm, drops with
``lost``, and AXI errors behave as in odeon-trig, with one item per reading.

9. Bad input
============

================================ ========================================== =============
input                            behaviour: record, flag                    where
================================ ========================================== =============
pulse outside its window         reading goes on; ``win_err``, first one    reader
                                 named by ``err_phase``, ``err_bit``;
                                 win trigger at the edge
bit high between ``hi_max`` and  a 1 with ``win_err``                       reader
``idle``
no sensor response, or a         one record, ``no_resp``, count 0; then     reader
response later than ``rel_max``  nothing until the line has idled
                                 (section 4.3)
sensor stops mid-reading (line   one record, ``cut``, count = bits          reader
released)                        received
line held low (any low state,    one record, ``tmo``, then nothing until    reader
also a stuck-low line)           the line is high ``idle`` us
lone low pulse on an idle line   one record: start out of window,           reader
of at least 1 us                 ``no_resp``; then as no response
glitch of at most 976 ns         removed: no reading started, no bit        filter
                                 changed (section 3.3)
two glitches closer than L       may pass as one pulse                      filter
samples
checksum wrong                   record with ``cks_err``; values still      reader
                                 decoded; cks trigger
DHT11 decimal byte above 9       taken by 10 x integral + decimal           decoder
``min`` above ``max`` in a       every pulse of that kind out of its        reader
window                           window
enable with the line low or a    WAIT_IDLE: nothing until the line is high  reader
reading running                  ``idle`` us
arm during a reading             the reading is stale: no record, no hit    reader
arm with a reading held for the  discarded: no record in either capture     reader,
packer, or granted in the arm                                               buffer
cycle or before
DHT11 host start longer than     start out of window (``win_err``); from    reader
``start_max``                    ``tmo`` a timeout (section 1.4)
several channels ending at once  round-robin, nothing lost (section 7.3)    packer
memory backpressure, AXI         as ``doc/spec.rst`` section 9              shared units
errors, short ring, too few
events
reset in operation               every unit returns to its reset state      all
================================ ========================================== =============

No assertion fires on any of these inputs.

10. Invariants
==============

Each is a concurrent assertion (``OT_ASSERT``) in the unit named, checked in
every simulation:

* A channel's settings change only at its idle point: the active copy
  moves only in the cycle after its idle input was high,
  ``a_active_moves_at_idle`` (shadow); ``a_change_at_idle`` (reader).
* The active copy holds clamped values only (no window field 0):
  ``a_active_legal`` (shadow); with no apply pending it equals the clamped
  channel part of the latest apply, ``a_active_settled``, and an adoption
  loads that part, ``a_adopt_takes_latest`` (shadow).
* ``k == 40`` in END_LO, ``k <= 39`` in BIT_LO and BIT_HI, 0 in START to
  RESP_HI, never above 40 (``k`` keeps its value outside a reading):
  ``a_bit_count`` (reader).
* A held reading is never overwritten before its grant: ``a_no_overrun``
  (reader); ``ready`` only to a valid reading, ``a_ready_only_valid``
  (reader); each grant is followed by exactly its head and data record in
  the next two cycles, with the granted reading's fields and channel, and
  no grant in the head's cycle: ``a_item_content`` (packer); a valid reading
  is granted within 2 N_CH cycles: ``a_grant_bound`` (packer).
* A reading gives at most one hit, never a stale one, and a stale reading
  gives no record (staleness from a reference count of the cycles since the
  arm): ``a_one_hit``, ``a_no_stale_out`` (reader); the held ``hit``,
  ``trigger`` and ``capt`` bits are those of the reading's own hit, fire and
  capture cycles: ``a_held_flags_ref`` (reader).
* Every reading ends exactly once, and the reader is in a reading state
  exactly between a start and its end: ``a_reading_bracketed`` (reader).
* A captured reading stays in flight until its grant or an arm:
  ``a_inflight_until_grant`` (reader).
* The value compares equal a sign-extended subtraction of the registered
  value and the threshold: ``a_cmp_ref`` (decoder).
* ``cks_err`` only with 40 bits; ``no_resp``, ``cut``, ``tmo`` exclude each
  other; a complete reading has 40 bits: ``a_flags_legal`` (reader and
  packer, on the held reading and the head).
* Items: every head has ``item_cont`` 1 and ``push_len`` 2 and is followed in
  the next cycle by its data record with ``item_cont`` 0 and ``trigger`` 0:
  ``a_item_framing`` (packer).
* **Timestamp order**: per channel, every head the buffer can store
  (pushed while capturing, outside the clear window) has a timestamp
  strictly after the previous such head of that channel in the same capture
  (modulo 2^40, a step below 2^39): ``a_ts_order`` (packer); per channel the
  start cycles of kept readings strictly increase in one time base:
  ``a_rd_ts_order`` (reader). Each check counts the cycles since its
  reference and drops the reference once 2^38 cycles have passed, so two
  legal readings further apart (the modulo-2^40 step is then ambiguous)
  never fire it.
* The trigger bit only on a reading whose hit was part of a firing event, and
  ``trig_o`` rises only one clock after a hit: ``a_trigger_fires`` (reader),
  ``a_trig_after_hit`` (top).

No formal proofs of the DHT units exist yet (``make formal`` does not cover
this block).

11. Targets and how they are measured
=====================================

The tests named below are in the repository but not yet in ``make test``:
their benches are too slow for CI (README, known issues), so these targets
are not measured by the suite.

The tests are cocotb on Verilator (``tests/dht/``),
with a Python model written from this document (``tests/model/dht_model.py``)
predicting every record and trigger cycle. Targets are measured at
CLK_PER_US = 50.

======= ======================================================= =====================
target  figure (the requirement's)                              measured by
======= ======================================================= =====================
D1      zero reading errors (every item in memory equal to the  top-level test, N_CH
        model's and to the bits the sensor model sent, no flag  = 4, all channels
        set) over 2,000 random readings per channel and per     running at once, one
        format, every pulse of section 4.2 at random within     run per format
        the data sheet's tolerance and at both of its extremes, (``make test``)
        all channels running at once
D2      ``trig_o`` rises no more than 3 clocks after the        top-level test against
        last-bit cycle (section 5.2) for value and checksum     the model's last-bit
        triggers, the same for every channel, format and        cycle, every channel,
        trigger kind; the time-out kinds as section 5.2         format and kind
        states                                                  (``make test``)
D3      pulses shorter than the filter's limit (976 ns, section top-level test with a
        3.3) never start a reading and never change a bit       glitch injector,
                                                                glitches at random,
                                                                at least 2L apart,
                                                                also next to edges
                                                                (``make test``)
clock   50 MHz on sky130hd, slow and fast corners               ``flow/dht``:
                                                                ``make synth
                                                                BLOCK=dht``,
                                                                ``make pnr
                                                                BLOCK=dht``
======= ======================================================= =====================

D2 is met by construction at 1 clock (section 5.2).

12. Unit interfaces
===================

These port lists are binding: units and their tests are written from them.
``oh_ch_cfg_t``, ``oh_cfg_t``, ``oh_reading_t``, ``oh_cmp_t``, ``oh_head_t``,
``oh_data_t`` are from ``oh_pkg``; ``glb_cfg_t``, ``rec_t`` from ``ot_pkg``.
Every unit also has ``clk_i`` and ``rst_ni``. Widths in brackets; one bit
where none is given. ``cfg_i`` of a channel unit is its active, clamped copy.

``oh_line_filter #(LEN = 50)``
  in ``line_i`` (synchronized); out ``line_o`` (conditioned, from a flop).
  LEN is 1..63.

``oh_pulse_timer #(CLK_PER_US = 50)``
  in ``line_i`` (conditioned); out ``fall_o``, ``rise_o`` (combinational),
  ``us_o[16]`` (from a flop), section 4.1.

``oh_value_dec``
  in ``cfg_i`` (``oh_ch_cfg_t``: ``fmt`` and the four value thresholds),
  ``raw_i[40]`` (the reader's ``raw``); out ``hum_o[17]``, ``temp_o[17]``
  (signed), ``sum_o[8]``, ``cmp_o`` (``oh_cmp_t``: ``temp_lo``, ``temp_hi``,
  ``hum_lo``, ``hum_hi``), all from flops, section 4.4.

``oh_reader #(CLK_PER_US = 50)``
  in ``line_i`` (conditioned), ``fall_i``, ``rise_i``, ``us_i[16]`` (the
  timer's), ``cfg_i``, ``change_i`` (the shadow's ``change_o[c]``),
  ``sum_i[8]``, ``cmp_i`` (the decoder's), ``ts_i[40]``, ``arm_start_i``,
  ``capture_i``, ``fire_i`` (the controller's), ``ready_i`` (the packer's
  ``ready_o[c]``); out ``idle_o``, ``raw_o[40]``, ``hit_o`` (combinational),
  ``inflight_o``, ``valid_o``, ``rd_o`` (``oh_reading_t``, the held reading,
  from flops), sections 4.3 to 5.1.

``oh_cfg_shadow #(N_CH = 4, type cfg_t = oh_pkg::oh_cfg_t)``
  in ``cfg_i`` (``cfg_t``), ``apply_i``, ``idle_i[N_CH]``; out
  ``pend_o[N_CH]``, ``adopt_o[N_CH]``, ``change_o[N_CH]``, ``ch_cfg_o``
  (``oh_ch_cfg_t [N_CH-1:0]``, active, clamped; reset ``OhChCfgReset``
  clamped), ``glb_cfg_o`` (``glb_cfg_t``, the pending copy's ``glb``; reset
  ``GlbCfgReset``), section 2.

``oh_rec_pack #(N_CH = 4)``
  in ``valid_i[N_CH]``, ``rd_i`` (``oh_reading_t [N_CH-1:0]``), ``capture_i``
  (for the order check); out ``ready_o[N_CH]``, ``push_o``, ``push_rec_o``
  (``rec_t``, lost fields 0), ``push_len_o[3]``, ``push_capt_o``, section 7.

``odeon_dht #(N_CH, CLK_PER_US, PRE_DEPTH, BURST_LEN, MAX_OUTSTANDING, AW_ID, AW_CACHE, AW_PROT, type cfg_t, type axi_req_t, type axi_rsp_t)``
  the ports of section 1.2.

Shared units: as ``doc/spec.rst`` section 12.

13. Test plan
=============

Unit tests run each DHT unit alone against a Python model written from this
document; top-level tests run ``odeon_dht`` with a sensor-and-host driver
written for this block (each pulse of section 4.2 drawn at random within the
data sheet's tolerance or at its extremes, bad pulses, glitches, stuck and
released lines, per channel and all channels at once), cocotbext-axi's
AxiRam as memory (random ready stalls, injected SLVERR and DECERR), and an
independent decoder of the driver's own bits as a check of the items in
memory. Every random test has a fixed, named seed. Builds use random initial
state and assertions on.

=============================== ========================================================
cover point                     meaning
=============================== ========================================================
cp_filter_pulse_limit           a pulse of L - 1 samples removed, L passes
cp_filter_edge_glitch           a glitch right after an edge delays it by at most
                                2L - 2; before an edge it moves nothing
cp_timer_us                     ``us`` floor of the level's cycles / P, saturating
cp_read_dht22                   complete DHT22 readings, zero errors
cp_read_dht11                   complete DHT11 readings, zero errors
cp_read_extremes                every pulse at its data-sheet minimum and maximum
cp_win_each_phase               a pulse out of its window in each of the 7 phases,
                                below min and above max; first error named
cp_bit_threshold                bit highs at thr - 1 and thr us
cp_hi_between_max_idle          a bit high between hi_max and idle: 1 with win_err
cp_no_resp                      no response: line high rel_max + 1 us after the start
cp_no_resp_late                 a response after rel_max (and a DHT11 at Tgo 60 us, a
                                legal reading): one no_resp record, nothing more
                                until the line idles
cp_cut_each_count               cut short after 0, 1, 20 and 39 bits
cp_tmo_each_low                 timeout in START, RESP_LO, BIT_LO and END_LO; one record
cp_tmo_wait_idle                after a timeout nothing until the line is idle
cp_lone_pulse                   a lone low pulse gives one record
cp_cks_err                      checksum error recorded and triggered
cp_dht22_negative               DHT22 temperature below zero, compares signed
cp_val_thresholds               each of hum_hi, hum_lo, temp_hi, temp_lo hits; just
                                at the threshold it does not
cp_one_hit_per_reading          a reading with several conditions hits once
cp_trig_each_kind               every trigger enable alone fires on its condition
cp_edge_vs_timer                an edge in the cycle the timer limit is reached
cp_cfg_apply_in_reading         apply during a reading adopts at its end
cp_cfg_apply_same               unchanged part adopted at once, reading untouched
cp_cfg_default_windows          window fields 0 take the format's defaults
cp_cfg_disable_enable           disable waits for idle; enable goes to WAIT_IDLE
cp_reading_across_arm           a reading started before or in the arm window is
                                dropped; one started after is kept
cp_held_across_arm              a reading held for the packer at the arm, and one
                                granted in the arm cycle, in neither capture
cp_dht11_long_start             a DHT11 host start of 60 ms decodes clean; longer ones
                                give win_err, from tmo a timeout
cp_capt_hit_disarm              a reading whose hit fired, disarmed before its end,
                                is in memory
cp_packer_all_channels          all N_CH channels ending in one cycle: round-robin,
                                nothing lost
cp_packer_back_to_back          a grant in the cycle of the previous item's last push
cp_ts_order                     per-channel timestamps strictly increasing in memory
cp_ts_wrap                      readings on both sides of the 2^40 wrap
cp_d1_readings                  2,000 random readings per channel and format, zero
                                errors (D1)
cp_d2_latency                   trig_o one clock after the last-bit cycle, every
                                channel, format and kind (D2)
cp_d3_glitches                  glitches under the limit never start a reading or
                                change a bit (D3)
cp_capture_path                 pre-trigger depth, post_count in items, trig_count,
                                trigger address, flush after a disarm
cp_ring_full_drop               whole items dropped, lost and lost_count on the head
cp_axi_err_halt                 SLVERR and DECERR halt at a burst boundary
cp_reset_in_operation           reset during readings and bursts
cp_n_ch_1_8                     N_CH 1 and 8
=============================== ========================================================
