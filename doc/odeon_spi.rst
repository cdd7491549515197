=====================================================
odeon-spi: SPI decode, trigger and capture front end
=====================================================

.. contents::
   :local:
   :depth: 2

1. Overview
===========

odeon-spi is the SPI companion of odeon-trig (``doc/spec.rst``) for the same
bench logic analyzer, a block of its own with its own top, file list, tests
and flow settings. It watches one SPI bus on four raw asynchronous lines
(``sclk_i``, ``cs_ni``, ``mosi_i``, ``miso_i``), decodes every word on MOSI and
MISO, raises ``trig_o`` a fixed one clock after the sampling edge of the last
bit of a word that matches a masked word sequence (or is the n-th word of a
transfer, or a partial word), and writes one 64-bit timestamped record per
word and line to instrument memory through an AXI4 write master. One clock,
``clk_i``, 50 MHz; one active-low asynchronous reset.

The capture path is odeon-trig's, used unchanged through its ports: the
synchronizer and RAM wrappers, and the shared capture path
``ot_capture_path`` with N_HIT = 1 hit input, which holds the capture buffer
``ot_rec_ring``, the capture controller ``ot_capture_ctrl`` and the AXI4
writer ``ot_axi_writer`` and their wiring (``doc/spec.rst`` sections 7 and 8
apply word for word; where this document says "the controller", "the buffer"
or "the writer" it means those units).
The shared units are in ``rtl/common/``; everything SPI-specific is in
``rtl/spi/`` with the prefix ``os_``.

::

  sclk_i, cs_ni,    ot_sync_2ff    4 x os_line_filter     os_decoder
  mosi_i, miso_i -> (WIDTH 4) ---> (length L, 0 = off) -> edges, CS, bit count,
                                                          word count, stray edges,
                                                          timestamp, arm window
                                                            | bit, idx     | word events
                                              +-------------+------+       |
                                              v                    v       v
                                        os_lane (MOSI)      os_lane (MISO) |
                                        data, running       data, running  |
                                        element match       element match  |
                                              |  match[4]          |       |
                                              +--------+-----------+       |
                                                       v                   |
                                                 os_trig_match <-----------+
                                                  | hit    | trigger bit
             cfg_i, cfg_apply_i                   |        v           .......................
                   |                              |    os_rec_pack -----> ot_rec_ring        :
                   |                              |    (word -> 1 or 2 :   (ot_ram_1r1w)     :
                   v                              |     records)       :      |              :
             os_cfg_shadow              ..........v.....................      |              :
             (pending copy; bus part    : ot_capture_ctrl <--------------> ot_axi_writer     :
              adopted at an idle point; : trig_o, busy_o,               axi_req_o/axi_rsp_i, :
              global part taken at arm) : done_o, 40-bit time base      wr_ptr_o, bus_err_o, :
                                        :                               wrap_o, trig_addr_o  :
                                        :.................... ot_capture_path (N_HIT = 1) ....:

``odeon_spi`` is the top: the units above, the buffer, controller and writer
through ``ot_capture_path``, wiring only. Every unit is one
module in one file; ``os_pkg`` holds the SPI types, defaults and record field
positions; the shared types (``glb_cfg_t``, ``rec_t``, AXI structs,
``cap_state_e``) come from ``ot_pkg``.

1.1 Parameters
--------------

=============== ======= ================= ==========================================
parameter       default legal             meaning
=============== ======= ================= ==========================================
PRE_DEPTH       32      2..32, a power    pre-trigger records kept; buffer is
                        of two            2 x PRE_DEPTH x 64 bits, at most 4,096;
                                          at least 2, as a word is an item of
                                          two records (``doc/spec.rst`` 7.5)
BURST_LEN       16      1..PRE_DEPTH      beats in a full AXI burst
MAX_OUTSTANDING 2       1..2              AXI write bursts awaiting a response
AW_ID           0       4 bits            AWID of every burst
AW_CACHE        0011    4 bits            AWCACHE
AW_PROT         000     3 bits            AWPROT
cfg_t           os_pkg  struct            configuration type ``os_cfg_t``
                                          (``bus`` of ``os_bus_cfg_t``, ``glb``
                                          of ``ot_pkg::glb_cfg_t``)
axi_req_t,      ot_pkg  struct            AXI4 write request and response types
axi_rsp_t
=============== ======= ================= ==========================================

The top checks these at elaboration and stops on an illegal set (PRE_DEPTH,
BURST_LEN and MAX_OUTSTANDING through its ``ot_capture_path``, ``doc/spec.rst``
section 7.4). The meanings are those of ``doc/spec.rst`` section 1.1.

1.2 Top-level ports
-------------------

================= ===== ============== =============================================
port              dir   type           meaning
================= ===== ============== =============================================
clk_i             in    logic          50 MHz clock
rst_ni            in    logic          asynchronous assert, synchronous release
sclk_i            in    logic          raw, unsynchronized SPI clock
cs_ni             in    logic          raw chip select; active low by default,
                                       polarity is the setting ``cs_pol``
mosi_i            in    logic          raw MOSI
miso_i            in    logic          raw MISO
cfg_i             in    cfg_t          configuration, sampled on ``cfg_apply_i``
cfg_apply_i       in    logic          one-clock request to take ``cfg_i``
arm_i             in    logic          level: high = capture armed
trig_o            out   logic          trigger output, from a flop
axi_req_o         out   axi_req_t      AW, W, B-ready; every field from a flop
axi_rsp_i         in    axi_rsp_t      AW-ready, W-ready, B channel
wr_ptr_o          out   [31:0]         byte address after the last acknowledged
                                       burst
ovf_o             out   logic          sticky: a record was dropped (buffer full)
bus_err_o         out   logic          sticky: SLVERR or DECERR seen
busy_o            out   logic          capture armed, flushing or bursts in flight
wrap_o            out   logic          sticky: the memory ring has wrapped
done_o            out   logic          sticky: the capture stopped on its
                                       ``post_count`` and its flush ended
trig_addr_o       out   [31:0]         byte address of the trigger record
trig_addr_valid_o out   logic          ``trig_addr_o`` holds (its burst was
                                       acknowledged OKAY)
stray_cnt_o       out   [15:0]         clock edges seen outside a transfer
                                       (stray edges: chip select inactive, the
                                       release cycle, or chip select active
                                       with no transfer running) since the last
                                       arm (or reset), saturating at 65,535
                                       (section 4.5)
================= ===== ============== =============================================

``trig_o`` to ``trig_addr_valid_o`` have exactly the meanings of the
odeon-trig ports of the same names (``doc/spec.rst`` sections 1.2, 5.3, 7, 8):
they come from the same units. ``cfg_i``, ``cfg_apply_i`` and ``arm_i`` are
synchronous to ``clk_i``. Sticky flags, ``stray_cnt_o`` and the pending
stray flag (section 4.5) clear when an arm takes effect.

1.3 Conventions
---------------

As in ``doc/spec.rst`` 1.3: every unit is registered, a "cycle" is one
``clk_i`` period, a value "in cycle n" is what a flop holds between rising
edges n and n+1, and every rule below is stated per cycle so that a
cycle-based model reproduces the RTL bit for bit. T is the ``clk_i`` period
(20 ns). "The conditioned lines" ``sclk``, ``cs``, ``mosi``, ``miso`` are the
filter outputs (section 3); with the filter off they are the synchronizer
outputs themselves. The sampling and launch edges are the SPI terms: data is
sampled on the sampling edge and changed on the launch edge.

1.4 Integration rules
---------------------

* ``rst_ni``, ``cfg_i``, ``cfg_apply_i``, ``arm_i``, the AXI slave, the
  ring base and size and the 2^40 time base: as ``doc/spec.rst`` 1.4.
* The four bus lines are asynchronous. An unused ``miso_i`` is tied to a
  constant. A transfer starts only on an assertion edge of chip select
  (section 4.2), so a bus without chip select cannot be decoded: ``cs_ni``
  must be the bus's own chip select, never tied to its active level.
* The bus meets the timing of section 8 for error-free decoding: SCLK phases,
  clock-to-data skew, chip-select setup, hold and inactive time.

