"""Cycle-based reference model of the odeon-spi front end, written from
doc/odeon_spi.rst (sections 2 to 6), not from the RTL: configuration shadow,
line conditioning, decoder, lanes, matcher and record packer. The capture
path (controller and buffer, with a word as one item of up to two records)
is taken from ``capture_model`` (doc/spec.rst sections 5.3, 7, 7.5) in
``SpiChain``.

Timing convention (as capture_model): cycle 0 is the clock period in which
``rst_ni`` rises; cycle k begins with the k-th rising edge after that. The
synchronized value of a line in cycle n is the raw line as sampled by rising
edge n - 1 (spec 3.1), 1 in cycles 0 and 1.
"""
from dataclasses import dataclass, field, fields, replace

from model import capture_model
from model.ot_types import CAP_FLUSH, CAP_TRIGGERED, GlbCfg

TS_SYNC_LATENCY = 2
TS_W = 40
TS_MASK = (1 << TS_W) - 1
# A record keeps timestamp bits 33:0 (spec 6.1).
REC_TS_W = 34
REC_TS_MASK = (1 << REC_TS_W) - 1
# A word is one item of the capture path: one record per line, at most two
# (spec 6.2, doc/spec.rst 7.5).
ITEM_MAX = 2
WORD_W = 16
PAT_WORDS = 4
WIDTH_MIN, WIDTH_MAX = 4, 16
REC_BOTH, REC_MOSI, REC_MISO = 0, 1, 2
LINE_MOSI, LINE_MISO = 0, 1
IDLE, ACTIVE = 0, 1
STRAY_MAX = 65535
SINCE_ARM_MAX = 31
# Line bit positions in the harness's 4-bit vector of raw lines.
SCLK, CS, MOSI, MISO = 0, 1, 2, 3


@dataclass
class BusCfg:
    """os_bus_cfg_t, raw (as applied; ``clamp`` gives the active copy)."""
    enable: int = 0
    mode: int = 0
    cs_pol: int = 0
    lsb_first: int = 0
    width: int = 8
    filter_len: int = 0
    rec_lines: int = REC_BOTH
    pat_len: int = 0
    pat_mosi: list = field(default_factory=lambda: [0] * PAT_WORDS)
    mask_mosi: list = field(default_factory=lambda: [0] * PAT_WORDS)
    pat_miso: list = field(default_factory=lambda: [0] * PAT_WORDS)
    mask_miso: list = field(default_factory=lambda: [0] * PAT_WORDS)
    trig_partial_en: int = 0
    trig_word_n: int = 0

    # The harness's flat vector, LSB first (tests/spi/tb_odeon_spi.sv).
    FLAT = (("enable", 1), ("mode", 2), ("cs_pol", 1), ("lsb_first", 1), ("width", 5),
            ("filter_len", 4), ("rec_lines", 2), ("pat_len", 3), ("pat_mosi", 64),
            ("mask_mosi", 64), ("pat_miso", 64), ("mask_miso", 64), ("trig_partial_en", 1),
            ("trig_word_n", 8))
    FLAT_W = 284

    def flat(self):
        value, shift = 0, 0
        for name, width in self.FLAT:
            item = getattr(self, name)
            if isinstance(item, list):
                for word in item:
                    value |= (int(word) & 0xFFFF) << shift
                    shift += WORD_W
            else:
                value |= (int(item) & ((1 << width) - 1)) << shift
                shift += width
        return value

    def key(self):
        return tuple(tuple(getattr(self, f.name)) if isinstance(getattr(self, f.name), list)
                     else getattr(self, f.name) for f in fields(self))

    def copy(self):
        return replace(self, pat_mosi=list(self.pat_mosi), mask_mosi=list(self.mask_mosi),
                       pat_miso=list(self.pat_miso), mask_miso=list(self.mask_miso))


