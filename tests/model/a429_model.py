"""Cycle-based reference model of the odeon-a429 front end, written from
doc/odeon_a429.rst (sections 2 to 7), not from the RTL: configuration
shadow, glitch filter, timers and decoder, pattern matcher and packer. The
capture path (controller and buffer, a word as one item of two records) is
taken from ``capture_model`` (doc/spec.rst sections 5.3, 7, 7.5) in
``A429Chain``.

Timing convention (as capture_model): cycle 0 is the clock period in which
``rst_ni`` rises; cycle k begins with the k-th rising edge after that. The
synchronized pair of a channel in cycle n is the raw pair as sampled by
rising edge n - 1 (spec 3.1), NULL in cycles 0 and 1.

Long runs. A word at low speed lasts about 150,000 cycles, in which the
lines change some 64 times. ``A429Chain.run`` steps every cycle in which
something other than a free-running counter can change and jumps over the
rest: when one cycle changed nothing but the counters (time base, the
channels' ``lvl``, ``bt``, ``span``, ``since_arm`` and the filters' count) and no input
changes next, the following cycles do the same until an input changes or a
counter reaches a value a rule compares with (``L - 1`` in the filter,
``null_max`` in a timer row). The jump adds the skipped cycles to the
counters; it is exact, not an approximation (``run(..., jump=False)`` steps
every cycle, for the model's own check).
"""
from dataclasses import dataclass, field, fields, replace

from model import capture_model
from model.ot_types import CAP_TRIGGERED, CAP_FLUSH, GlbCfg

TS_W = 40
TS_MASK = (1 << TS_W) - 1
TS_SYNC_LATENCY = 2
FILT_LEN = 25                       # OaFiltLen
C_LAT = TS_SYNC_LATENCY + FILT_LEN  # timestamp correction, 27 cycles
SINCE_ARM_MAX = 127
TIMER_MAX = 65535
SPAN_MAX = (1 << 18) - 1
# Gap margin M of the tight gap rule, per speed (GapMrgHs, GapMrgLs; spec 4.3).
GAP_MRG = {0: 120, 1: 520}
ITEM_MAX = 2
N_CH_DEFAULT = 4
N_CH_CFG = 8                        # entries of oa_cfg_t.ch
WORD_BITS = 32
# Symbols {hi, lo} (oa_sym_e).
NULL, ZERO, ONE, BAD = 0, 1, 2, 3
SYM_NAMES = {NULL: "NULL", ZERO: "ZERO", ONE: "ONE", BAD: "BAD"}
SPEED_HIGH, SPEED_LOW = 0, 1
# Decoder states.
OFF, SYNC, GAP, PULSE, RZ, INV = range(6)
STATE_NAMES = {OFF: "OFF", SYNC: "SYNC", GAP: "GAP", PULSE: "PULSE", RZ: "RZ", INV: "INV"}
# oa_trig_en_t bits.
TE_PAR, TE_GAP, TE_WIN, TE_CUT, TE_OVER, TE_INV = (1 << i for i in range(6))
TRIG_EN_NAMES = {"par": TE_PAR, "gap": TE_GAP, "win": TE_WIN, "cut": TE_CUT, "over": TE_OVER,
                 "inv": TE_INV}
N_PAT = 4
# Defaults for a time field of 0 (spec 4.2), per speed.
TIME_FIELDS = ("bit_min", "bit_max", "pulse_min", "pulse_max", "null_max", "gap_min")
DEFAULTS = {
    SPEED_HIGH: {"bit_min": 380, "bit_max": 620, "pulse_min": 75, "pulse_max": 425,
                 "null_max": 1000, "gap_min": 2300},
    SPEED_LOW: {"bit_min": 2900, "bit_max": 4700, "pulse_min": 750, "pulse_max": 3050,
                "null_max": 8500, "gap_min": 16350},
}


def band(sym):
    return sym in (ONE, ZERO)


def reverse8(value):
    return int(f"{value & 0xFF:08b}"[::-1], 2)


def label_of(word):
    """The octal-order label of a word in the standard's numbering (spec 6:
    label[7-j] = word[j])."""
    return reverse8(word & 0xFF)


def mword_of(word):
    """The matcher's compare word {word[31:8], label} (spec 5.2)."""
    return (word & 0xFFFF_FF00) | label_of(word)


def xor32(word):
    return bin(word & 0xFFFF_FFFF).count("1") & 1