2. Configuration
================

``os_cfg_t`` is ``{bus, glb}``: ``bus`` is ``os_bus_cfg_t`` (below), ``glb``
is ``ot_pkg::glb_cfg_t``, exactly odeon-trig's global part (``doc/spec.rst``
2.2: ring base and size, pre-trigger depth, trigger mode, flush timeout,
post-trigger count, trigger count, and whatever that type holds), used by
the shared units only.

2.1 Bus fields (``os_bus_cfg_t``)
---------------------------------

Declared in this order in ``os_pkg`` (first field = most significant bits of
the packed struct).

=============== ======= ========= ==================================================
field           width   reset     meaning and out-of-range handling
=============== ======= ========= ==================================================
enable          1       0         0: decoder held idle: no words, no records, no
                                  triggers, no stray count
mode            2       0         SPI mode: bit 1 CPOL, bit 0 CPHA. Sampling edge
                                  of ``sclk``: rising in modes 0 and 3, falling in
                                  modes 1 and 2
cs_pol          1       0         0: chip select active low, 1: active high
lsb_first       1       0         0: MSB first, 1: LSB first
width           5       8         word width 4..16; below 4 reads as 4, above 16
                                  as 16
filter_len      4       0         line filter length L in clocks, 0: off
                                  (section 3.2); one setting for all four lines
rec_lines       2       BOTH      records per word: 0 BOTH (MOSI then MISO),
                                  1 MOSI only, 2 MISO only; 3 reads as BOTH
pat_len         3       0         0..4 words in the pattern sequence, 0: no
                                  pattern trigger; 5..7 read as 4
pat_mosi[0..3]  4 x 16  0         MOSI pattern words, [0] first in time
mask_mosi[0..3] 4 x 16  0         1 = compare this MOSI bit
pat_miso[0..3]  4 x 16  0         MISO pattern words, [0] first in time
mask_miso[0..3] 4 x 16  0         1 = compare this MISO bit
trig_partial_en 1       0         a partial word fires a trigger
trig_word_n     8       0         the n-th full word of a transfer fires a
                                  trigger (n = 1..255), 0: off
=============== ======= ========= ==================================================

Pattern element i is a pair (MOSI word, MISO word), each under its own mask:
a pattern "on MOSI" has MISO masks 0, "on MISO" has MOSI masks 0, "on both
together" has both. Mask and pattern bits at and above ``width`` are never
compared.

**Clamp.** Applied when the bus part is adopted, so the active copy holds
legal values only: ``width`` mapped into 4..16, ``pat_len`` 5..7 to 4,
``rec_lines`` 3 to 0; every other field copied as it is (pattern and mask
bits at and above ``width`` included).

2.2 When a change takes effect
------------------------------

``cfg_apply_i`` high in cycle *a* copies all of ``cfg_i`` into the pending
copy of ``os_cfg_shadow`` at the end of cycle *a* and sets the pending flag
``pend``. A later apply before adoption replaces the pending copy (the latest
apply wins); an apply in an adoption cycle leaves the flag set.

The bus part is **adopted** with a change only at an idle point (no
transfer in progress and no line change inside a filter); an adoption that
changes nothing (``same``, below) comes in any state. The decoder is at its
idle point (``dec_idle``) in a cycle in which it is disabled, or it is in
IDLE and no transfer starts in this cycle (section 4.2); chip select may be
active there (disabled, or IDLE waiting for an assertion edge). A line
filter **holds** a change in a cycle in which its synchronized line differs
from its output (section 3.2); a filter of length 0 holds nothing. That is
enough: outside a transfer the decoder holds no bits and no words (``k`` and
``wnum`` are 0, the lanes are clear, the trigger history is empty), a
transfer starts only on an assertion edge judged under the settings of its
own cycle, and every line change passes its filter under the one length it
entered with, so every transfer is decoded from its start cycle to its
release cycle under one set of settings, the lines keep their relative
timing, and no word is split between two. An apply that changes the
settings waits for a cycle in which no line has changed within the last
``filter_len`` cycles (on a bus busy with another device's traffic, the next
pause)::

    dec_idle = !enable | (state == IDLE & !start)
    holds    = sync != line_o on any of the four lines
    idle     = dec_idle & !holds
    same   = clamp(pending.bus) == active bus copy, every field and bit
    adopt  = pend & (idle | same)      the flag clears at the end of the cycle
    change = adopt & !same             the active copy loads clamp(pending.bus)

The new settings are used from the cycle after ``change``. A transfer in
progress finishes under the old settings; an idle decoder with no change
inside a filter runs on the new settings from cycle *a+2*. A changing
adoption clears the decoder's word state and the trigger history (they are
already clear in IDLE, so nothing is lost). An unchanged adoption (``same``) happens in any state and touches
nothing but the flag, so an apply that changes only the global part never
disturbs a transfer.

Because a transfer starts only on an assertion edge of ``cs`` judged under
the settings of the current cycle (section 4.2), a change of ``cs_pol`` on a
steady line starts no transfer. A length never changes while a change is
inside a filter, so the delay of every line change is the one length it
passed under. The timestamp correction (section 4.4) takes the shorter of
the length of the first-bit cycle and the length of the cycle before it,
which is the least delay the filter can have given the edge shown in that
cycle, whatever the lengths were. So a timestamp is never before its edge,
and it is exact for an edge that passed the filter at its first try.
Timestamps stay in order for every input (section 4.4), and whether a word
is kept across an arm follows its timestamp.

The global part is taken from the pending copy when an arm takes effect
(``doc/spec.rst`` 7.2) and held until the next one.

3. Line conditioning
====================

3.1 Synchronizer (``ot_sync_2ff``)
----------------------------------

One ``ot_sync_2ff`` of WIDTH 4 (bit 0 ``sclk_i``, 1 ``cs_ni``, 2 ``mosi_i``,
3 ``miso_i``), all flops reset to 1. The synchronized value in cycle n is the
line as sampled by rising edge n - 1 (the edge that ends cycle n - 2): the
first flop samples the line at rising edge n - 1, the second copies it at
rising edge n. A line change first sampled at the end of cycle s therefore
shows on the synchronized line in cycle s + 2 (``TsSyncLatency`` = 2).
Nothing else reads the raw lines.

3.2 Line filter (``os_line_filter``), one per line
--------------------------------------------------

``out`` (reset 1) and ``cnt`` (4 bits, reset 0). With L = ``filter_len`` of
the active copy, per cycle, with ``sync`` the synchronized line::

    L == 0:   line_o = sync;  out <= sync;  cnt <= 0
    L >= 1:   line_o = out
              if sync == out:        cnt <= 0
              elif cnt >= L - 1:     out <= sync; cnt <= 0
              else:                  cnt <= cnt + 1

So with L >= 1 a new level passes once it has been seen on L consecutive
cycles, and then shows exactly L cycles after it first appeared on ``sync``;
both edges of an accepted pulse are delayed alike, so an accepted pulse keeps
its width. A pulse of fewer than L cycles on ``sync`` never reaches
``line_o``. L = 1 removes nothing and only delays by one cycle; L = 2 is the
shortest filter that removes a one-sample spike. The four lines share L, so
their relative timing is unchanged by the filter. Whatever the length
history, an output edge comes at least min(L, L of the cycle before) cycles
after the previous output edge (the timestamp correction rests on this,
section 4.4).

4. Decoder (``os_decoder``) and lanes (``os_lane``)
===================================================

4.1 Edges and chip select
-------------------------

The decoder keeps ``sclk_prev`` and ``cs_prev`` (flops of the conditioned
``sclk`` and ``cs``, updated every cycle, reset 1). Per cycle, under the
active settings::

    edge     = sclk != sclk_prev
    samp     = edge & (sclk == (mode == 0 | mode == 3))
    act      = (cs == cs_pol)
    act_prev = (cs_prev == cs_pol)

4.2 States and per-cycle rules
------------------------------