def clamp(raw):
    """Spec 2.1: width into 4..16, pat_len 5..7 to 4, rec_lines 3 to BOTH; the
    rest copied as it is (field widths applied as the struct holds them)."""
    cfg = raw.copy()
    cfg.enable &= 1
    cfg.mode &= 3
    cfg.cs_pol &= 1
    cfg.lsb_first &= 1
    width = raw.width & 0x1F
    cfg.width = min(max(width, WIDTH_MIN), WIDTH_MAX)
    cfg.filter_len &= 0xF
    cfg.rec_lines = REC_BOTH if (raw.rec_lines & 3) == 3 else raw.rec_lines & 3
    cfg.pat_len = min(raw.pat_len & 7, 4)
    for name in ("pat_mosi", "mask_mosi", "pat_miso", "mask_miso"):
        setattr(cfg, name, [w & 0xFFFF for w in getattr(raw, name)])
    cfg.trig_partial_en &= 1
    cfg.trig_word_n &= 0xFF
    return cfg


@dataclass
class SpiRecord:
    """os_rec_t (spec 6.1)."""
    ts: int = 0
    stray: int = 0
    data: int = 0
    count: int = 0
    trigger: int = 0
    lost: int = 0
    line: int = 0
    lost_count: int = 0
    partial: int = 0
    sof: int = 0
    item_cont: int = 0

    POS = (("ts", 0, REC_TS_W), ("stray", 34, 1), ("data", 35, 16), ("count", 51, 4),
           ("trigger", 55, 1), ("lost", 56, 1), ("line", 57, 1), ("lost_count", 58, 3),
           ("partial", 61, 1), ("sof", 62, 1), ("item_cont", 63, 1))

    def pack(self):
        value = 0
        for name, lsb, width in self.POS:
            value |= (int(getattr(self, name)) & ((1 << width) - 1)) << lsb
        return value

    @classmethod
    def unpack(cls, value):
        return cls(**{name: (value >> lsb) & ((1 << width) - 1) for name, lsb, width in cls.POS})

    def __str__(self):
        flags = "".join(c for c, bit in (("T", self.trigger), ("L", self.lost),
                                         ("P", self.partial), ("S", self.sof),
                                         ("X", self.stray), ("C", self.item_cont)) if bit)
        return (f"{'MISO' if self.line else 'MOSI'} ts={self.ts} data={self.data:#06x} "
                f"bits={self.count + 1} {flags or '-'} lc={self.lost_count}")


def rec_str(value):
    return str(SpiRecord.unpack(value))


# ------------------------------------------------------------------ units
class LineFilter:
    """os_line_filter (spec 3.2)."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.out = 1
        self.cnt = 0

    def step(self, sync, length):
        if length == 0:
            self.out, self.cnt = sync, 0
            return sync
        line = self.out
        if sync == self.out:
            self.cnt = 0
        elif self.cnt >= length - 1:
            self.out, self.cnt = sync, 0
        else:
            self.cnt = (self.cnt + 1) & 0xF
        return line

    def holds(self, sync, length):
        """The filter holds a line change: the synchronized line differs
        from the output (spec 2.2); a filter of length 0 holds nothing."""
        return int(length != 0 and sync != self.out)


class Lane:
    """os_lane (spec 4.3): data and running element match of one data line."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.data = 0
        self.run = [1] * PAT_WORDS

    def comb(self, line, pat, mask, bit, idx):
        ok = [int(not ((mask[i] >> idx) & 1) or line == ((pat[i] >> idx) & 1))
              for i in range(PAT_WORDS)]
        data_o = (self.data | (line << idx)) if bit else self.data
        match = [self.run[i] & (1 if not bit else ok[i]) for i in range(PAT_WORDS)]
        return data_o, match

    def update(self, data_o, match, bit, clr):
        if clr:
            self.data, self.run = 0, [1] * PAT_WORDS
        elif bit:
            self.data, self.run = data_o, list(match)