# ------------------------------------------------------------------ configuration
@dataclass
class ChCfg:
    """oa_ch_cfg_t (spec 2.1), raw as applied; ``clamp`` gives the active copy.
    ``pat`` is a list of four (value, mask), index i = entry i."""
    enable: int = 0
    speed: int = SPEED_HIGH
    bit_min: int = 0
    bit_max: int = 0
    pulse_min: int = 0
    pulse_max: int = 0
    null_max: int = 0
    gap_min: int = 0
    lbl_filt: int = 0
    sdi_filt: int = 0
    sdi_pass: int = 0
    labels: int = 0
    pat_en: int = 0
    pat: list = field(default_factory=lambda: [(0, 0)] * N_PAT)
    trig_en: int = 0

    # The harness's flat vector per channel, LSB first (tests/a429/a429_cfg_flat.sv);
    # pat as value0, mask0, value1, mask1, ...; the label table last.
    FLAT = (("enable", 1), ("speed", 1), ("bit_min", 16), ("bit_max", 16), ("pulse_min", 16),
            ("pulse_max", 16), ("null_max", 16), ("gap_min", 16), ("lbl_filt", 1),
            ("sdi_filt", 1), ("sdi_pass", 4), ("pat_en", 4), ("pat", 256), ("trig_en", 6),
            ("labels", 256))
    FLAT_W = 626

    def flat(self):
        value, shift = 0, 0
        for name, width in self.FLAT:
            if name == "pat":
                for pv, pm in self.pat:
                    value |= (pv & 0xFFFF_FFFF) << shift
                    value |= (pm & 0xFFFF_FFFF) << (shift + 32)
                    shift += 64
            else:
                value |= (int(getattr(self, name)) & ((1 << width) - 1)) << shift
                shift += width
        return value

    def copy(self):
        return replace(self, pat=list(self.pat))

    def key(self):
        return tuple(tuple(getattr(self, f.name)) if f.name == "pat" else getattr(self, f.name)
                     for f in fields(self))


def pack_ch_flat(chans, n_cfg=N_CH_CFG):
    """The harness's vector of eight channel fields (channel c at c * FLAT_W)."""
    value = 0
    for index in range(n_cfg):
        ch = chans[index] if index < len(chans) else ChCfg()
        value |= ch.flat() << (index * ChCfg.FLAT_W)
    return value


def clamp(raw):
    """Spec 2.1: time fields of 0 take the speed's defaults, ``null_max`` 1
    to L - 1 reads as L; the rest copied, at the struct's widths."""
    cfg = raw.copy()
    cfg.enable &= 1
    cfg.speed &= 1
    for name in TIME_FIELDS:
        value = getattr(raw, name) & 0xFFFF
        if value == 0:
            value = DEFAULTS[cfg.speed][name]
        setattr(cfg, name, value)
    if 1 <= cfg.null_max < FILT_LEN:
        cfg.null_max = FILT_LEN
    cfg.lbl_filt &= 1
    cfg.sdi_filt &= 1
    cfg.sdi_pass &= 0xF
    cfg.labels &= (1 << 256) - 1
    cfg.pat_en &= 0xF
    cfg.pat = [(v & 0xFFFF_FFFF, m & 0xFFFF_FFFF) for v, m in raw.pat]
    cfg.trig_en &= 0x3F
    return cfg


# ------------------------------------------------------------------ records
@dataclass
class Head:
    """oa_head_t (spec 6)."""
    ts: int = 0
    channel: int = 0
    speed: int = 0
    par_err: int = 0
    gap_err: int = 0
    win_err: int = 0
    cut: int = 0
    over: int = 0
    inv: int = 0
    trigger: int = 0
    lost: int = 0
    hit: int = 0
    lost_count: int = 0
    item_cont: int = 1

    POS = (("ts", 0, 40), ("channel", 40, 3), ("speed", 43, 1), ("par_err", 44, 1),
           ("gap_err", 45, 1), ("win_err", 46, 1), ("cut", 47, 1), ("over", 48, 1),
           ("inv", 49, 1), ("trigger", 55, 1), ("lost", 56, 1), ("hit", 57, 1),
           ("lost_count", 58, 3), ("item_cont", 63, 1))
    # reserved bits 54:50, 62:61

    def pack(self):
        value = 0
        for name, lsb, width in self.POS:
            value |= (int(getattr(self, name)) & ((1 << width) - 1)) << lsb
        return value

    @classmethod
    def unpack(cls, value):
        return cls(**{name: (value >> lsb) & ((1 << width) - 1) for name, lsb, width in cls.POS})

    def flags(self):
        return "".join(c for c, bit in (("P", self.par_err), ("G", self.gap_err),
                                        ("W", self.win_err), ("C", self.cut), ("O", self.over),
                                        ("I", self.inv), ("T", self.trigger), ("L", self.lost),
                                        ("H", self.hit)) if bit) or "-"


@dataclass
class Data:
    """oa_data_t (spec 6)."""
    word: int = 0
    label: int = 0
    count: int = 0
    item_cont: int = 0

    POS = (("word", 0, 32), ("label", 32, 8), ("count", 40, 6), ("item_cont", 63, 1))

    def pack(self):
        value = 0
        for name, lsb, width in self.POS:
            value |= (int(getattr(self, name)) & ((1 << width) - 1)) << lsb
        return value

    @classmethod
    def unpack(cls, value):
        return cls(**{name: (value >> lsb) & ((1 << width) - 1) for name, lsb, width in cls.POS})


HEAD_RESERVED = (0x1F << 50) | (0x3 << 61)
DATA_RESERVED = ((1 << 64) - 1) & ~((1 << 46) - 1) & ~(1 << 63)