Two states, IDLE (reset) and ACTIVE (in a transfer). ``k`` (``bit_cnt``, 4
bits, reset 0) is the number of bits of the current word received so far,
``wnum`` (8 bits, reset 0) the number of full words completed in this
transfer, saturating at 255. W = ``width``.

::

    start     = enable & state == IDLE & act & !act_prev      CS assertion edge
    in_xfer   = start | (state == ACTIVE & act)
    release   = state == ACTIVE & !act                        CS release
    bit       = in_xfer & samp                                a bit is sampled
    full      = bit & (k == W - 1)                            word complete
    partial   = release & (k != 0)                            partial word
    word_clr  = full | release | change                       lanes clear
    xfer_clr  = release | change                              history clears

    state  <= start ? ACTIVE : release ? IDLE : state
    k      <= word_clr ? 0 : bit ? k + 1 : k
    wnum   <= xfer_clr ? 0 : full ? min(wnum + 1, 255) : wnum

* A transfer starts only on an assertion edge: an enabled decoder that finds
  chip select already active (after reset, enable or a polarity change) waits
  for a release and a new assertion; its clock edges meanwhile are stray
  (section 4.5). Edges in the start cycle are decoded.
* A transfer ends in the first cycle in which ``cs`` is inactive; edges in
  that cycle are not decoded (they are stray, section 4.5).
* ``change`` (section 2.2) comes only in IDLE, so it never meets ``start``.
  ``enable`` changes only by adoption, so ACTIVE is always enabled.
* Words longer than W continue as successive words: after ``full`` the next
  bit begins a new word in the same transfer.

4.3 Bit placement, lanes
------------------------

Bit k of a word (k = 0 first in time) is placed at index::

    idx = lsb_first ? k : W - 1 - k

so a full word's ``data`` is its numeric value. A partial word keeps its k
bits where they would be in a full word; the bits not received and the bits
at and above W are 0.

Each ``os_lane`` (one for MOSI, one for MISO) holds ``data`` (16 bits, reset
0) and ``run[0..3]`` (reset 1: the current word still matches pattern element
i in every bit so far). Per cycle, with ``line`` the conditioned data line::

    ok[i]    = !mask[i][idx] | (line == pat[i][idx])
    data_o   = bit ? data | (line << idx) : data       combinational
    match[i] = run[i] & (!bit | ok[i])                 combinational
    data    <= word_clr ? 0  : bit ? data_o  : data
    run     <= word_clr ? '1 : bit ? match   : run

``data_o`` and ``match`` in a cycle with ``full`` or ``partial`` are the
completed word and its match against each element. The data bit sampled is
the conditioned line in the same cycle as the sampling edge on the
conditioned ``sclk`` (section 8 derives the timing this needs).

4.4 Timestamp and the arm window
--------------------------------

A word's timestamp names the first sampling edge of the word. The decoder
keeps ``len_prev`` (4 bits, reset 0), the active ``filter_len`` of the
previous cycle, and in the cycle of the word's first bit (``bit & k == 0``)
latches the time base minus the correction C of that cycle::

    len_prev <= filter_len                           every cycle
    Lc        = min(filter_len, len_prev)            this cycle's lengths
    C         = TsSyncLatency + Lc = 2 + Lc
    ts_word  <= (ts - C) mod 2^40                    in a first-bit cycle

with ``ts`` the controller's time base. Lc is the least delay the filter can
have given the level it shows in this cycle (section 3.2): with
``filter_len`` 0 the synchronized line passes straight through (delay 0 or
more); otherwise the level shown was loaded at the end of the previous cycle,
either at once (length 0 there: delay at least 1) or after the synchronized
line had held it for at least that cycle's length. With ``filter_len``
unchanged Lc = L, and ``ts_word`` equals ``ts`` in the cycle at whose end
``sclk_i`` was first sampled at its new level, for an edge that passed the
filter on its first try. The record keeps bits 33:0 (section 6).

**Timestamp order.** The timestamps of consecutive words never decrease,
for every waveform on the lines and every configuration change (in the time
base, which counts from the arm and wraps at 2^40). Take a word whose first
bit shows in cycle t1 and the next word, whose first bit shows in cycle
t2 > t1, and let s2 be the cycle in which the level shown in t2 began on the
synchronized line ``sync``:

* the first word's timestamp is at most t1 - 2, since C >= 2;
* s2 >= t1: the conditioned line only takes a level that ``sync`` holds in
  this cycle or held in the cycle before, so while ``sync`` holds one level
  from t1 - 1 on, the line holds the level it shows in t1; the edge shown in
  t2 therefore comes from a level that began on ``sync`` in t1 or later;
* the next word's timestamp is at least s2 - 2, since its delay t2 - s2 is at
  least its Lc.

So ts_word(next) >= s2 - 2 >= t1 - 2 >= ts_word(first): order holds by
construction, with no comparison of timestamps. A timestamp is never early;
it is late only for an edge that bounced inside the filter (by the bounce),
since a length never changes while a change is inside a filter (section
2.2). The min() matters for the decoder on its own, whose length may change
in any cycle (the order proof of section 10.1 takes it so); its case is a
growth with the chip-select setup violated::

    cycle              X-1         X           X+1
    filter_len         1           15          15       adopted at the end of X-1
    len_prev           1           1           15
    cs, sclk (cond.)   inactive    assertion   ...      both passed the filter
                                   and first            under length 1 at the
                                   sampling edge        end of X-1
    C                  3           3           17       the edge's delay was 1

With the correction of the first-bit cycle's length alone (C = 17 in X) the
word's timestamp would be 14 clocks early, before the previous transfer's
last word.

**Words across an arm.** A capture keeps only words whose timestamp is not
before its arm: a word is kept when the corrected time of its first-bit
cycle (that cycle minus the C of that same cycle, the C used for its
timestamp) is after the arm cycle and no arm came during the word. With the
timestamp exact (no bounce of the first sampling edge inside the filter),
this is exactly "the first sampling edge was first sampled at the end of a
cycle after the arm cycle" (in the new time base); a late timestamp may keep
a word whose edge came just before the arm, never the reverse. The decoder counts the cycles since the
last arm in ``since_arm`` (5 bits, reset 31, saturating at 31; it never
compares with the 40-bit time base, which wraps)::

    since_arm <= arm_start ? 0 : min(since_arm + 1, 31)
    window     = arm_start | (since_arm < C)     C of this cycle, as for ts_word