class Decoder:
    """os_decoder (spec 4.1, 4.2, 4.4, 4.5, 4.6). Split in two halves so the
    shadow's adoption can use ``idle`` of this cycle: ``front`` (edges, CS,
    start, idle) and ``back`` (the rest, given ``change``)."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.sclk_prev = 1
        self.cs_prev = 1
        self.state = IDLE
        self.k = 0
        self.wnum = 0
        self.ts_word = 0
        self.since_arm = SINCE_ARM_MAX
        self.stale = 0
        self.stray_cnt = 0
        self.stray_pend = 0
        self.len_prev = 0

    def front(self, sclk, cs, cfg):
        edge = int(sclk != self.sclk_prev)
        samp = edge & int(sclk == int(cfg.mode in (0, 3)))
        act = int(cs == cfg.cs_pol)
        act_prev = int(self.cs_prev == cfg.cs_pol)
        start = cfg.enable & int(self.state == IDLE) & act & (1 - act_prev)
        idle = int(not cfg.enable or (self.state == IDLE and not start))
        return {"edge": edge, "samp": samp, "act": act, "start": start, "idle": idle}

    def back(self, sclk, cs, cfg, fr, change, ts, arm_start):
        width = cfg.width
        in_xfer = fr["start"] | int(self.state == ACTIVE and fr["act"])
        release = int(self.state == ACTIVE and not fr["act"])
        bit = in_xfer & fr["samp"]
        full = bit & int(self.k == width - 1)
        partial = release & int(self.k != 0)
        word_clr = full | release | change
        xfer_clr = release | change
        idx = self.k if cfg.lsb_first else width - 1 - self.k
        # C of this cycle (spec 4.4): the least delay the filter can have had
        # for the level it shows now, the shorter of this cycle's and the
        # previous cycle's length; the one ts_word is corrected with, so a
        # word's staleness follows its own timestamp when filter_len changes
        # near an arm.
        c_lat = TS_SYNC_LATENCY + min(cfg.filter_len, self.len_prev)
        window = int(bool(arm_start) or self.since_arm < c_lat)
        first_bit = bit & int(self.k == 0)
        # only the first-bit cycle compares with C; later cycles only see a new arm
        word_stale = window if first_bit else int(bool(self.stale or arm_start))
        done = full | partial
        # spec 4.5: any edge outside a transfer (CS inactive, the release
        # cycle, CS active in IDLE waiting for an assertion edge)
        stray_edge = cfg.enable & fr["edge"] & (1 - in_xfer)
        out = {"in_xfer": in_xfer, "release": release, "bit": bit, "idx": idx & 0xF,
               "full": full, "partial": partial, "word_clr": word_clr, "xfer_clr": xfer_clr,
               "word_stale": word_stale, "wnum": self.wnum, "done": done,
               "valid": done & (1 - word_stale), "ts": self.ts_word,
               "count": (width - 1) if full else (self.k - 1) & 0xF,
               "sof": int(self.wnum == 0), "stray": self.stray_pend,
               "stray_edge": stray_edge, "stray_cnt": self.stray_cnt, "state": self.state,
               "k": self.k, "first_bit": first_bit, "c_lat": c_lat}
        # flop updates
        if first_bit:
            self.ts_word = (ts - c_lat) & TS_MASK
        self.since_arm = 0 if arm_start else min(self.since_arm + 1, SINCE_ARM_MAX)
        if word_clr:
            self.stale = 0
        elif bit or self.k != 0:
            self.stale = word_stale
        if arm_start:
            self.stray_cnt = 0
        elif stray_edge:
            self.stray_cnt = min(self.stray_cnt + 1, STRAY_MAX)
        # spec 4.5: an arm clears the count and the pending flag, and a
        # stray edge in the arm cycle is neither counted nor flagged
        self.stray_pend = 0 if arm_start else \
            int(stray_edge or (self.stray_pend and not (done and out["sof"])))
        self.len_prev = cfg.filter_len
        self.state = ACTIVE if fr["start"] else IDLE if release else self.state
        self.k = 0 if word_clr else (self.k + 1) & 0xF if bit else self.k
        self.wnum = 0 if xfer_clr else min(self.wnum + 1, 255) if full else self.wnum
        self.sclk_prev = sclk
        self.cs_prev = cs
        return out


class TrigMatch:
    """os_trig_match (spec 5.1)."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.prog = [0, 0, 0]

    def step(self, cfg, dec, mosi_match, miso_match, fire):
        m = [mosi_match[i] & miso_match[i] for i in range(PAT_WORDS)]
        lp = cfg.pat_len
        full, partial = dec["full"], dec["partial"]
        if lp == 0:
            pat_hit = 0
        elif lp == 1:
            pat_hit = full & m[0]
        else:
            pat_hit = full & self.prog[lp - 2] & m[lp - 1]
        nth_hit = full & int(cfg.trig_word_n != 0 and dec["wnum"] == cfg.trig_word_n - 1)
        part_hit = partial & cfg.trig_partial_en
        hit = int(bool(pat_hit or nth_hit or part_hit)) & (1 - dec["word_stale"])
        if dec["xfer_clr"]:
            self.prog = [0, 0, 0]
        elif full:
            self.prog = [m[0], self.prog[0] & m[1], self.prog[1] & m[2]]
        return {"hit": hit, "trigger": hit & fire, "pat_hit": pat_hit, "nth_hit": nth_hit,
                "part_hit": part_hit}