def rec_str(value, head=None):
    head = (value >> 63) & 1 if head is None else head
    if head:
        h = Head.unpack(value)
        return f"head ch{h.channel} ts={h.ts} sp={h.speed} {h.flags()} lc={h.lost_count}"
    d = Data.unpack(value)
    return f"data word={d.word:#010x} label={d.label:03o} count={d.count}"


@dataclass
class HeldWord:
    """oa_word_t (spec 4.7, 12)."""
    ts: int = 0
    speed: int = 0
    word: int = 0
    count: int = 0
    par_err: int = 0
    gap_err: int = 0
    win_err: int = 0
    cut: int = 0
    over: int = 0
    inv: int = 0
    hit: int = 0
    trigger: int = 0
    capt: int = 0
    lbl_drop: int = 0
    sdi_drop: int = 0

    # first = most significant
    LAYOUT = (("ts", 40), ("speed", 1), ("word", 32), ("count", 6), ("par_err", 1),
              ("gap_err", 1), ("win_err", 1), ("cut", 1), ("over", 1), ("inv", 1), ("hit", 1),
              ("trigger", 1), ("capt", 1), ("lbl_drop", 1), ("sdi_drop", 1))
    WIDTH = 90

    def pack(self):
        value = 0
        for name, width in self.LAYOUT:
            value = (value << width) | (int(getattr(self, name)) & ((1 << width) - 1))
        return value

    @classmethod
    def unpack(cls, value):
        kwargs, shift = {}, cls.WIDTH
        for name, width in cls.LAYOUT:
            shift -= width
            kwargs[name] = (value >> shift) & ((1 << width) - 1)
        return cls(**kwargs)

    def records(self, channel):
        head = Head(ts=self.ts, channel=channel, speed=self.speed, par_err=self.par_err,
                    gap_err=self.gap_err, win_err=self.win_err, cut=self.cut, over=self.over,
                    inv=self.inv, trigger=self.trigger, hit=self.hit, item_cont=1)
        data = Data(word=self.word, label=label_of(self.word), count=self.count, item_cont=0)
        return head.pack(), data.pack()


# ------------------------------------------------------------------ units
class LineFilter:
    """oa_line_filter (spec 3.2)."""

    def __init__(self, length=FILT_LEN):
        self.length = length
        self.reset()

    def reset(self):
        self.out = NULL
        self.cand = NULL
        self.cnt = 0

    def step(self, raw):
        sym = self.out
        if raw == self.out:
            self.cnt = 0
        elif self.cnt != 0 and raw != self.cand:
            self.cand, self.cnt = raw, 1
        elif self.cnt >= self.length - 1:
            self.out, self.cnt = raw, 0
        else:
            self.cand, self.cnt = raw, (self.cnt + 1) & 0xFF
        return sym

    def horizon(self, raw):
        """Cycles from now in which only ``cnt`` changes (inputs held)."""
        if raw == self.out:
            return None if self.cnt == 0 else 0
        if self.cnt == 0 or raw != self.cand:
            return 0
        return max(self.length - 1 - self.cnt, 0)