In the cycle after the arm ``since_arm`` and ``ts`` are both 0 and they count
alike until ``since_arm`` saturates (31 is above the largest C, 17), so in a
first-bit cycle ``window`` is 1 exactly when the arm is in this cycle or
``ts - C`` would be negative (the corrected time is in or before the arm
cycle). With ``filter_len`` constant, ``window`` is the arm cycle and the C
cycles after it (with C = 2 this is the controller's ``ts_clear``). After
reset ``since_arm`` is 31: there is no window until the first arm. A flop
``stale`` marks the current word::

    word_stale = (bit & k == 0) ? window : (stale | arm_start)
    stale     <= word_clr ? 0 : (bit | k != 0) ? word_stale : stale

So a word is stale when ``window`` is set in its first-bit cycle, or when an
arm takes effect in any later cycle of the word up to and including its done
cycle. Only the first-bit cycle compares with C: C may still grow in the
cycle after a change (``len_prev`` follows one cycle later), so a later
comparison could mark a word stale whose timestamp is after the arm.

A word completing with ``word_stale`` set is **stale**: it gives no record
and no hit (so no trigger event). It still counts as a word of the bus: it
moves ``wnum``, the pattern history and the stray flag like any other word.

4.5 Stray clock edges
---------------------

A **stray edge** is a cycle with ``enable & edge & !in_xfer``: any ``sclk``
edge (either direction) outside a transfer. That is every edge while chip
select is inactive (in IDLE, and in the release cycle), and every edge while
chip select is active but no transfer runs (IDLE waiting for an assertion
edge: chip select already active at enable, after reset or after a polarity
change). An edge in the start cycle is in the transfer (decoded, not
stray); a disabled decoder sees no stray edges. Stray edges are not decoded,
so a transfer the decoder missed still leaves a trace. They are counted and
flagged:

* ``stray_cnt_o`` (16 bits, reset 0): ``+1`` per stray edge, saturating at
  65,535.
* ``stray_pend`` (flop, reset 0): set at the end of a cycle with a stray
  edge, else cleared at the end of the cycle of a done first word (a stray
  edge in a release cycle flags the next transfer). The first word of the next transfer that
  completes (section 4.6) carries ``stray = stray_pend`` (the value before
  its cycle) in its records.
* An arm clears both: in the cycle in which it takes effect
  (``arm_start``) both are 0 at its end, and a stray edge in that cycle is
  neither counted nor flagged. So a capture counts and flags only edges seen
  after its arm cycle::

    stray_cnt  <= arm_start ? 0 : min(stray_cnt + stray_edge, 65535)
    stray_pend <= !arm_start & (stray_edge | (stray_pend & !(done & sof)))

So the flag means "stray edges were seen after the arm and since the
previous transfer's first word, before this transfer's first word"; since
stray edges come only outside transfers, they were all seen before this
transfer's start cycle. A first word done in the arm cycle is stale
(section 4.4) and gives no record.

4.6 Word outputs
----------------

In a cycle with ``full`` or ``partial`` (a word is **done**), the decoder
gives, combinationally:

======== ==============================================================
output   value
======== ==============================================================
ts       ``ts_word`` (section 4.4)
count    bits received minus 1: ``W - 1`` for a full word, ``k - 1`` for a
         partial one (4 bits: 0..15 = 1..16 bits)
partial  the word is partial
sof      first word of its transfer: ``wnum == 0``
stray    ``stray_pend``
stale    ``word_stale``
valid    done & !stale: the packer takes the word
======== ==============================================================

5. Trigger (``os_trig_match``)
==============================

5.1 Conditions
--------------

With ``m[i] = match_mosi[i] & match_miso[i]`` (both lanes' running match of
the word completing now against element i) and Lp = ``pat_len`` (clamped),
the matcher keeps ``prog[0..2]`` (reset 0): ``prog[j]`` = the last j+1 full
words of this transfer matched elements 0..j, the newest one element j.

::

    pat_hit  = full & Lp != 0 & (Lp == 1 ? m[0] : prog[Lp-2] & m[Lp-1])
    nth_hit  = full & trig_word_n != 0 & wnum == trig_word_n - 1
    part_hit = partial & trig_partial_en
    hit      = (pat_hit | nth_hit | part_hit) & !word_stale
    trigger  = hit & fire                      the word's record bit 55

    prog <= xfer_clr ? 0 : full ? {prog[1] & m[2], prog[0] & m[1], m[0]} : prog

Occurrences may overlap (with pattern A A and words A A A, the second and
third words both hit). Patterns match full words only; a partial word never
moves the history. The history (``prog``, and the decoder's ``wnum``) clears
with ``xfer_clr``: at the end of the release cycle of every transfer, and at
the end of the cycle of a changing adoption (which comes only at an idle
point, section 2.2); nothing clears at the assertion edge, because the
history is already empty at every idle point, so a transfer starts with an
empty history. The lanes' ``data`` and ``run`` and the bit count ``k`` clear
with ``word_clr`` (after each full word, at release and at a changing
adoption). Words of different transfers are separate transactions, and a
sequence that spans a release would depend on what another master or device
did in between. ``hit`` goes to the controller's ``hit_i`` (N_CH = 1); the
controller gates it with ``capture``, counts events and fires exactly as in
``doc/spec.rst`` 5.3, and ``fire`` is its ``fire_o``.

5.2 Latency
-----------

The word-done cycle is the cycle in which the conditioned ``sclk`` shows the
sampling edge of the word's last bit (for a partial word: the cycle in which
the conditioned ``cs`` shows the release). ``hit`` is combinational in that
cycle, from flops and the conditioned lines; the controller registers
``trig_o``. So ``trig_o`` rises **exactly one clock after the word-done
cycle**, for every mode, width, bit order, pattern length, mask, the n-th
word and the partial word::

    clk        _|~|_|~|_|~|_|~|_|~|_
    sclk(sync) ___|~~~~~~~~~~~~~~~~~~     sampling edge of the last bit (mode 0)
    full, hit  ___|~~~|_____________      (combinational, same cycle)
    trig_o     _______|~~~~~~~~~~~~~      (LEVEL) or one cycle (PULSE)

With the filter off the conditioned ``sclk`` is the synchronized clock: one
clock after the sampling edge as seen on the synchronized clock, against the
requirement's limit of 3. With a filter of length L the conditioned line is L
cycles behind the synchronized one, so the delay from the synchronized edge is
1 + L clocks; from the filtered edge it stays 1, the same for every mode,
width and pattern. For L = 1 and L = 2 (2 and 3 clocks) the requirement's
limit of 3 clocks is met. **For L >= 3 the target is missed**: the delay from
the synchronized edge is 4 to 16 clocks (1 + L), above the requirement's 3
clocks (section 11). The filter delays the clock line by design, and the
word is not complete before its last sampling edge has passed the filter.

6. Records
==========

6.1 Layout
----------

64 bits, one AXI beat, little-endian in memory. Bits 55, 56, 60:58 and 63 are
the common fields at the positions of every block's records (``doc/spec.rst``
6.1 and 7.5): the shared buffer writes ``lost`` and ``lost_count`` and reads
``trigger`` and ``item_cont``, the writer reads ``trigger``.

======= ============ ===========================================================
bits    field        meaning
======= ============ ===========================================================
33:0    timestamp    ``ts_word`` bits 33:0: clock count of the word's first
                     sampling edge since arm, modulo 2^34 (section 4.4)
34      stray        stray clock edges came before this transfer (section 4.5)
50:35   data         the word, bits at index ``idx`` (section 4.3); unused 0
54:51   count        bits received minus 1 (full word: ``width - 1``)
55      trigger      the word's hit was part of a firing event; only in the
                     first record of the word
56      lost         one or more words were dropped just before this one
57      line         0 MOSI, 1 MISO
60:58   lost_count   words dropped before this one, saturating at 7
61      partial      chip select was released before the word was complete
62      sof          first word of its transfer
63      item_cont    1 on a word's MOSI record when its MISO record follows
                     (``rec_lines`` BOTH), else 0 (``doc/spec.rst`` 7.5)
======= ============ ===========================================================

A 40-bit timestamp does not fit beside 16 data bits, the SPI fields and the
common item bit, so the record keeps 34 bits: it wraps after 2^34 clocks
(344 s at 50 MHz). Records are in timestamp order (one bus, for every
input: section 4.4), and a reader recovers the full time by adding 2^34 each time a timestamp is smaller than
the previous one, which is exact while consecutive words are less than 2^34
clocks apart.

6.2 Packer (``os_rec_pack``)
----------------------------

The packer holds one word (``os_word_t``: ts, MOSI and MISO data, count,
partial, sof, stray, trigger) with its ``capt`` bit and a two-bit set of
records still to push, ``todo = {miso, mosi}``, all reset 0.

* In a cycle with ``word_valid``: at its end the word loads, ``capt`` loads
  the controller's ``capture`` of this cycle, and ``todo`` loads from the
  active ``rec_lines``: BOTH ``11``, MOSI ``01``, MISO ``10``.