class RecPack:
    """os_rec_pack (spec 6.2): with ``rec_lines`` BOTH a word is an item of
    two records, its MOSI record the head with ``item_cont`` and ``push_len``
    2; with one line an item of one record, ``push_len`` 1."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.word = None
        self.capt = 0
        self.todo = 0
        self.first = 0

    def record(self, line):
        w = self.word
        # the MOSI record is followed by the MISO one exactly when both are owed
        item_cont = int(line == LINE_MOSI and self.todo == 3)
        return SpiRecord(ts=w["ts"] & REC_TS_MASK, stray=w["stray"],
                         data=w["mosi"] if line == LINE_MOSI else w["miso"], count=w["count"],
                         trigger=w["trigger"] & self.first, lost=0, line=line, lost_count=0,
                         partial=w["partial"], sof=w["sof"], item_cont=item_cont).pack()

    def step(self, word_valid, word, capture, rec_lines):
        push = int(self.todo != 0)
        # push_len: 2 while both records are owed (the MOSI record of a BOTH
        # word), else 1 (spec 6.2); the buffer reads it with a head only
        out = {"push": push, "push_rec": 0, "push_capt": push & self.capt,
               "inflight": self.capt & int(self.todo != 0), "line": None, "word": self.word,
               "head": push & self.first, "push_len": 2 if self.todo == 3 else 1}
        if push:
            line = LINE_MOSI if self.todo & 1 else LINE_MISO
            out["push_rec"] = self.record(line)
            out["line"] = line
        if word_valid:
            self.word = dict(word)
            self.capt = capture
            self.todo = {REC_BOTH: 3, REC_MOSI: 1, REC_MISO: 2}[rec_lines]
            self.first = 1
        elif push:
            self.todo &= ~(1 if self.todo & 1 else 2)
            self.first = 0
        return out


class CfgShadow:
    """os_cfg_shadow (spec 2.2): pending copy, flag, active clamped bus part."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.pending_bus = BusCfg()
        self.pending_glb = GlbCfg()
        self.pend = 0
        self.active = clamp(BusCfg())
        # clamp(pending) and the keys compared by ``same``, kept with the copies
        self.pending_clamped = clamp(self.pending_bus)
        self.pending_key = self.pending_clamped.key()
        self.active_key = self.active.key()

    def comb(self, idle):
        same = int(self.pending_key == self.active_key)
        adopt = self.pend & int(bool(idle or same))
        change = adopt & (1 - same)
        return {"same": same, "adopt": adopt, "change": change}

    def update(self, comb, apply):
        if comb["change"]:
            self.active = self.pending_clamped.copy()
            self.active_key = self.pending_key
        if apply is not None:
            self.pending_bus, self.pending_glb = apply[0].copy(), replace(apply[1])
            self.pending_clamped = clamp(self.pending_bus)
            self.pending_key = self.pending_clamped.key()
            self.pend = 1
        elif comb["adopt"]:
            self.pend = 0