class PatMatch:
    """oa_pat_match (spec 5.2)."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.pat_hit = 0
        self._last = None

    @staticmethod
    def match(cfg, word):
        mword = mword_of(word)
        return int(any((cfg.pat_en >> i) & 1 and ((mword ^ value) & mask) == 0
                       for i, (value, mask) in enumerate(cfg.pat)))

    def step(self, cfg, word):
        out = self.pat_hit
        key = (id(cfg), word)
        if key != self._last:
            self._last = key
            self._cfg = cfg     # keeps id(cfg) unique while cached
            self._value = self.match(cfg, word)
        self.pat_hit = self._value
        return out


class WordRx:
    """oa_word_rx (spec 4.3 to 4.7, 5.1): timers, decoder, checks, hit,
    capt, stale and the held word. ``front`` gives ``idle`` (for the shadow)
    from the flops and this cycle's symbol; ``back`` does the rest."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.sym_q = NULL
        self.lvl = 0
        self.bt = 0
        self.state = OFF
        self.k = 0
        self.word = 0
        self.ts_w = 0
        self.gap_err = self.over = self.win_err = self.cut = self.inv = 0
        self.ref_ok = 0
        self.stale = self.hit_done = self.trig = self.capt = 0
        self.since_arm = SINCE_ARM_MAX
        self.span = 0
        self.span32 = 0
        self.ref32 = 0
        self.speed_q = SPEED_HIGH
        self.valid = 0
        self.held = HeldWord()

    def signature(self):
        """Every flop but the free-running counters lvl, bt, span and since_arm."""
        return (self.sym_q, self.state, self.k, self.word, self.ts_w, self.gap_err, self.over,
                self.win_err, self.cut, self.inv, self.ref_ok, self.stale, self.hit_done,
                self.trig, self.capt, self.valid, self.held, self.span32, self.ref32,
                self.speed_q)

    def edges(self, sym):
        chg = sym != self.sym_q
        return {"chg": chg,
                "lead": self.sym_q == NULL and band(sym),
                "trail": band(self.sym_q) and sym == NULL,
                "swap": band(self.sym_q) and band(sym) and chg,
                "bad": sym == BAD and self.sym_q != BAD}

    def front(self, sym, cfg):
        e = self.edges(sym)
        idle = int((not cfg.enable) or self.state in (OFF, SYNC)
                   or (self.state == GAP and not e["lead"] and not e["bad"]))
        return idle, e

    def in_word(self):
        return self.state in (PULSE, RZ, INV)

    def inflight(self):
        return int((self.in_word() and self.capt and not self.stale)
                   or (self.valid and self.held.capt))

    def back(self, sym, cfg, e, pat_hit, ts, arm_start, capture, fire, ready):
        lvl, bt = self.lvl, self.bt
        state = self.state
        window = int(bool(arm_start) or self.since_arm < C_LAT)
        out = {"idle": None, "word": self.word, "inflight": self.inflight(),
               "valid": self.valid, "wd": self.held, "state": state, "k": self.k,
               "sym": sym}
        # decoder row
        start = bit = end = False
        start_by_bad = False
        check_pulse = check_bit = win = cut = False
        inv_now = False
        nxt = state
        if not cfg.enable:
            nxt = OFF
        elif cfg.speed != self.speed_q:
            # the first cycle under a new speed: no row acts (spec 4.4)
            nxt = SYNC
        elif state == OFF:
            nxt = SYNC
        elif state == SYNC:
            if sym == NULL and not e["chg"] and lvl >= cfg.null_max:
                nxt = GAP
        elif state == GAP:
            if e["lead"]:
                start = bit = True
                nxt = PULSE
            elif e["bad"]:
                start = start_by_bad = True
                inv_now = True
                nxt = INV
        elif state == PULSE:
            if e["trail"] and self.k == 32:
                check_pulse = end = True
                nxt = GAP
            elif e["trail"]:
                check_pulse = True
                nxt = RZ
            elif e["swap"]:
                win = end = True
                nxt = SYNC
            elif e["bad"]:
                inv_now = True
                nxt = INV
            elif not e["chg"] and lvl >= cfg.null_max:
                win = cut = end = True
                nxt = SYNC
        elif state == RZ:
            if e["lead"]:
                check_bit = bit = True
                nxt = PULSE
            elif e["bad"]:
                inv_now = True
                nxt = INV
            elif not e["chg"] and lvl >= cfg.null_max:
                cut = end = True
                nxt = GAP
        elif state == INV:
            if e["chg"] or lvl >= cfg.null_max:
                end = True
                nxt = SYNC
        complete_end = end and state == PULSE and e["trail"]
        # flag values as set by this cycle
        if start:
            k, word = 0, 0
            win_err = cut_f = inv = 0
            if self.ref32:
                gap_short = 31 * (bt + GAP_MRG[cfg.speed]) < 5 * self.span32
            else:
                gap_short = bt < cfg.gap_min
            gap_err = int(bool(self.ref_ok) and gap_short) if not start_by_bad else 0
            over = int(bool(self.ref_ok) and lvl < cfg.null_max) if not start_by_bad else 0
            stale_now = window
            hit_done, trig_f, capt_f = 0, 0, 0
        else:
            k, word = self.k, self.word
            win_err, cut_f, inv = self.win_err, self.cut, self.inv
            gap_err, over = self.gap_err, self.over
            stale_now = int(bool(self.stale) or bool(arm_start))
            hit_done, trig_f, capt_f = self.hit_done, self.trig, self.capt
        win_now = False
        if check_pulse and (lvl < cfg.pulse_min or lvl > cfg.pulse_max):
            win_now = True
        if check_bit and (bt < cfg.bit_min or bt > cfg.bit_max):
            win_now = True
        if win:
            win_now = True
        if win_now:
            win_err = 1
        if cut:
            cut_f = 1
        if inv_now:
            inv = 1
        if bit:
            b = int(sym == ONE)
            word = (word & ~(1 << k)) | (b << k)
            k += 1
        count = k
        par_err = int(end and count == 32 and xor32(word) == 0)
        pat_now = end and count == 32 and bool(pat_hit)
        over_now = start and not start_by_bad and over
        gap_now = start and not start_by_bad and gap_err
        cond = ((TE_INV if inv_now else 0) | (TE_OVER if over_now else 0)
                | (TE_CUT if cut else 0) | (TE_WIN if win_now else 0)
                | (TE_GAP if gap_now else 0) | (TE_PAR if par_err else 0))
        # in a start cycle the previous word's hit_done does not count
        hit_now = int((not stale_now) and (start or not hit_done)
                      and (bool(cond & cfg.trig_en) or pat_now))
        out.update({"hit": hit_now, "start": int(start), "end": int(end),
                    "complete_end": int(complete_end), "stale_now": stale_now,
                    "window": window, "cond": cond, "pat_now": int(pat_now),
                    "count": count, "word_now": word, "par_err": par_err, "next": nxt})
        keep = end and not stale_now
        out["keep"] = int(keep)
        if keep:
            hit = int(hit_done or hit_now)
            held = HeldWord(ts=self.ts_w,
                            speed=cfg.speed, word=word, count=count, par_err=par_err,
                            gap_err=gap_err, win_err=win_err, cut=cut_f, over=over, inv=inv,
                            hit=hit, trigger=int(trig_f or (hit_now and fire)),
                            capt=int(capt_f or capture),
                            lbl_drop=int(cfg.lbl_filt and count >= 8 and not hit
                                         and not (cfg.labels >> label_of(word)) & 1),
                            sdi_drop=int(cfg.sdi_filt and count >= 10 and not hit
                                         and not (cfg.sdi_pass >> ((word >> 8) & 3)) & 1))
            out["new_wd"] = held
            # spec 4.7: the decoder asserts this never happens
            out["overrun"] = int(bool(self.valid) and not ready)
        # flop updates
        if start:
            self.ts_w = (ts - C_LAT) & TS_MASK
            self.stale = window
            self.hit_done = hit_now
            self.trig = int(hit_now and fire)
            self.capt = int(hit_now and capture)
        else:
            self.stale = int(bool(self.stale) or bool(arm_start))
            self.hit_done = int(bool(self.hit_done) or bool(hit_now))
            self.trig = int(bool(self.trig) or (hit_now and fire))
            self.capt = int(bool(self.capt) or (hit_now and capture))
        self.k, self.word = k, word
        self.win_err, self.cut, self.inv = win_err, cut_f, inv
        self.gap_err, self.over = gap_err, over
        if keep:
            self.held = out["new_wd"]
            self.valid = 1
        elif ready or arm_start:
            # an arm discards a held word (spec 4.5, 4.7)
            self.valid = 0
        # span32 / ref32 at the 32nd leading edge (the bit row of RZ with k == 31)
        if check_bit and k == 32:
            self.span32 = self.span
            self.ref32 = int(self.span != SPAN_MAX)
        if start:
            self.ref32 = 0
        self.span = 1 if start else min(self.span + 1, SPAN_MAX)
        self.speed_q = cfg.speed
        if nxt in (OFF, SYNC):
            self.ref_ok = 0
        elif bit:
            self.ref_ok = 1
        self.state = nxt
        self.since_arm = 0 if arm_start else min(self.since_arm + 1, SINCE_ARM_MAX)
        self.lvl = 1 if e["chg"] else min(lvl + 1, TIMER_MAX)
        self.bt = 1 if e["lead"] else min(bt + 1, TIMER_MAX)
        self.sym_q = sym
        return out

    def horizon(self, cfg):
        """Cycles from now, the symbol held, in which no timer row can act."""
        if not cfg.enable:
            return None if self.state == OFF else 0
        if self.state == OFF:
            return 0
        if self.state == GAP or (self.state == SYNC and self.sym_q != NULL):
            return None
        return max(cfg.null_max - self.lvl, 0)