* In a cycle with ``todo != 0``: ``push`` is 1 and the record of the lowest
  set bit (MOSI before MISO) is pushed; that bit clears at the end of the
  cycle (a ``word_valid`` in the same cycle reloads ``todo`` instead). A
  flop ``first`` (reset 0) sets when a word loads and clears at the end of a
  cycle with ``push`` and no load. The record's ``trigger`` is the word's
  ``trigger`` when ``first`` is 1 (the word's first record), else 0; ``partial``,
  ``sof``, ``stray``, ``count``, timestamp are the word's in both records;
  ``lost`` and ``lost_count`` are 0 (the buffer fills them in).
* ``item_cont`` is 1 on the record pushed while both bits of ``todo`` are
  set (the MOSI record of a BOTH word, whose MISO record is pushed in the
  next cycle), else 0. ``push_len`` is 2 in such a cycle, else 1; the buffer
  reads it with a word's first record only.
* ``push_capt = push & capt``: the record pushed in this cycle belongs to a
  captured word (the buffer takes it in FLUSH after a disarm, the controller
  counts it; ``doc/spec.rst`` 7). ``inflight = capt & (todo != 0)``: the
  packer holds a captured word with a record still to push, this cycle's
  push included. Since ``push = (todo != 0)``, the two are the same signal
  in every cycle: the decoder hands a word to the packer in its done cycle,
  so no captured word waits anywhere before the packer, and ``inflight``
  covers exactly the push cycles.

Words are done at least two cycles apart (a full word needs W >= 4 sampling
edges, and sampling edges on ``sclk`` are at least two cycles apart; a
partial word needs a release, a new assertion and a bit), so the second
record of a word is pushed in the cycle in which the next word can load at
the earliest: the packer never stalls the decoder and drops nothing
(asserted). So the records of a word are in the buffer in the two cycles
after it is done, and a captured word is seen in flight by the controller
(``inflight`` or ``push_capt``) in every cycle from the one after it is done
until its records are in the buffer.

**A word is one item.** With ``rec_lines`` BOTH a word gives two records
(MOSI, then MISO, in consecutive cycles, with the same timestamp) that form
one item of the capture path (``doc/spec.rst`` 7.5): the MOSI record has
``item_cont = 1`` and the packer gives ``push_len = 2`` with it; with one
line the word is an item of one record (``push_len = 1``, ``item_cont = 0``).
So the pre-trigger discard, the ``post_count`` count and a drop for a full
buffer take or leave a word's records together, ``lost_count`` counts words,
and the trigger record is the trigger word's MOSI record (its first).

7. Capture path (shared units)
==============================

The SPI block uses ``ot_capture_path`` (``doc/spec.rst`` sections 7.4 and
12) with N_HIT = 1 hit input and ITEM_MAX = 2 (a word is one item, section
6.2): its ``ot_rec_ring``, ``ot_capture_ctrl`` (N_CH = 1) and
``ot_axi_writer`` work exactly as ``doc/spec.rst`` sections 7 and 8 state,
with these connections of the unit's ports:

===================== =========================================================
unit port             driven by, or driving
===================== =========================================================
``hit_i[0]``          ``os_trig_match.hit_o``
``inflight_i[0]``     ``os_rec_pack.inflight_o``
``push_capt_i``       ``os_rec_pack.push_capt_o`` (to the controller and the
                      buffer)
``push_i``,           ``os_rec_pack.push_o``, ``push_rec_o`` (an ``os_rec_t``
``push_rec_i``        passed as ``ot_pkg::rec_t``: the same 64 bits)
``push_len_i``        ``os_rec_pack.push_len_o`` (2 with the MOSI record of a
                      BOTH word, else 1)
``glb_cfg_i``         the pending copy's ``glb``
``ts_o``              ``os_decoder.ts_i``
``arm_start_o``       ``os_decoder.arm_start_i``
``capture_o``         ``os_rec_pack.capture_i``
``fire_o``            ``os_trig_match.fire_i``
``ts_clear_o``        not used (the decoder's own window, below)
===================== =========================================================

The unit's AXI ports and status outputs (``trig_o`` to ``trig_addr_valid_o``)
are the top's ports of the same names (section 1.2).

So the arm, trigger modes, the n-th trigger event (``trig_count``), the
post-trigger count, the trigger record and address, the flush after a
disarm, drops with ``lost``, and bus errors behave as in odeon-trig, with
"frame" read as "word" and "stop strobe" as "word done", and with the item
rules of ``doc/spec.rst`` 7.5: a word's one or two records are one item, so
the buffer keeps, drops or discards them together, ``post_count``,
``trig_count`` and ``lost_count`` count words, and the trigger address is
that of the trigger word's first record. The capture controller's
``ts_clear`` covers only C = 2; the decoder's own window (section 4.4)
compares the cycles since the arm with C = 2 + Lc of each word's first-bit
cycle, the C of its timestamp, so no stored timestamp precedes its arm, also
when ``filter_len`` changes at or just after the arm.

8. Bus timing and the SCLK limit
================================

Terms: T the clock period (20 ns); H the shortest SCLK phase (high or low)
at the pins; d the delay from a launch edge of SCLK to the data change on
MOSI or MISO at the pins (negative: the data changes first); m = 2 ns, the
allowance for the synchronizer's sampling window, clock jitter and the
spread of the four line paths inside the block (below). A line change is
seen by the first clock edge after it, or, when it comes less than m before
that edge, possibly only by the next one: a change at least m before a clock
edge is always seen by that edge.

**Line paths.** Each line reaches the first flop of its synchronizer over its
own path inside the block, and the clock reaches that flop over the clock
tree; the line's path delay less the clock's is its sampling offset. Of m,
0.5 ns is clock jitter (0.25 ns either way, the clock uncertainty of the
layout constraints) and up to 0.2 ns the flop's sampling window, its setup
plus hold time (about 0.15 ns for sky130hd's ``dfstp_1`` at the slow corner,
0.03 ns at the fast), leaving 1.3 ns for the spread of the four offsets.
The layout constraints (``flow/spi/constraint.sdc``) check the three
together: at the slow and the fast corner, every line's offset plus the
flop's setup time and the jitter, and its offset less the hold time and the
jitter, lie inside one band of m, so that the four lines' sampling windows
at the pins, jitter included, fit in m. One band serves both corners, so it
also holds the offsets' shift from one corner to the other, mostly the clock
tree's; ``make pnr BLOCK=spi`` fails when a line leaves it.

**Data.** All four lines pass the same synchronizer and filter, so the data
bit is the data line as sampled by the same clock edge that first sampled
SCLK at its new level: that sample is taken between 0 and T + m after the
sampling edge. The bit held there lasts from the launch edge before the
sampling edge (one phase earlier, plus d) to the launch edge after it (one
phase later, plus d). Both must hold:

* the sample comes before the next launch: T + m <= H + d, so d >= -(H - T - m);
* the data has settled before the sampling edge: d <= H - m.

**SCLK phases.** With the filter off, a phase of at least T + m is always
seen. With L >= 1 a phase must be seen on L consecutive samples to pass the
filter: at least L * T + m. Each data bit lasts two phases, so it passes
whenever SCLK does.

**Chip select.** Setup (assertion to the first SCLK edge) and hold (last SCLK
edge to release) at least T + m, so that the first edge is seen in a cycle
with ``cs`` active and the last one before the release; each CS level lasts
at least max(T, L * T) + m.

At 50% duty, SCLK's limit is the frequency whose half period meets these
rules with room for the skew; the target figure sets it at two clocks per
phase with the filter off:

============ ============== =============== =================================
filter_len   SCLK max       shortest phase  legal clock-to-data skew d
============ ============== =============== =================================
0 (off), 1   12.5 MHz       40 ns (2T)      -18 ns .. +38 ns
2            8.33 MHz       60 ns (3T)      -38 ns .. +58 ns
3            6.25 MHz       80 ns (4T)      -58 ns .. +78 ns
L >= 2       50/(2(L+1))    (L+1) T         -(L T - m) .. +((L+1) T - m)
             MHz
15           1.5625 MHz     320 ns          -298 ns .. +318 ns
============ ============== =============== =================================

(Rule: H = max(2, L+1) T; skew range -(H - T - m) .. H - m.) At 12.5 MHz
the **worst legal skew** is therefore d = -18 ns (data changes 18 ns before
the launch edge) and d = +38 ns (2 ns before the sampling edge). Above these
limits bits may be wrong; the decoder never fails in any other way (section
9). The filter removes pulses shorter than (L - 1) T - m and always passes
pulses of at least L T + m.

9. Bad input
============

================================ ========================================== =============
input                            behaviour                                  where
================================ ========================================== =============
SCLK edges outside a transfer    stray (section 4.5): not decoded; counted  decoder
(CS inactive, the release        (``stray_cnt_o``), flagged on the next
cycle, CS active with no         transfer's first word; an arm clears both,
transfer running)                so only edges after the arm cycle count
CS released mid-word             partial record: count, ``partial``;        decoder
                                 trigger if ``trig_partial_en``
CS glitch                        ends / starts a transfer (history clears); decoder,
                                 removed by a filter longer than it         filter
SCLK or data glitch              a wrong or extra bit; removed by a filter  filter
                                 longer than it
CS active at enable, reset or    no transfer until a release and a new      decoder
polarity change                  assertion edge; its SCLK edges are stray
                                 (counted, flagged)
pre-arm SCLK edge bouncing       the bounce restarts the filter, so the     filter,
inside the filter (L >= 2)       edge may pass after the arm window: its    decoder
                                 word is kept with a timestamp too late by
                                 the bounce (not before the arm, in order)
apply of a new ``filter_len``    not adopted while any filter holds a       configuration
while a line change is inside    change (section 2.2): a length never
the filter                       changes while a change is inside a
                                 filter, so every change keeps its delay
first SCLK edge in the sample    decoded as the first bit (section 4.2),    decoder
of the CS assertion (setup       with an exact timestamp
violated)
SCLK faster than section 8       bits may be wrong; words still complete    decoder
                                 on their edge count
width outside 4..16, pat_len > 4 clamped; ``rec_lines`` 3 is BOTH           configuration
memory backpressure, bus errors, as ``doc/spec.rst`` section 9              shared units
short ring, too few events
reset in operation               every unit returns to its reset state      all
================================ ========================================== =============

10. Invariants
==============

* A bus setting changes only while no transfer is in progress.
* A word is done at most once every two cycles; the packer never holds more
  than one word.
* Every word record has ``count <= width - 1``; ``partial`` implies
  ``count < width - 1``; ``stray`` implies ``sof``.
* Only the first record of a word carries ``trigger``.
* No stored record has a timestamp before its capture's arm (section 4.4);
  with no bounce of its first sampling edge inside the filter, none has a
  first sampling edge before it.
* No timestamp is before its word's first sampling edge, and the timestamps
  of consecutive words never decrease, for every input (section 4.4):
  records reach memory in timestamp order (modulo 2^34).
* ``trig_o`` rises only one clock after a word-done cycle with ``hit``.

10.1 Formal properties
----------------------

``make formal`` proves the properties below with SymbiYosys, as
``doc/spec.rst`` 10.1 does for odeon-trig's units, on one wrapper per unit
(``formal/fv_os_<unit>.sv``, tasks in ``formal/os_<unit>.sby``), reading the
RTL with ``read_slang``. The decoder's wrapper holds ``os_cfg_shadow`` too,
which drives the decoder's settings and change strobe, so its rows cover the
pair. The timestamp order needs the decoder and the filter of its clock
together: its own wrapper (``formal/fv_os_ts_order.sv``, task
``formal/os_ts_order.sby``) holds ``os_line_filter`` on ``sclk`` feeding
``os_decoder``, and a time base that counts as the controller's does (0 after
an arm, one count per cycle, wrapping at 2^40). Every proof is unbounded: **PDR** (``abc pdr``) finds an inductive
invariant itself; **k-ind. k** (``smtbmc`` with bitwuzla) checks k steps
from reset and an induction step over k steps, with the wrapper's lemmas
``h_*`` proved in the same task (PDR had not finished after two minutes on
the decoder's and the lane's wrappers, with their wide configuration
compares). Every trace starts in reset; reset may come
again at any time. Where a row needs more than the unit's ports, the wrapper
compares the unit with a reference written from this document: the count of
cycles since the arm (upwards, where the decoder counts its own way), the
packer's word and the records it still owes, the element matches of the
last three full words, the bits a lane has received, the run of a filter's
line at one level, the cycles since the last clock edge and since the
last first bit, with that first bit's correction.

The decoder and shadow pair, the matcher and the line filter are proved with
every input free: the conditioned lines may be any waveform (a filter of
length 0 passes anything), the host may apply any configuration in any
cycle, and the time base, the arm strobe, the lanes' matches, the word count,
the stale flag and ``fire`` take any value. The timestamp-order wrapper
leaves the synchronized clock, the conditioned chip select, every setting
(the filter length too, changing in any cycle, in a transfer or not) and the
arm strobe free. The other wrappers assume only
the decoder's obligations, each a row proved on the decoder's wrapper: the
packer's, that ``word_valid`` never comes in two consecutive cycles
(``p_valid_spacing``), ``stray`` only with ``sof`` (``p_stray_on_sof``) and a
partial word's count below 15 (``p_partial_count``, with ``width`` at most
16); the lane's, that a bit position is written at most once per word
(``p_idx_once``). The lane's match row holds while the pattern words and
masks have not changed since the word began, which the decoder guarantees
in the block (``p_cfg_change_clears``); the matcher's exact rows are stated
for a word that is full or partial, not both (``p_one_kind_of_done``). So the
rows hold together in ``odeon_spi``, with the units connected as section 12
states. The record rules ``count <= width - 1`` and "``stray`` implies
``sof``" of section 10 follow from the decoder's rows and the packer's
``p_rec_of_word``.