class FrontEnd:
    """The SPI units of odeon_spi together, one cycle per ``step``."""

    def __init__(self):
        self.filters = [LineFilter() for _ in range(4)]
        self.shadow = CfgShadow()
        self.dec = Decoder()
        self.lanes = [Lane(), Lane()]
        self.match = TrigMatch()
        self.pack = RecPack()

    def reset(self):
        for unit in self.filters + self.lanes + [self.shadow, self.dec, self.match, self.pack]:
            unit.reset()

    def step(self, sync, apply, ts, arm_start, fire, capture):
        """sync: the four synchronized lines (bit SCLK, CS, MOSI, MISO);
        apply: None or (BusCfg, GlbCfg) with cfg_apply_i high in this cycle."""
        cfg = self.shadow.active
        # spec 2.2: a change is adopted only while no filter holds a line change
        held = int(any(self.filters[i].holds((sync >> i) & 1, cfg.filter_len)
                       for i in range(4)))
        cond = [self.filters[i].step((sync >> i) & 1, cfg.filter_len) for i in range(4)]
        sclk, cs, mosi, miso = cond
        fr = self.dec.front(sclk, cs, cfg)
        sh = self.shadow.comb(fr["idle"] & (1 - held))
        # a changing apply waits at an idle point only for a filter
        held_change = held & fr["idle"] & self.shadow.pend & (1 - sh["same"])
        glb_pending = self.shadow.pending_glb
        dec = self.dec.back(sclk, cs, cfg, fr, sh["change"], ts, arm_start)
        lane_out = []
        for lane, line, pat, mask in ((self.lanes[0], mosi, cfg.pat_mosi, cfg.mask_mosi),
                                      (self.lanes[1], miso, cfg.pat_miso, cfg.mask_miso)):
            data_o, match = lane.comb(line, pat, mask, dec["bit"], dec["idx"])
            lane.update(data_o, match, dec["bit"], dec["word_clr"])
            lane_out.append((data_o, match))
        trig = self.match.step(cfg, dec, lane_out[0][1], lane_out[1][1], fire)
        word = {"ts": dec["ts"], "mosi": lane_out[0][0], "miso": lane_out[1][0],
                "count": dec["count"], "partial": dec["partial"], "sof": dec["sof"],
                "stray": dec["stray"], "trigger": trig["trigger"]}
        pk = self.pack.step(dec["valid"], word, capture, cfg.rec_lines)
        self.shadow.update(sh, apply)
        return {"cond": cond, "cfg": cfg, "dec": dec, "shadow": sh, "trig": trig, "word": word,
                "pack": pk, "glb_pending": glb_pending, "stray_cnt": dec["stray_cnt"],
                "held_change": held_change}


# ------------------------------------------------------------------ top
def sync_lines(raw_at_edge, n_cycles):
    """Synchronized 4-bit values per cycle from the raw values sampled at each
    rising edge (index k = edge k, k >= 1)."""
    out = [0xF] * (n_cycles + 1)
    for n in range(2, n_cycles + 1):
        out[n] = raw_at_edge[n - 1]
    return out


class Word:
    """One word the model completed (done cycle, fields, and whether it was
    recorded)."""

    def __init__(self, cycle, dec, word, trig, cfg, first_bit_cycle, c_first=None):
        self.cycle = cycle
        self.full = dec["full"]
        self.partial = dec["partial"]
        self.valid = dec["valid"]
        self.stale = dec["word_stale"]
        self.count = dec["count"]
        self.sof = dec["sof"]
        self.stray = dec["stray"]
        self.wnum = dec["wnum"]
        self.ts = dec["ts"]
        self.mosi = word["mosi"]
        self.miso = word["miso"]
        self.hit = trig["hit"]
        self.trigger = trig["trigger"]
        self.width = cfg.width
        self.lsb_first = cfg.lsb_first
        self.filter_len = cfg.filter_len
        self.first_bit_cycle = first_bit_cycle
        # C of the first-bit cycle (spec 4.4), the timestamp's correction
        self.c_first = c_first

    def __repr__(self):
        return (f"Word(c{self.cycle} {'P' if self.partial else 'F'} bits={self.count + 1} "
                f"mosi={self.mosi:#x} miso={self.miso:#x} hit={self.hit} trig={self.trigger} "
                f"stale={self.stale} wnum={self.wnum})")