class CfgShadow:
    """oa_cfg_shadow (spec 2.2): pending copy, flags, active clamped channel
    parts, the label table latched at an arm."""

    def __init__(self, n_ch=N_CH_DEFAULT):
        self.n_ch = n_ch
        self.reset()

    def reset(self):
        self.pending_ch = [ChCfg() for _ in range(N_CH_CFG)]
        self.pending_glb = GlbCfg()
        self.pend = [0] * self.n_ch
        self.active = [clamp(ChCfg()) for _ in range(self.n_ch)]
        self._refresh()

    def _refresh(self):
        self.pending_clamped = [clamp(self.pending_ch[c]) for c in range(self.n_ch)]
        self.pending_keys = [p.key() for p in self.pending_clamped]
        self.active_keys = [a.key() for a in self.active]

    def signature(self):
        return (tuple(self.pend), tuple(self.active_keys), tuple(self.pending_keys),
                id(self.pending_glb))

    def comb(self, idle):
        same = [int(self.pending_keys[c] == self.active_keys[c]) for c in range(self.n_ch)]
        adopt = [int(self.pend[c] and (idle[c] or same[c])) for c in range(self.n_ch)]
        change = [int(adopt[c] and not same[c]) for c in range(self.n_ch)]
        return {"same": same, "adopt": adopt, "change": change, "pend": list(self.pend)}

    def update(self, comb, apply):
        """apply: None or (list of ChCfg, GlbCfg) with apply_i high."""
        dirty = apply is not None
        for c in range(self.n_ch):
            if comb["change"][c]:
                self.active[c] = self.pending_clamped[c].copy()
                dirty = True
        if apply is not None:
            chans, glb = apply
            self.pending_ch = [(chans[c] if c < len(chans) else ChCfg()).copy()
                               for c in range(N_CH_CFG)]
            self.pending_glb = replace(glb)
            self.pend = [1] * self.n_ch
        else:
            self.pend = [int(self.pend[c] and not comb["adopt"][c]) for c in range(self.n_ch)]
        if dirty:
            self._refresh()