Each property is also a concurrent assertion (``OT_ASSERT``) in the unit's
RTL (last column), checked in every simulation of ``make test``; a reference
the assertion needs is kept in the unit's assertion section (``sva_*``
signals). A cover task per wrapper shows that the proved situations are
reached (a second full word of a transfer, a partial word, a word made stale
by an arm after its first bit, words two cycles apart, a stray flag on a
first word, a changing adoption right after a release, an unchanged adoption
inside a transfer, a bit in the start cycle, a stray edge in an arm cycle
with the flag pending; a word loaded in the last push
cycle of the previous word, an untriggered MISO record after a triggered
MOSI record, a captured push with the trigger bit, the head of a two-record
item; a four-word sequence
hit, a sequence broken by a clear, overlapping hits, a triggering partial
word; a four-bit word matching an element under a partial mask, a bit that
breaks a match; at L = 3 a two-cycle pulse removed and a three-cycle pulse
passed, a level passed at L = 15, an edge that passed under length 1 shown
in the first cycle of length 15; a first bit right after such a growth and
one right after a shrink to 0, each shortly after the previous word's first
bit), so no proof is vacuous. The two order rows were also run against the
fault they are for: with the decoder's correction taken from the first-bit
cycle's length alone (2 + ``filter_len``), ``p_ts_order`` fails from reset
in 5 steps; ``p_edge_gap`` stated with the edge's own cycle's length alone
fails in 4.