class Push:
    def __init__(self, cycle, session, record, kind, capt, state):
        self.cycle, self.session, self.record = cycle, session, record
        self.kind, self.capt, self.state = kind, capt, state


class SpiChain:
    """odeon_spi as a whole: FrontEnd, capture_model.CtrlModel (N_CH = 1) and
    capture_model.RingModel with ITEM_MAX = 2 and the packer's ``push_len``
    (spec 7, doc/spec.rst 7.1 and 7.5), per cycle. ``run`` returns per-cycle
    outputs, completed words and pushes with what the buffer did with them;
    ``retained`` then holds, per capture, the buffer's records when the
    controller entered TRIGGERED (the pre-trigger records that reach memory
    first, whole words only).

    The writer is not modelled: the ring is read as soon as it has entries
    for the writer (a reader at least as early as the writer), and entries
    are committed as ``freed`` says, so ``held`` is what the writer's OKAY
    responses leave."""

    def __init__(self, pre_depth_param=32):
        self.pre_depth_param = pre_depth_param
        self.retained = {}

    def run(self, sync, applies, arm, end_cycle, freed=None, bus_err=None):
        """sync: per-cycle synchronized lines; applies: {cycle: (BusCfg,
        GlbCfg)}; arm: per-cycle arm_i; freed(cycle): entries freed by OKAY
        responses by the start of that cycle, counted from any point up to
        the arm (what it gives at the arm is taken as 0); None: memory keeps
        up, every entry read is committed in the next cycle; bus_err: per
        cycle (the controller's bus error input), default 0."""
        fe = FrontEnd()
        ctrl = capture_model.CtrlModel(1)
        ring = capture_model.RingModel(self.pre_depth_param, item_max=ITEM_MAX)
        self.retained = {}
        outs, words, pushes = [], [], []
        session = -1
        committed = freed_base = 0
        # entries the ring surely offers the writer in this cycle: last
        # cycle's avail less last cycle's read (avail never falls otherwise)
        readable = 0
        head_kind = None
        first_bit_cycle = c_first = None
        for n in range(end_cycle + 1):
            pre = ctrl.comb(arm[n], 1)
            if (pre["state"] == CAP_TRIGGERED and session >= 0
                    and session not in self.retained):
                self.retained[session] = ring.contents()
            res = fe.step(sync[n], applies.get(n), ctrl.ts, pre["arm_start"], pre["fire"],
                          pre["capture"])
            dec, pk = res["dec"], res["pack"]
            if dec["first_bit"]:
                first_bit_cycle, c_first = n, dec["c_lat"]
            if dec["done"]:
                has_bits = dec["k"] or dec["full"]
                words.append(Word(n, dec, res["word"], res["trig"], res["cfg"],
                                  first_bit_cycle if has_bits else None,
                                  c_first if has_bits else None))
            draining = pre["state"] in (CAP_TRIGGERED, CAP_FLUSH) and not pre["arm_start"]
            rd_en = int(draining and readable > 0)
            in_hand = (ring.rp - ring.cp) % ring.ptr_mod
            want = in_hand if freed is None else max(freed(n + 1) - freed_base - committed, 0)
            commit_len = 0 if pre["arm_start"] else min(want, in_hand)
            wp_before = ring.wp
            rout = ring.step({"clear": pre["arm_start"], "store": pre["store"],
                              "pretrig": pre["pretrig"], "pre_depth": ctrl.glb.pre_depth,
                              "push": pk["push"], "push_rec": pk["push_rec"],
                              "push_len": pk["push_len"],
                              "push_capt": pk["push_capt"], "flush_capt": pre["flush_capt"],
                              "rd_en": rd_en, "commit": int(commit_len > 0),
                              "commit_len": commit_len})
            committed += commit_len
            readable = rout["avail"] - rd_en
            if pk["push"]:
                assert rout["head"] == pk["head"], \
                    f"model: cycle {n}: the buffer and the packer disagree on an item's head"
            if pk["push"] and session >= 0:
                if rout["written"]:
                    assert (ring.wp - wp_before) % ring.ptr_mod == 1
                    kind = "pretrig" if pre["pretrig"] else "post"
                    # as written, with the lost fields the buffer filled in
                    record = ring.mem[wp_before % ring.depth]
                elif pk["head"]:
                    kind = "dropped" if rout["taken"] and not pre["pretrig"] else "discarded"
                    record = pk["push_rec"]
                else:
                    # the rest of an item follows its head's fate (doc/spec.rst 7.5)
                    kind = "dropped" if head_kind == "dropped" else "discarded"
                    record = pk["push_rec"]
                if pk["head"]:
                    head_kind = kind
                pushes.append(Push(n, session, record, kind, pk["push_capt"], pre["state"]))
            out = ctrl.step({"arm": arm[n], "hit": res["trig"]["hit"],
                             "glb_cfg": res["glb_pending"], "wr_idle": 1, "ring_empty": 1,
                             "bus_err": bus_err[n] if bus_err else 0,
                             "inflight": pk["inflight"], "push_capt": pk["push_capt"],
                             "stored": rout["stored"], "stored_trig": rout["stored_trig"],
                             "dropped_trig": rout["dropped_trig"]})
            out["stray_cnt"] = res["stray_cnt"]
            out["cond"] = res["cond"]
            out["adopt"] = res["shadow"]["adopt"]
            out["change"] = res["shadow"]["change"]
            out["held_change"] = res["held_change"]
            out["dec_state"] = dec["state"]
            out["ring_held"] = rout["held"]
            outs.append(out)
            if out["arm_start"]:
                session += 1
                committed = 0
                # responses up to the arm cycle belong to the capture before it
                freed_base = freed(n + 1) if freed is not None else 0
                readable = 0
        if ctrl.state == CAP_TRIGGERED and session >= 0 and session not in self.retained:
            self.retained[session] = ring.contents()
        return outs, words, pushes