class RecPack:
    """oa_rec_pack (spec 7.1)."""

    def __init__(self, n_ch=N_CH_DEFAULT):
        self.n_ch = n_ch
        self.reset()

    def reset(self):
        self.cnt = 0
        self.head = 0
        self.data = 0
        self.capt = 0
        self.last = self.n_ch - 1
        self.channel = 0

    def signature(self):
        return (self.cnt, self.head, self.data, self.capt, self.last)

    def grant_of(self, valid):
        if self.cnt > 1:
            return None
        for offset in range(1, self.n_ch + 1):
            c = (self.last + offset) % self.n_ch
            if valid[c]:
                return c
        return None

    @staticmethod
    def store_of(wd):
        return int(not wd.sdi_drop and not wd.lbl_drop)

    def step(self, valid, wd):
        grant = self.grant_of(valid)
        push = int(self.cnt != 0)
        out = {"ready": [int(c == grant) for c in range(self.n_ch)], "grant": grant,
               "push": push, "push_rec": (self.head if self.cnt == 2 else self.data) if push
               else 0, "push_len": 2, "push_capt": int(push and self.capt),
               "is_head": int(self.cnt == 2), "channel": self.channel, "store": None}
        if grant is not None:
            self.last = grant
            store = self.store_of(wd[grant])
            out["store"] = store
            if store:
                self.head, self.data = wd[grant].records(grant)
                self.capt = wd[grant].capt
                self.channel = grant
                self.cnt = 2
            else:
                self.cnt = 0
        elif push:
            self.cnt -= 1
        return out


# ------------------------------------------------------------------ the whole block
class Word:
    """One word the model ended: its cycles, its fields and its fate."""

    def __init__(self, channel, cycle, out, start_cycle, hit_cycle):
        self.channel = channel
        self.end_cycle = cycle
        self.start_cycle = start_cycle
        self.hit_cycle = hit_cycle
        self.complete_end = out["complete_end"]
        self.kept = out["keep"]
        self.stale = out["stale_now"]
        self.wd = out.get("new_wd")
        self.count = out["count"]
        self.word = out["word_now"]
        self.stored = None         # the packer's store decision at the grant

    def __repr__(self):
        wd = self.wd
        return (f"Word(ch{self.channel} c{self.start_cycle}..{self.end_cycle} "
                f"count={self.count} word={self.word:#010x} kept={self.kept} "
                f"{'' if wd is None else Head(par_err=wd.par_err, gap_err=wd.gap_err, win_err=wd.win_err, cut=wd.cut, over=wd.over, inv=wd.inv, hit=wd.hit, trigger=wd.trigger).flags()})")


class Push:
    def __init__(self, cycle, session, record, kind, capt, state, head):
        self.cycle, self.session, self.record = cycle, session, record
        self.kind, self.capt, self.state, self.head = kind, capt, state, head