The SPI units have no parameters (the shadow's ``cfg_t`` is ``os_cfg_t``), so
the proofs hold for every configuration: every width, mode, polarity, bit
order, filter length, pattern, mask and record selection. Not proved here:
the order for first bits 255 or more cycles apart (the corrections, 2 to 17,
differ by at most 15, so the step is at least 240: argued, not asserted, since
a step modulo the wrap has no sign for an unbounded gap), the order of
records in memory beyond the decoder (the packer hands each word's
timestamp on unchanged, ``p_rec_of_word``, and the buffer keeps push order,
``doc/spec.rst``), the latency of ``trig_o`` (the controller's part is in
``doc/spec.rst`` 10.1) and the top level as one design.

========================= ======== ======== =====================================================
property                  unit     proof    meaning; RTL assertion
========================= ======== ======== =====================================================
``p_change_at_idle``      decoder  k-ind. 3 the active bus copy changes only on the change
                                            strobe, after a cycle in IDLE with no transfer
                                            starting; ``a_cfg_change_at_idle`` with
                                            ``a_change_only_idle`` (shadow)
``p_change_not_in_xfer``  decoder  k-ind. 3 the change strobe never in a transfer or its start
                                            cycle; ``a_change_idle``
``p_cfg_change_clears``   decoder  k-ind. 3 the settings change only after a cycle with
                                            ``xfer_clr`` and ``word_clr``, so no word or sequence
                                            spans a change; ``a_cfg_change_clears``
``p_change_differs``      shadow   k-ind. 3 the change strobe only with settings that differ;
                                            ``a_change_differs``
``p_adopt_takes_latest``  shadow   k-ind. 3 after every adoption, changing or not, the active
                                            copy is the clamped bus part of the latest apply;
                                            ``a_adopt_takes_latest``
``p_active_legal``        shadow   k-ind. 3 the active copy holds clamped values only;
                                            ``a_active_legal``
``p_active_enabled``      decoder  k-ind. 3 ACTIVE only while enabled; ``a_active_enabled``
``p_start_on_edge``       decoder  k-ind. 3 a transfer starts only while enabled, on an
                                            assertion edge of the line (inactive in the cycle
                                            before, reset or not) judged under the settings of
                                            the start cycle; ``a_start_on_edge``
``p_active_while_cs``     decoder  k-ind. 3 a transfer lasts only while chip select is active;
                                            ``a_active_while_cs``
``p_bit_only_active``     decoder  k-ind. 3 bits only with chip select active;
                                            ``a_bit_only_in_xfer``
``p_stray_not_decoded``   decoder  k-ind. 3 a stray edge is never a bit; ``a_stray_not_decoded``
``p_done_spacing``        decoder  k-ind. 3 words done at least two cycles apart, for any
                                            conditioned lines; ``a_done_spacing``
``p_valid_spacing``       decoder  k-ind. 3 ``word_valid`` at least two cycles apart;
                                            ``a_valid_spacing``
``p_one_kind_of_done``    decoder  k-ind. 3 never a full and a partial word in one cycle;
                                            ``a_one_kind_of_done``
``p_clear_not_with_full`` decoder  k-ind. 3 ``xfer_clr`` never with a full word;
                                            ``a_no_clear_with_full`` (matcher)
``p_idx_once``            decoder  k-ind. 3 each bit position at most once per word, below
                                            ``width``; ``a_idx_once`` with ``a_idx_in_word``
``p_bits_below_width``    decoder  k-ind. 3 ``k <= width - 1``; ``a_bits_below_width``
``p_count_le_width``      decoder  k-ind. 3 a done word's ``count`` at most ``width - 1``;
                                            ``a_count_le_width``
``p_partial_count``       decoder  k-ind. 3 a partial word's ``count`` below ``width - 1``;
                                            ``a_partial_count``
``p_stray_on_sof``        decoder  k-ind. 3 ``stray`` only on a first word;
                                            ``a_stray_on_first_word``
``p_stray_clear_at_arm``  decoder  k-ind. 3 after an arm cycle the stray flag and count are 0,
                                            an edge in that cycle included;
                                            ``a_stray_after_arm``
``p_stray_flag_counted``  decoder  k-ind. 3 a pending stray flag always has a non-zero count;
                                            ``a_stray_pend_counted``
``p_sof_first_word``      decoder  k-ind. 3 ``sof`` exactly on the words before the
                                            transfer's first full word (``wnum`` saturates,
                                            never wraps); ``a_sof_first_word``
``p_valid_not_stale``     decoder  k-ind. 3 a done word reaches the packer exactly when its
                                            first-bit cycle was outside the arm window and no
                                            arm came in a later cycle of it (section 4.4);
                                            ``a_valid_after_arm`` with ``a_after_arm_kept``
``p_push_when_owed``      packer   PDR      a record is pushed exactly in the cycles in which
                                            one is owed: no stall, no drop, no record of no
                                            word; ``a_first_record``, ``a_second_record``,
                                            ``a_push_only_owed``
``p_no_overrun``          packer   PDR      a new word finds at most one record owed, and it is
                                            pushed in that cycle: never more than one word
                                            held; ``a_no_overrun``
``p_line_order``          packer   PDR      MOSI before MISO, only the lines of ``rec_lines``;
                                            ``a_first_record``, ``a_second_record``
``p_rec_of_word``         packer   PDR      each record carries its own word's fields (not the
                                            next word's, loaded in its last push cycle), loss
                                            fields 0; ``a_first_record``, ``a_second_record``
``p_trigger_first_only``  packer   PDR      the trigger bit only in a word's first record;
                                            ``a_trigger_first_only``, ``a_first_record``,
                                            ``a_second_record``
``p_capt_of_word``        packer   PDR      ``push_capt`` and ``inflight`` carry the word's
                                            capture bit in its push cycles, else 0;
                                            ``a_capt_of_word``
``p_item_of_word``        packer   PDR      a word is one item: ``item_cont`` exactly on a
                                            record that the word's other record follows in
                                            the next cycle, and with the first record
                                            ``push_len`` 2 for both lines, else 1;
                                            ``a_item_head_len``, ``a_item_cont_next``,
                                            ``a_item_cont_head``, ``a_first_record``
``p_rec_stray_sof``       packer   PDR      a record's ``stray`` only with ``sof``;
                                            ``a_stray_with_sof``
``p_rec_partial_short``   packer   PDR      a partial record's ``count`` below 15;
                                            ``a_partial_short``
``p_hit_only_done``       matcher  PDR      a hit only in a word-done cycle, never on a stale
                                            word; ``a_hit_with_word``
``p_full_hit_exact``      matcher  PDR      a full word hits exactly on the pattern sequence
                                            within its transfer (section 5.1) or as the n-th
                                            full word; ``a_full_hit_exact``
``p_partial_hit_exact``   matcher  PDR      a partial word hits exactly with
                                            ``trig_partial_en``; ``a_partial_hit_exact``
``p_data_exact``          lane     k-ind. 2 the word holds exactly the bits received since the
                                            clear, at their indices, 0 elsewhere;
                                            ``a_data_exact``
``p_match_exact``         lane     k-ind. 2 each element's match is the masked compare of the
                                            received bits with its pattern word;
                                            ``a_match_exact``
``p_flip_needs_len``      filter   PDR      with L >= 1 a level reaches the output only once
                                            the line has held it for L cycles;
                                            ``a_flip_needs_len``
``p_pass_at_len``         filter   PDR      and then in the next cycle: the delay is exactly L,
                                            whatever the length was before; ``a_pass_at_len``
``p_edge_gap``            filter   PDR      an output edge comes at least min(L, L of the cycle
                                            before) cycles after the previous one (from reset),
                                            for any length history; ``a_edge_gap``
``p_ts_order``            decoder  k-ind. 3 with the clock's filter in front: for first bits
                          + filter          fewer than 255 cycles apart with no arm between, the
                                            record's timestamp (33:0) steps up by at most the
                                            cycles between them plus 15, never down;
                                            ``a_ts_order`` (in ``odeon_spi``, which holds the
                                            pair)
========================= ======== ======== =====================================================

11. Targets and how they are measured
=====================================