class Session:
    """One arm-to-arm stretch: the records that must reach memory."""

    def __init__(self, arm_cycle, glb, pre_depth_param):
        self.arm_cycle = arm_cycle
        self.glb = glb
        self.pre_depth_param = pre_depth_param
        self.pretrig, self.post, self.dropped = [], [], []
        self.trigger_cycle = None
        # the buffer's records at the trigger (SpiChain.retained)
        self.retained = []

    @property
    def expected(self):
        # Nothing reaches memory before the trigger (the writer drains only
        # from TRIGGERED on).
        if self.trigger_cycle is None:
            return []
        return self.retained + self.post


def items_of(records):
    """Records grouped into items by ``item_cont`` (doc/spec.rst 7.5): each
    item ends with a record whose bit 63 is 0; an unfinished last item is
    returned as it is."""
    items, current = [], []
    for value in records:
        current.append(value)
        if not SpiRecord.unpack(value).item_cont:
            items.append(current)
            current = []
    if current:
        items.append(current)
    return items


def sessions_of(outs, pushes, pre_depth_param=32, retained=None):
    """Sessions from a run of SpiChain; retained: its ``retained``."""
    sessions = []
    for n, out in enumerate(outs):
        if out["arm_start"]:
            sessions.append(Session(n, None, pre_depth_param))
        if sessions and sessions[-1].trigger_cycle is None and out["firing"]:
            sessions[-1].trigger_cycle = n
    for index, s in enumerate(sessions):
        # the latched copy shows from the cycle after the arm
        nxt = s.arm_cycle + 1
        s.glb = GlbCfg.unpack(outs[nxt]["glb_cfg"]) if nxt < len(outs) else GlbCfg()
        if s.trigger_cycle is not None:
            assert retained is not None and index in retained, \
                f"model: no buffer contents at the trigger of capture {index}"
            s.retained = list(retained[index])
    for p in pushes:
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