class A429Chain:
    """odeon_a429 as a whole: N_CH channels (filter, decoder, matcher), the
    shadow, the packer, capture_model.CtrlModel (N_HIT = N_CH) and
    capture_model.RingModel with ITEM_MAX = 2, per cycle (spec 8).

    The writer is not modelled (as spi_model.SpiChain): the ring is read as
    soon as it offers entries, and entries are committed as ``freed`` says
    (None: every entry read is committed in the next cycle).

    ``run`` takes the inputs as changes: ``raw``: [(cycle, hi vector, lo
    vector)] (the sample cycle s, spec 3.1: the pair shows in cycle s + 2);
    ``applies``: {cycle: (list of ChCfg, GlbCfg)}; ``arm``: [(cycle,
    value)]; ``freed``: a function of the cycle and ``freed_points``, the
    cycles at which it changes; ``bus_err``: [(cycle, value)]. Results:
    ``trig`` changes [(cycle, value)], ``words`` (every word ended),
    ``hits`` [(cycle, channel mask)], ``pushes``, ``retained`` per capture,
    ``arms`` (arm_start cycles), ``firings`` (cycles), ``idle_cycles``."""

    def __init__(self, n_ch=N_CH_DEFAULT, pre_depth_param=32, filt_len=FILT_LEN):
        self.n_ch = n_ch
        self.pre_depth_param = pre_depth_param
        self.filters = [LineFilter(filt_len) for _ in range(n_ch)]
        self.rx = [WordRx() for _ in range(n_ch)]
        self.match = [PatMatch() for _ in range(n_ch)]
        self.shadow = CfgShadow(n_ch)
        self.pack = RecPack(n_ch)
        self.ctrl = capture_model.CtrlModel(n_ch)
        self.ring = capture_model.RingModel(
            pre_depth_param, item_max=ITEM_MAX,
            depth=capture_model.buffer_depth(pre_depth_param, n_ch, ITEM_MAX))

    def signature(self):
        ring = self.ring
        return (tuple(f.out for f in self.filters), tuple(f.cand for f in self.filters),
                tuple(r.signature() for r in self.rx), tuple(m.pat_hit for m in self.match),
                self.shadow.signature(), self.pack.signature(), self.ctrl.signature(),
                ring.wp, ring.rp, ring.cp, ring.drops, ring.ovf, ring.mid, ring.item_keep,
                ring.item_busy, self.readable)

    def run(self, raw, applies, arm, end_cycle, freed=None, freed_points=(), bus_err=(),
            jump=True, trace=None):
        n_ch = self.n_ch
        mask = (1 << n_ch) - 1
        # input changes by the cycle in which they take effect
        sync_at = {}
        for s, hi, lo in raw:
            sync_at[s + 2] = (hi & mask, lo & mask)
        arm_at = {c: v for c, v in arm}
        err_at = {c: v for c, v in bus_err}
        # freed(n + 1) is read in cycle n
        events = sorted(set(sync_at) | set(applies) | set(arm_at) | set(err_at)
                        | {p - 1 for p in freed_points})
        ev_index = 0
        hi_v = lo_v = 0
        arm_v = err_v = 0
        self.readable = 0
        self.retained = {}
        self.words, self.hits, self.pushes = [], [], []
        self.trig = [(0, 0)]
        self.arms, self.firings = [], []
        self.overruns = []
        self.session = -1
        self.jumped = 0
        starts = [None] * n_ch
        hit_cycles = [None] * n_ch
        self.committed = self.freed_base = 0
        self.head_kind = None
        last_trig = 0
        n = 0
        while n <= end_cycle:
            if n in sync_at:
                hi_v, lo_v = sync_at[n]
            if n in arm_at:
                arm_v = arm_at[n]
            if n in err_at:
                err_v = err_at[n]
            while ev_index < len(events) and events[ev_index] <= n:
                ev_index += 1
            before = self.signature() if jump else None
            ts_before = self.ctrl.ts
            self._step(n, hi_v, lo_v, arm_v, err_v, applies.get(n), freed, starts, hit_cycles,
                       trace)
            # trig_o shows the flop: the value after this edge holds in cycle n + 1
            if self.ctrl.trig != last_trig:
                self.trig.append((n + 1, self.ctrl.trig))
                last_trig = self.ctrl.trig
            n += 1
            if not jump or n > end_cycle:
                continue
            nxt_event = events[ev_index] if ev_index < len(events) else end_cycle + 1
            if nxt_event <= n:
                continue
            if self.signature() != before or self.ctrl.ts != (ts_before + 1) & TS_MASK:
                continue
            if any(r.valid for r in self.rx) or self.pack.cnt:
                continue
            # free-running counters only: how many more cycles stay so
            horizon = nxt_event - n
            cfgs = self.shadow.active
            raw_syms = [(((hi_v >> c) & 1) << 1) | ((lo_v >> c) & 1) for c in range(n_ch)]
            for c in range(n_ch):
                f_h = self.filters[c].horizon(raw_syms[c])
                d_h = self.rx[c].horizon(cfgs[c])
                for h in (f_h, d_h):
                    if h is not None:
                        horizon = min(horizon, h)
            if horizon <= 0:
                continue
            for c in range(n_ch):
                r, f = self.rx[c], self.filters[c]
                r.lvl = min(r.lvl + horizon, TIMER_MAX)
                r.bt = min(r.bt + horizon, TIMER_MAX)
                r.since_arm = min(r.since_arm + horizon, SINCE_ARM_MAX)
                r.span = min(r.span + horizon, SPAN_MAX)
                if f.cnt:
                    f.cnt += horizon
            self.ctrl.ts = (self.ctrl.ts + horizon) & TS_MASK
            self.jumped += horizon
            n += horizon
        if self.ctrl.state == CAP_TRIGGERED and self.session >= 0 \
                and self.session not in self.retained:
            self.retained[self.session] = self.ring.contents()
        return self

    def _step(self, n, hi_v, lo_v, arm_v, err_v, apply, freed, starts, hit_cycles, trace):
        ctrl, ring, shadow, pack = self.ctrl, self.ring, self.shadow, self.pack
        n_ch = self.n_ch
        pre = ctrl.comb(arm_v, 1)
        if (pre["state"] == CAP_TRIGGERED and self.session >= 0
                and self.session not in self.retained):
            self.retained[self.session] = ring.contents()
        arm_start = pre["arm_start"]
        cfgs = shadow.active
        syms, fronts = [], []
        for c in range(n_ch):
            raw_sym = (((hi_v >> c) & 1) << 1) | ((lo_v >> c) & 1)
            sym = self.filters[c].step(raw_sym)
            syms.append(sym)
            fronts.append(self.rx[c].front(sym, cfgs[c]))
        sh = shadow.comb([f[0] for f in fronts])
        glb_pending = shadow.pending_glb
        valid = [r.valid for r in self.rx]
        wds = [r.held for r in self.rx]
        pk = pack.step(valid, wds)
        hit_mask = inflight = 0
        outs = []
        for c in range(n_ch):
            rx = self.rx[c]
            word_flop = rx.word
            pat_hit = self.match[c].pat_hit
            o = rx.back(syms[c], cfgs[c], fronts[c][1], pat_hit, ctrl.ts, arm_start,
                        pre["capture"], pre["fire"], pk["ready"][c])
            self.match[c].step(cfgs[c], word_flop)
            outs.append(o)
            if o["start"]:
                starts[c] = n
                hit_cycles[c] = None
            if o["hit"]:
                hit_mask |= 1 << c
                hit_cycles[c] = n
            inflight |= o["inflight"] << c
            if o["end"]:
                self.words.append(Word(c, n, o, starts[c], hit_cycles[c]))
            if o.get("overrun"):
                self.overruns.append((n, c))
        if pk["grant"] is not None:
            # the granted word is the latest kept word of that channel
            for word in reversed(self.words):
                if word.channel == pk["grant"] and word.kept:
                    word.stored = pk["store"]
                    break
        if hit_mask:
            self.hits.append((n, hit_mask))
        wp_before = ring.wp
        draining = pre["state"] in (CAP_TRIGGERED, CAP_FLUSH) and not arm_start
        rd_en = int(draining and self.readable > 0)
        in_hand = (ring.rp - ring.cp) % ring.ptr_mod
        if freed is None:
            want = in_hand
        else:
            want = max(freed(n + 1) - self.freed_base - self.committed, 0)
        commit_len = 0 if arm_start else min(want, in_hand)
        rout = ring.step({"clear": arm_start, "store": pre["store"], "pretrig": pre["pretrig"],
                          "pre_depth": ctrl.glb.pre_depth, "push": pk["push"],
                          "push_rec": pk["push_rec"], "push_len": pk["push_len"],
                          "push_capt": pk["push_capt"], "flush_capt": pre["flush_capt"],
                          "rd_en": rd_en, "commit": int(commit_len > 0),
                          "commit_len": commit_len})
        self.committed += commit_len
        self.readable = rout["avail"] - rd_en
        if pk["push"]:
            assert rout["head"] == pk["is_head"], \
                f"model: cycle {n}: the buffer and the packer disagree on an item's head"
            if self.session >= 0:
                if rout["written"]:
                    kind = "pretrig" if pre["pretrig"] else "post"
                    record = ring.mem[wp_before % ring.depth]
                elif pk["is_head"]:
                    kind = "dropped" if rout["taken"] and not pre["pretrig"] else "discarded"
                    record = pk["push_rec"]
                else:
                    kind = "dropped" if self.head_kind == "dropped" else "discarded"
                    record = pk["push_rec"]
                if pk["is_head"]:
                    self.head_kind = kind
                self.pushes.append(Push(n, self.session, record, kind, pk["push_capt"],
                                        pre["state"], pk["is_head"]))
        out = ctrl.step({"arm": arm_v, "hit": hit_mask, "glb_cfg": glb_pending, "wr_idle": 1,
                         "ring_empty": 1, "bus_err": err_v, "inflight": inflight,
                         "push_capt": pk["push_capt"], "stored": rout["stored"],
                         "stored_trig": rout["stored_trig"],
                         "dropped_trig": rout["dropped_trig"], "comb": pre})
        if out["firing"]:
            self.firings.append(n)
        shadow.update(sh, apply)
        if arm_start:
            self.arms.append(n)
            self.session += 1
            self.committed = 0
            self.freed_base = freed(n + 1) if freed is not None else 0
            self.readable = 0
        if trace is not None:
            trace(n, {"syms": syms, "outs": outs, "pack": pk, "shadow": sh, "ctrl": out,
                      "ring": rout})