======= ======================================================= =====================
target  figure (the requirement's)                              measured by
======= ======================================================= =====================
S1      SCLK up to clk/4 (12.5 MHz) with the filter off: zero   2,000 random transfers
        bit errors over 2,000 random transfers per mode, skew   per mode at d = -18 ns
        at its worst legal value (section 8)                    and at d = +38 ns
                                                                (``make test``)
S2      ``trig_o`` no more than 3 clocks after the sampling     top-level test against
        edge of the last bit of a matching word as seen on      the model's edge
        the synchronized clock, the same for every mode, width  (``make test``)
        and pattern: 1 clock (filter off)
clock   50 MHz on sky130hd, slow and fast corners               the block's own flow
                                                                settings
                                                                (``flow/spi``):
                                                                ``make pnr
                                                                BLOCK=spi``, once
======= ======================================================= =====================

**S2 is missed for filter lengths 3 and more.** The delay of ``trig_o`` from
the sampling edge of the last bit on the synchronized clock is 1 + L clocks
(section 5.2): 1, 2 and 3 clocks for L = 0, 1 and 2, which meets the
requirement's 3 clocks, and 4 to 16 clocks for L = 3 to 15, which misses it.
The figure the requirement sets stays 3 clocks.

12. Unit interfaces
===================

These port lists are binding: units and their tests are written from them.
``os_bus_cfg_t``, ``os_cfg_t``, ``os_word_t``, ``os_rec_t`` are from
``os_pkg``; ``glb_cfg_t``, ``rec_t`` from ``ot_pkg``. Every unit also has
``clk_i`` and ``rst_ni``. Widths in brackets; one bit where none is given.
``cfg_i`` of the SPI units is the active, clamped bus copy.

``os_line_filter``
  in ``line_i`` (synchronized), ``len_i[4]`` (``filter_len``); out
  ``line_o`` (conditioned), ``holds_o`` (a change is inside: ``len_i != 0``
  and ``line_i`` differs from the held output).

``os_cfg_shadow #(type cfg_t = os_pkg::os_cfg_t)``
  in ``cfg_i`` (``cfg_t``), ``apply_i``, ``idle_i`` (the decoder's
  ``idle_o`` with no filter's ``holds_o``, section 2.2); out ``pend_o``, ``adopt_o`` (the flag clears at the end of
  this cycle, changed or not), ``change_o`` (the active copy loads, with a
  difference), ``bus_cfg_o`` (``os_bus_cfg_t``, active, clamped; reset
  ``OsBusCfgReset``), ``glb_cfg_o`` (``glb_cfg_t``, the pending copy's
  ``glb``; reset ``GlbCfgReset``).

``os_decoder``
  in ``sclk_i``, ``cs_i`` (conditioned), ``cfg_i``, ``change_i``,
  ``ts_i[40]``, ``arm_start_i`` (the controller's ``arm_start_o``);
  out ``idle_o``, ``bit_o``, ``idx_o[4]``, ``word_clr_o``, ``xfer_clr_o``,
  ``full_o``, ``partial_o``, ``stale_o`` (``word_stale``), ``wnum_o[8]``,
  ``word_valid_o``, ``ts_o[40]``, ``count_o[4]``, ``sof_o``, ``stray_o``
  (section 4.6, combinational, meaningful with ``full_o | partial_o``),
  ``stray_edge_o`` (one cycle: a stray edge in this cycle),
  ``stray_cnt_o[16]``.

``os_lane``
  in ``line_i`` (conditioned data line), ``pat_i[4][16]``, ``mask_i[4][16]``
  (this line's pattern words and masks), ``bit_i``, ``idx_i[4]``,
  ``clr_i`` (the decoder's ``word_clr_o``); out ``data_o[16]``,
  ``match_o[4]`` (combinational, section 4.3).

``os_trig_match``
  in ``cfg_i``, ``clear_i`` (``xfer_clr_o``), ``full_i``, ``partial_i``,
  ``stale_i``, ``wnum_i[8]``, ``mosi_match_i[4]``, ``miso_match_i[4]``,
  ``fire_i`` (the controller's ``fire_o``); out ``hit_o`` (combinational),
  ``trigger_o`` (``hit_o & fire_i``).

``os_rec_pack``
  in ``word_valid_i``, ``word_i`` (``os_word_t``), ``capture_i`` (the
  controller's ``capture_o``), ``rec_lines_i[2]`` (active, clamped);
  out ``push_o``, ``push_rec_o`` (``os_rec_t``, lost fields 0),
  ``push_len_o[3]`` (the item's record count, 1 or 2),
  ``push_capt_o``, ``inflight_o`` (section 6.2; all from flops through the
  record select).

``odeon_spi #(PRE_DEPTH, BURST_LEN, MAX_OUTSTANDING, AW_ID, AW_CACHE, AW_PROT, type cfg_t, type axi_req_t, type axi_rsp_t)``
  the ports of section 1.2.

Shared units: as ``doc/spec.rst`` section 12; ``odeon_spi`` instantiates
``ot_capture_path`` with N_HIT = 1, so its ``ot_capture_ctrl`` has N_CH = 1.

13. Test plan
=============

Unit tests run each SPI unit alone against a Python model written from this
document; top-level tests run ``odeon_spi`` with cocotbext-spi driving the
bus where it fits (the bench adds chip-select glitches, partial words, stray
edges and the skew of section 8), cocotbext-axi's AxiRam as memory (random
ready stalls, injected SLVERR and DECERR), and sigrok-cli's SPI decoder on a
VCD of the line samples as an independent check of the words in memory.
Every random test has a fixed, named seed. Builds use random initial state
and assertions on.

============================== =========================================================
cover point                    meaning
============================== =========================================================
cp_filter_off                  L = 0: output equals the synchronized line
cp_filter_pulse_l_minus_1      a pulse of L-1 samples is removed (L = 2, 5, 15)
cp_filter_pulse_l              a pulse of L samples passes, delayed by L, width kept
cp_filter_len_change           the filter alone: its length changed while a line change
                               is inside (in the block it never is, section 2.2)
cp_mode_0_3                    all four modes, sampling edge per mode
cp_width_4_16                  every width 4..16, and width 0..3, 17..31 clamped
cp_msb_lsb                     MSB and LSB first, full and partial words
cp_cs_pol                      active-low and active-high chip select
cp_cs_active_at_enable         CS active when enabled: no transfer until re-assertion
cp_cs_pol_change_steady        polarity change on a steady line starts nothing
cp_long_transfer               transfer of several words: successive words, sof once
cp_partial_word                CS released after 1..W-1 bits: count, partial, data
cp_release_no_bits             release right after a full word: no partial record
cp_edge_in_start_cycle         first SCLK edge in the CS assertion cycle is decoded
cp_edge_in_release_cycle       SCLK edge in the release cycle is stray
cp_stray_cs_active_idle        SCLK edges with CS active and no transfer are stray
cp_stray_count                 stray edges counted, saturation, cleared at arm
cp_stray_flag                  stray flag on the next transfer's first word only
cp_stray_before_arm            stray edges before an arm and in its cycle: neither
                               counted nor flagged on the capture's first word
cp_cs_glitch                   CS glitch splits a transfer; history cleared
cp_sclk_glitch_filtered        SCLK glitch removed by the filter, not at L = 0
cp_rec_lines                   BOTH, MOSI only, MISO only, code 3
cp_pattern_len_1_4             pattern lengths 1..4, masks, MOSI / MISO / both
cp_pattern_overlap             overlapping occurrences
cp_pattern_across_cs           a sequence split by a release does not hit
cp_pattern_mask_above_width    mask bits at and above width ignored
cp_nth_word                    n = 1, 2, 255; n-th word partial does not fire
cp_partial_trigger             partial word fires with trig_partial_en
cp_trigger_first_record        trigger bit only in the word's first record
cp_word_across_arm             a word in progress at the arm is dropped whole
cp_arm_window_filter           arm window C = 2 + L at L = 0 and L = 15
cp_arm_filter_change           filter_len grown (1 -> 15) and shrunk (15 -> 0) at
                               the arm: staleness follows the word's timestamp
cp_cfg_apply_in_transfer       apply during a transfer adopts after release
cp_cfg_apply_same              unchanged bus part adopts at once, transfer untouched
cp_cfg_hold_filter             new filter_len applied at an idle point while a filter
                               holds a line change: adopted in the first cycle none
                               holds one, or, with the CS assertion inside, after that
                               transfer
cp_words_two_cycles_apart      partial words two cycles apart, both lines recorded
cp_ts_first_edge               timestamp = first sampling edge, every mode, L
cp_ts_order_len_growth         the decoder alone: CS assertion and first sampling edge
                               in the first cycle of a growth (1 -> 15): corrected
                               with the length before (Lc)
cp_word_one_item               BOTH words kept, discarded and dropped whole (pre-trigger
                               discard, post_count, full buffer); lost_count counts words
cp_s1_rate_skew                2,000 random transfers per mode at 12.5 MHz, d = -18 ns
                               and +38 ns: zero bit errors (S1)
cp_s2_trig_latency             trig_o one clock after the model's word-done cycle,
                               every mode, width, pattern, n-th and partial (S2)
cp_capture_path                pre-trigger depth, post_count, trig_count, trigger
                               address, flush after a disarm, through odeon_spi
cp_ring_full_drop              drop, lost and lost_count on SPI records
cp_axi_err_halt                SLVERR and DECERR halt at a burst boundary
cp_sigrok_match                sigrok-cli's SPI decoder agrees with memory
cp_reset_in_operation          reset during transfers and bursts
============================== =========================================================