class Session:
    """One arm-to-arm stretch: the records that must reach memory."""

    def __init__(self, arm_cycle):
        self.arm_cycle = arm_cycle
        self.glb = None
        self.pretrig, self.post, self.dropped = [], [], []
        self.trigger_cycle = None
        self.retained = []

    @property
    def expected(self):
        if self.trigger_cycle is None:
            return []
        return self.retained + self.post


def sessions_of(chain):
    sessions = [Session(c) for c in chain.arms]
    for index, s in enumerate(sessions):
        later = [f for f in chain.firings if f >= s.arm_cycle
                 and (index + 1 >= len(sessions) or f < sessions[index + 1].arm_cycle)]
        s.trigger_cycle = later[0] if later else None
        if s.trigger_cycle is not None:
            assert index in chain.retained, f"model: no buffer contents at capture {index}"
            s.retained = list(chain.retained[index])
    for p in chain.pushes:
        if p.session < 0:
            continue
        s = sessions[p.session]
        if p.kind == "pretrig":
            s.pretrig.append(p.record)
        elif p.kind == "post":
            s.post.append(p.record)
        elif p.kind == "dropped":
            s.dropped.append((p.cycle, p.record))
    return sessions


def items_of(records):
    """Records grouped into items by item_cont (bit 63)."""
    return capture_model.split_items(records)
