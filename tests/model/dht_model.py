"""Cycle-based reference model of the odeon-dht front end, written from
doc/odeon_dht.rst (sections 2 to 7), not from the RTL: configuration shadow
with the clamp, synchronizer, line filter, pulse timer, reader, value
decoder and record packer. The capture path (controller and buffer, a
reading as one item of two records) is taken from ``capture_model``
(doc/spec.rst sections 5.3, 7, 7.5) in ``DhtChain``.

Timing convention (as capture_model): cycle 0 is the clock period in which
``rst_ni`` rises; cycle k begins with the k-th rising edge after that. The
synchronized value of a line in cycle n is the raw line as sampled by rising
edge n - 1 (spec 3.1), 1 in cycles 0 and 1.
"""
from dataclasses import dataclass, field, fields, replace
from types import SimpleNamespace

from model import capture_model
from model.ot_types import CAP_FLUSH, CAP_TRIGGERED, GlbCfg

N_CH_DEFAULT = 4
CH_MAX = 8
CLK_PER_US_DEFAULT = 50
TS_SYNC_LATENCY = 2
TS_W = 40
TS_MASK = (1 << TS_W) - 1
ITEM_MAX = 2
N_BITS = 40
US_MAX = 65535
SINCE_ARM_MAX = 127
VAL_W = 17
FMT_DHT22, FMT_DHT11 = 0, 1
# Reader states (oh_rd_state_e).
OFF, WAIT_IDLE, IDLE, START, REL, RESP_LO, RESP_HI, BIT_LO, BIT_HI, END_LO = range(10)
STATE_NAMES = ("OFF", "WAIT_IDLE", "IDLE", "START", "REL", "RESP_LO", "RESP_HI", "BIT_LO",
               "BIT_HI", "END_LO")
IN_READING = (START, REL, RESP_LO, RESP_HI, BIT_LO, BIT_HI, END_LO)
# Phase codes (oh_phase_e).
P_START, P_REL, P_RESP_LO, P_RESP_HI, P_BIT_LO, P_BIT_HI, P_END_LO = range(7)
# Trigger enables, oh_trig_en_t bit positions.
EN_HUM_HI, EN_HUM_LO, EN_TEMP_HI, EN_TEMP_LO, EN_CKS, EN_NO_RESP, EN_WIN, EN_CUT, EN_TMO = \
    range(9)
EN_NAMES = ("hum_hi", "hum_lo", "temp_hi", "temp_lo", "cks", "no_resp", "win", "cut", "tmo")
# oh_cmp_t bits: temp_lo 3, temp_hi 2, hum_lo 1, hum_hi 0.
CMP_HUM_HI, CMP_HUM_LO, CMP_TEMP_HI, CMP_TEMP_LO = 1, 2, 4, 8

TIME_FIELDS = ("start_min", "start_max", "rel_min", "rel_max", "resp_min", "resp_max",
               "lo_min", "lo_max", "hi_min", "hi_max", "thr", "idle", "tmo")
# Default windows (spec 4.2), the clamp's values for a field of 0.
DEFAULTS = {
    FMT_DHT22: dict(start_min=795, start_max=20005, rel_min=15, rel_max=205, resp_min=70,
                    resp_max=90, lo_min=40, lo_max=60, hi_min=17, hi_max=80, thr=49,
                    idle=100, tmo=25000),
    FMT_DHT11: dict(start_min=17995, start_max=30000, rel_min=15, rel_max=45, resp_min=70,
                    resp_max=90, lo_min=40, lo_max=60, hi_min=17, hi_max=80, thr=49,
                    idle=100, tmo=40000),
}


def signed(value, width=VAL_W):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


@dataclass
class ChCfg:
    """oh_ch_cfg_t, as applied (``clamp`` gives the active copy). The value
    thresholds are signed integers."""
    enable: int = 0
    fmt: int = FMT_DHT22
    start_min: int = 0
    start_max: int = 0
    rel_min: int = 0
    rel_max: int = 0
    resp_min: int = 0
    resp_max: int = 0
    lo_min: int = 0
    lo_max: int = 0
    hi_min: int = 0
    hi_max: int = 0
    thr: int = 0
    idle: int = 0
    tmo: int = 0
    trig_en: int = 0
    hum_hi_thr: int = 0
    hum_lo_thr: int = 0
    temp_hi_thr: int = 0
    temp_lo_thr: int = 0

    # Packed order, first field at the most significant end (spec 2.1).
    LAYOUT = (("enable", 1), ("fmt", 1), ("start_min", 16), ("start_max", 16),
              ("rel_min", 8), ("rel_max", 8), ("resp_min", 8), ("resp_max", 8),
              ("lo_min", 8), ("lo_max", 8), ("hi_min", 8), ("hi_max", 8), ("thr", 8),
              ("idle", 8), ("tmo", 16), ("trig_en", 9), ("hum_hi_thr", VAL_W),
              ("hum_lo_thr", VAL_W), ("temp_hi_thr", VAL_W), ("temp_lo_thr", VAL_W))
    WIDTH = 207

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
            raw = (value >> shift) & ((1 << width) - 1)
            kwargs[name] = signed(raw) if name.endswith("_thr") else raw
        return cls(**kwargs)

    def norm(self):
        """Field values as the struct holds them (widths applied, thresholds signed)."""
        return ChCfg.unpack(self.pack())

    def key(self):
        return tuple(getattr(self.norm(), f.name) for f in fields(self))

    def copy(self):
        return replace(self)


assert sum(w for _, w in ChCfg.LAYOUT) == ChCfg.WIDTH


def clamp(raw):
    """Spec 2.1: every time field of 0 takes the format's default."""
    cfg = raw.norm()
    for name in TIME_FIELDS:
        if getattr(cfg, name) == 0:
            setattr(cfg, name, DEFAULTS[cfg.fmt][name])
    return cfg


def pack_cfg(chans, glb):
    """oh_cfg_t: ch[7] at the most significant end, glb at the least."""
    chans = list(chans) + [ChCfg()] * (CH_MAX - len(chans))
    value = 0
    for ch in reversed(chans):
        value = (value << ChCfg.WIDTH) | ch.pack()
    return (value << GlbCfg.WIDTH) | glb.pack()


CFG_WIDTH = CH_MAX * ChCfg.WIDTH + GlbCfg.WIDTH


def pack_ch_cfgs(chans):
    """oh_ch_cfg_t [N-1:0] (element N-1 at the most significant end)."""
    value = 0
    for ch in reversed(list(chans)):
        value = (value << ChCfg.WIDTH) | ch.pack()
    return value


# ------------------------------------------------------------------ records
@dataclass
class Reading:
    """oh_reading_t (the held reading)."""
    ts: int = 0
    fmt: int = 0
    raw: int = 0
    count: int = 0
    cks_err: int = 0
    no_resp: int = 0
    win_err: int = 0
    cut: int = 0
    tmo: int = 0
    err_phase: int = 0
    err_bit: int = 0
    hit: int = 0
    trigger: int = 0
    capt: int = 0

    LAYOUT = (("ts", 40), ("fmt", 1), ("raw", 40), ("count", 6), ("cks_err", 1),
              ("no_resp", 1), ("win_err", 1), ("cut", 1), ("tmo", 1), ("err_phase", 3),
              ("err_bit", 6), ("hit", 1), ("trigger", 1), ("capt", 1))
    WIDTH = 104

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


assert sum(w for _, w in Reading.LAYOUT) == Reading.WIDTH

HEAD_POS = (("ts", 0, 40), ("channel", 40, 3), ("fmt", 43, 1), ("cks_err", 44, 1),
            ("no_resp", 45, 1), ("win_err", 46, 1), ("cut", 47, 1), ("tmo", 48, 1),
            ("count", 49, 6), ("trigger", 55, 1), ("lost", 56, 1), ("hit", 57, 1),
            ("lost_count", 58, 3), ("rsvd", 61, 2), ("item_cont", 63, 1))
DATA_POS = (("raw", 0, 40), ("err_phase", 40, 3), ("err_bit", 43, 6), ("rsvd_lo", 49, 6),
            ("trigger", 55, 1), ("lost", 56, 1), ("rsvd_mid", 57, 1), ("lost_count", 58, 3),
            ("rsvd", 61, 2), ("item_cont", 63, 1))


def pack_fields(pos, **values):
    value = 0
    for name, lsb, width in pos:
        value |= (int(values.get(name, 0)) & ((1 << width) - 1)) << lsb
    return value


def unpack_fields(pos, value):
    return SimpleNamespace(**{name: (value >> lsb) & ((1 << width) - 1)
                              for name, lsb, width in pos})


def head_of(reading, channel):
    return pack_fields(HEAD_POS, ts=reading.ts, channel=channel, fmt=reading.fmt,
                       cks_err=reading.cks_err, no_resp=reading.no_resp,
                       win_err=reading.win_err, cut=reading.cut, tmo=reading.tmo,
                       count=reading.count, trigger=reading.trigger, hit=reading.hit,
                       item_cont=1)


def data_of(reading):
    return pack_fields(DATA_POS, raw=reading.raw, err_phase=reading.err_phase,
                       err_bit=reading.err_bit)


def rec_str(value):
    if (value >> 63) & 1:
        h = unpack_fields(HEAD_POS, value)
        flags = "".join(c for c, bit in (("K", h.cks_err), ("N", h.no_resp), ("W", h.win_err),
                                         ("C", h.cut), ("O", h.tmo), ("T", h.trigger),
                                         ("H", h.hit), ("L", h.lost)) if bit)
        return (f"head ch{h.channel} ts={h.ts} fmt={h.fmt} count={h.count} {flags or '-'} "
                f"lc={h.lost_count}")
    d = unpack_fields(DATA_POS, value)
    return f"data raw={d.raw:#012x} phase={d.err_phase} bit={d.err_bit}"


def decode_values(raw, fmt):
    """(hum, temp) of spec 4.4 as signed integers in 0.1 units."""
    b = [(raw >> (32 - 8 * i)) & 0xFF for i in range(5)]
    if fmt == FMT_DHT22:
        hum = (b[0] << 8) | b[1]
        mag = (raw >> 8) & 0x7FFF
        temp = -mag if (raw >> 23) & 1 else mag
    else:
        hum = 10 * b[0] + b[1]
        temp = 10 * b[2] + b[3]
    return hum, temp


def raw_sum(raw):
    return sum((raw >> (32 - 8 * i)) & 0xFF for i in range(4)) & 0xFF


# ------------------------------------------------------------------ units
class LineFilter:
    """oh_line_filter (spec 3.2)."""

    def __init__(self, length=CLK_PER_US_DEFAULT):
        self.length = length
        self.reset()

    def reset(self):
        self.out = 1
        self.cnt = 0

    def step(self, sync):
        line = self.out
        if sync == self.out:
            self.cnt = 0
        elif self.cnt >= self.length - 1:
            self.out, self.cnt = sync, 0
        else:
            self.cnt = (self.cnt + 1) & 0x3F
        return line


class PulseTimer:
    """oh_pulse_timer (spec 4.1): ``comb`` gives fall, rise and us of this
    cycle, ``update`` the edge."""

    def __init__(self, clk_per_us=CLK_PER_US_DEFAULT):
        self.p = clk_per_us
        self.reset()

    def reset(self):
        self.line_q = 1
        self.sub = 0
        self.us = 0

    def comb(self, line):
        fall = int(self.line_q == 1 and line == 0)
        rise = int(self.line_q == 0 and line == 1)
        return {"fall": fall, "rise": rise, "us": self.us}

    def update(self, line):
        edge = int(line != self.line_q)
        self.line_q = line
        if edge:
            self.sub, self.us = 1, 0
        elif self.sub == self.p - 1:
            self.sub, self.us = 0, min(self.us + 1, US_MAX)
        else:
            self.sub = (self.sub + 1) & 0x3F


class ValueDec:
    """oh_value_dec (spec 4.4): registered sum, hum, temp, cmp."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.sum = 0
        self.hum = 0
        self.temp = 0
        self.cmp = 0
        # cycles the inputs have been unchanged (the flops settle after two)
        self.steady = 0
        self.last_in = None

    def outputs(self):
        return {"sum": self.sum, "hum": self.hum, "temp": self.temp, "cmp": self.cmp}

    def update(self, cfg, raw):
        key = (raw, id(cfg))
        self.steady = self.steady + 1 if key == self.last_in else 0
        self.last_in = key
        hum, temp = decode_values(raw, cfg.fmt)
        cmp = (int(self.temp < signed(cfg.temp_lo_thr)) << 3
               | int(self.temp > signed(cfg.temp_hi_thr)) << 2
               | int(self.hum < signed(cfg.hum_lo_thr)) << 1
               | int(self.hum > signed(cfg.hum_hi_thr)))
        self.sum = raw_sum(raw)
        self.hum = signed(hum)
        self.temp = signed(temp)
        self.cmp = cmp


class Reader:
    """oh_reader (spec 4.3, 4.5, 4.6, 4.7, 5.1). ``comb`` gives idle of this
    cycle (for the shadow), ``step`` the rest and the flop updates."""

    def __init__(self, clk_per_us=CLK_PER_US_DEFAULT):
        self.p = clk_per_us
        self.c_lat = TS_SYNC_LATENCY + clk_per_us
        self.reset()

    def reset(self):
        self.state = OFF
        self.k = 0
        self.raw = 0
        self.cks_err = self.no_resp = self.win_err = self.cut = self.tmo = 0
        self.err_phase = 0
        self.err_bit = 0
        self.ts_rd = 0
        self.stale = 0
        self.hit_done = 0
        self.trig = 0
        self.capt = 0
        self.since_arm = SINCE_ARM_MAX
        self.held = Reading()
        self.valid = 0

    def idle(self, fall, cfg):
        return int(not cfg.enable or self.state in (OFF, WAIT_IDLE)
                   or (self.state == IDLE and not fall))

    def inflight(self):
        return int((self.state in IN_READING and self.capt and not self.stale)
                   or (self.valid and self.held.capt))

    def step(self, line, fall, rise, us, cfg, dec, ts, arm_start, capture, fire, ready):
        """One cycle. cfg: active (clamped) settings; dec: the decoder's
        outputs (flops); ready: the packer's grant of this channel."""
        edge = fall | rise
        state = self.state
        window = int(bool(arm_start) or self.since_arm < self.c_lat)
        stale_now = int(bool(self.stale or arm_start))
        out = {"state": state, "idle": self.idle(fall, cfg), "inflight": self.inflight(),
               "valid": self.valid, "rd": self.held, "raw": self.raw, "k": self.k,
               "start": 0, "end": 0, "keep": 0, "last_bit": 0, "win_now": 0,
               "end_kind": None, "stale_now": stale_now, "window": window}
        nxt = state
        start = end = last_bit = win_now = cks_now = 0
        tmo_end = cut_end = no_resp_end = 0
        check = None
        bit = None
        if not cfg.enable:
            # spec 4.3: no row acts, the next state is OFF
            nxt = OFF
        elif state == OFF:
            nxt = WAIT_IDLE
        else:
            if state == WAIT_IDLE:
                if line and not edge and us >= cfg.idle:
                    nxt = IDLE
            elif state == IDLE:
                if fall:
                    start, nxt = 1, START
            elif state == START:
                if rise:
                    check, nxt = (cfg.start_min, cfg.start_max, P_START), REL
                elif not edge and us >= cfg.tmo:
                    tmo_end, nxt = 1, WAIT_IDLE
            elif state == REL:
                if fall:
                    check, nxt = (cfg.rel_min, cfg.rel_max, P_REL), RESP_LO
                elif not edge and us > cfg.rel_max:
                    no_resp_end, nxt = 1, IDLE
            elif state == RESP_LO:
                if rise:
                    check, nxt = (cfg.resp_min, cfg.resp_max, P_RESP_LO), RESP_HI
                elif not edge and us >= cfg.tmo:
                    tmo_end, nxt = 1, WAIT_IDLE
            elif state == RESP_HI:
                if fall:
                    check, nxt = (cfg.resp_min, cfg.resp_max, P_RESP_HI), BIT_LO
                elif not edge and us >= cfg.idle:
                    cut_end, nxt = 1, IDLE
            elif state == BIT_LO:
                if rise:
                    check, nxt = (cfg.lo_min, cfg.lo_max, P_BIT_LO), BIT_HI
                elif not edge and us >= cfg.tmo:
                    tmo_end, nxt = 1, WAIT_IDLE
            elif state == BIT_HI:
                if fall:
                    check = (cfg.hi_min, cfg.hi_max, P_BIT_HI)
                    bit = int(us >= cfg.thr)
                    last_bit = int(self.k == N_BITS - 1)
                    nxt = END_LO if last_bit else BIT_LO
                elif not edge and us >= cfg.idle:
                    cut_end, nxt = 1, IDLE
            elif state == END_LO:
                if rise:
                    check, nxt = (cfg.lo_min, cfg.lo_max, P_END_LO), IDLE
                    end = 1
                elif not edge and us >= cfg.tmo:
                    tmo_end, nxt = 1, WAIT_IDLE
        end = int(bool(end or tmo_end or cut_end or no_resp_end))
        # the reading's flags as this cycle leaves them
        win_err, err_phase, err_bit = self.win_err, self.err_phase, self.err_bit
        if check is not None:
            lo, hi, phase = check
            win_now = int(us < lo or us > hi)
            if win_now:
                if not self.win_err:
                    err_phase, err_bit = phase, self.k
                win_err = 1
        raw, k, cks_err = self.raw, self.k, self.cks_err
        if bit is not None:
            raw = raw | (bit << (N_BITS - 1 - self.k))
            k = self.k + 1
            if last_bit:
                cks_now = int(dec["sum"] != (raw & 0xFF))
                cks_err = cks_now
        cmp = dec["cmp"] if last_bit else 0
        cond = (cmp & 0xF) | cks_now << EN_CKS | no_resp_end << EN_NO_RESP | \
            win_now << EN_WIN | cut_end << EN_CUT | tmo_end << EN_TMO
        hit_now = int(not start and not stale_now and not self.hit_done
                      and bool(cond & cfg.trig_en))
        keep = int(end and not stale_now)
        out.update({"start": start, "end": end, "keep": keep, "last_bit": last_bit,
                    "win_now": win_now, "hit": hit_now, "cond": cond, "cks_now": cks_now,
                    "end_kind": "tmo" if tmo_end else "cut" if cut_end else
                    "no_resp" if no_resp_end else "complete" if end else None})
        assert not (keep and self.valid and not ready), \
            "model: a reading ends while the previous one of its channel is still held"
        # ------------------------------------------------ flop updates
        if keep:
            self.held = Reading(ts=self.ts_rd, fmt=cfg.fmt, raw=raw, count=k, cks_err=cks_err,
                                no_resp=self.no_resp | no_resp_end, win_err=win_err,
                                cut=self.cut | cut_end, tmo=self.tmo | tmo_end,
                                err_phase=err_phase, err_bit=err_bit,
                                hit=self.hit_done | hit_now,
                                trigger=self.trig | (hit_now & fire),
                                capt=self.capt | capture)
            self.valid = 1
        elif ready:
            self.valid = 0
        if start:
            self.ts_rd = (ts - self.c_lat) & TS_MASK
            self.stale = window
            self.k = 0
            self.raw = 0
            self.cks_err = self.no_resp = self.win_err = self.cut = self.tmo = 0
            self.err_phase = self.err_bit = 0
            self.hit_done = self.trig = self.capt = 0
        else:
            self.stale = stale_now
            self.raw, self.k, self.cks_err = raw, k, cks_err
            self.win_err, self.err_phase, self.err_bit = win_err, err_phase, err_bit
            self.no_resp |= no_resp_end
            self.cut |= cut_end
            self.tmo |= tmo_end
            self.hit_done |= hit_now
            self.trig |= hit_now & fire
            self.capt |= hit_now & capture
        self.since_arm = 0 if arm_start else min(self.since_arm + 1, SINCE_ARM_MAX)
        self.state = nxt
        return out


class CfgShadow:
    """oh_cfg_shadow (spec 2.2)."""

    def __init__(self, n_ch=N_CH_DEFAULT):
        self.n_ch = n_ch
        self.reset()

    def reset(self):
        self.pending = [ChCfg() for _ in range(CH_MAX)]
        self.pending_glb = GlbCfg()
        self.pend = [0] * self.n_ch
        self.active = [clamp(ChCfg()) for _ in range(self.n_ch)]
        self.pending_clamped = [clamp(ChCfg()) for _ in range(self.n_ch)]

    def comb(self, idle):
        out = []
        for c in range(self.n_ch):
            same = int(self.pending_clamped[c].key() == self.active[c].key())
            adopt = self.pend[c] & int(bool(idle[c] or same))
            out.append({"same": same, "adopt": adopt, "change": adopt & (1 - same),
                        "new": self.pending_clamped[c]})
        return out

    def update(self, comb, apply):
        for c in range(self.n_ch):
            if comb[c]["change"]:
                self.active[c] = self.pending_clamped[c].copy()
        if apply is not None:
            chans, glb = apply
            chans = list(chans) + [ChCfg()] * (CH_MAX - len(chans))
            self.pending = [ch.norm() for ch in chans]
            self.pending_glb = replace(glb)
            self.pending_clamped = [clamp(self.pending[c]) for c in range(self.n_ch)]
            self.pend = [1] * self.n_ch
        else:
            for c in range(self.n_ch):
                if comb[c]["adopt"]:
                    self.pend[c] = 0


class RecPack:
    """oh_rec_pack (spec 7.1)."""

    def __init__(self, n_ch=N_CH_DEFAULT):
        self.n_ch = n_ch
        self.reset()

    def reset(self):
        self.cnt = 0
        self.head = 0
        self.data = 0
        self.capt = 0
        self.last = self.n_ch - 1

    def grant(self, valid):
        if self.cnt > 1:
            return None
        for offset in range(1, self.n_ch + 1):
            c = (self.last + offset) % self.n_ch
            if (valid >> c) & 1:
                return c
        return None

    def comb(self, valid):
        granted = self.grant(valid)
        push = int(self.cnt != 0)
        return {"granted": granted, "ready": 0 if granted is None else 1 << granted,
                "push": push, "push_rec": self.head if self.cnt == 2 else self.data,
                "push_len": 2, "push_capt": push & self.capt, "head": int(self.cnt == 2),
                "cnt": self.cnt}

    def update(self, comb, readings):
        granted = comb["granted"]
        if granted is not None:
            rd = readings[granted]
            self.head = head_of(rd, granted)
            self.data = data_of(rd)
            self.capt = rd.capt
            self.cnt = 2
            self.last = granted
        elif comb["push"]:
            self.cnt -= 1


class FrontEnd:
    """The DHT units of odeon_dht together, one cycle per ``step``;
    ``quiet_span`` and ``skip`` jump over cycles in which only counters
    move (a simulation speed-up, exact: the cycles skipped are those in
    which no filter, edge, timer row, adoption or hand-off acts)."""

    def __init__(self, n_ch=N_CH_DEFAULT, clk_per_us=CLK_PER_US_DEFAULT):
        self.n_ch = n_ch
        self.p = clk_per_us
        self.filters = [LineFilter(clk_per_us) for _ in range(n_ch)]
        self.timers = [PulseTimer(clk_per_us) for _ in range(n_ch)]
        self.readers = [Reader(clk_per_us) for _ in range(n_ch)]
        self.decs = [ValueDec() for _ in range(n_ch)]
        self.shadow = CfgShadow(n_ch)
        self.pack = RecPack(n_ch)

    def quiet_span(self, sync, limit):
        """Cycles from now (at most ``limit``, the synchronized lines being
        ``sync`` throughout) in which only counters move."""
        if any(self.shadow.pend) or self.pack.cnt:
            return 0
        span = limit
        p = self.p
        for c in range(self.n_ch):
            flt, tmr, rdr, dec = self.filters[c], self.timers[c], self.readers[c], self.decs[c]
            cfg = self.shadow.active[c]
            if rdr.valid or dec.steady < 2 or tmr.line_q != flt.out:
                return 0
            if (sync >> c) & 1 != flt.out:
                # the filter counts towards L: its flip cycle is run normally
                span = min(span, flt.length - 1 - flt.cnt)
            state = rdr.state
            if not cfg.enable:
                if state != OFF:
                    return 0
                continue
            if state == OFF:
                return 0
            if state == WAIT_IDLE:
                limit_us = cfg.idle if flt.out else None
            elif state in (START, RESP_LO, BIT_LO, END_LO):
                limit_us = cfg.tmo
            elif state == REL:
                limit_us = cfg.rel_max + 1
            elif state in (RESP_HI, BIT_HI):
                limit_us = cfg.idle
            else:
                limit_us = None
            if limit_us is not None:
                if tmr.us >= limit_us:
                    return 0
                span = min(span, (limit_us - tmr.us) * p - tmr.sub)
            if span <= 0:
                return 0
        return max(span, 0)

    def skip(self, sync, cycles):
        for c in range(self.n_ch):
            flt, tmr, rdr = self.filters[c], self.timers[c], self.readers[c]
            if (sync >> c) & 1 != flt.out:
                flt.cnt += cycles
            else:
                flt.cnt = 0
            total = tmr.sub + cycles
            tmr.sub = total % self.p
            tmr.us = min(tmr.us + total // self.p, US_MAX)
            rdr.since_arm = min(rdr.since_arm + cycles, SINCE_ARM_MAX)

    def step(self, sync, apply, ts, arm_start, capture, fire):
        """sync: the N_CH synchronized lines as a bit vector; apply: None or
        ([ChCfg], GlbCfg) with cfg_apply_i high in this cycle."""
        n = self.n_ch
        lines = [self.filters[c].step((sync >> c) & 1) for c in range(n)]
        tm = [self.timers[c].comb(lines[c]) for c in range(n)]
        idle = [self.readers[c].idle(tm[c]["fall"], self.shadow.active[c]) for c in range(n)]
        sh = self.shadow.comb(idle)
        glb_pending = self.shadow.pending_glb
        valid = sum(self.readers[c].valid << c for c in range(n))
        held = [self.readers[c].held for c in range(n)]
        pk = self.pack.comb(valid)
        rds = []
        for c in range(n):
            cfg = self.shadow.active[c]
            dec = self.decs[c].outputs()
            raw_before = self.readers[c].raw
            rd = self.readers[c].step(lines[c], tm[c]["fall"], tm[c]["rise"], tm[c]["us"], cfg,
                                      dec, ts, arm_start, capture, fire, (pk["ready"] >> c) & 1)
            rd.update(tm[c])
            rd["line"] = lines[c]
            rd["cfg"] = cfg
            self.decs[c].update(cfg, raw_before)
            self.timers[c].update(lines[c])
            rds.append(rd)
        self.pack.update(pk, held)
        self.shadow.update(sh, apply)
        hit = sum(rds[c]["hit"] << c for c in range(n))
        inflight = sum(rds[c]["inflight"] << c for c in range(n))
        return {"lines": lines, "rd": rds, "shadow": sh, "pack": pk, "hit": hit,
                "inflight": inflight, "glb_pending": glb_pending}


# ------------------------------------------------------------------ top
def sync_lines(raw_at_edge, n_cycles, n_ch):
    """Synchronized values per cycle from the raw values sampled at each
    rising edge (index k = edge k, k >= 1): reset value 1 on every line."""
    ones = (1 << n_ch) - 1
    out = [ones] * (n_cycles + 1)
    for n in range(2, n_cycles + 1):
        out[n] = raw_at_edge[n - 1]
    return out


class ReadingEvent:
    """One reading the model saw end (whether it was kept or stale)."""

    def __init__(self, channel, start_cycle, end_cycle, kind, keep, held, hit_cycle,
                 last_bit_cycle, cfg):
        self.channel = channel
        self.start_cycle = start_cycle
        self.end_cycle = end_cycle
        self.kind = kind
        self.keep = keep
        self.held = held
        self.hit_cycle = hit_cycle
        self.last_bit_cycle = last_bit_cycle
        self.cfg = cfg

    def __repr__(self):
        return (f"ReadingEvent(ch{self.channel} c{self.start_cycle}..{self.end_cycle} "
                f"{self.kind} keep={self.keep} hit={self.hit_cycle})")


class Push:
    def __init__(self, cycle, session, record, kind, capt, state):
        self.cycle, self.session, self.record = cycle, session, record
        self.kind, self.capt, self.state = kind, capt, state


class DhtChain:
    """odeon_dht as a whole: FrontEnd, capture_model.CtrlModel (N_HIT =
    N_CH) and capture_model.RingModel with ITEM_MAX = 2, per cycle (as
    spi_model.SpiChain). ``run`` returns the readings, the pushes with what
    the buffer did with them, the cycles in which ``trig_o`` changes, the
    arms and firing events, and (``keep_outs``) every cycle's outputs;
    ``retained`` holds, per capture, the buffer's records when the
    controller entered TRIGGERED. The writer is not modelled: the ring is
    read as soon as it offers entries and committed as ``freed`` says.
    Cycles in which only counters move are jumped over (FrontEnd.quiet_span)."""

    def __init__(self, n_ch=N_CH_DEFAULT, pre_depth_param=32, clk_per_us=CLK_PER_US_DEFAULT):
        self.n_ch = n_ch
        self.pre_depth_param = pre_depth_param
        self.clk_per_us = clk_per_us
        self.retained = {}
        self.fe = None

    @staticmethod
    def _changes(values, end_cycle):
        return [n for n in range(1, end_cycle + 1) if values[n] != values[n - 1]]

    def run(self, raw_at_edge, applies, arm, end_cycle, freed=None, bus_err=None,
            ts_deposit=None, keep_outs=False, freed_marks=()):
        """raw_at_edge: raw line vector sampled by each rising edge; applies:
        {cycle: ([ChCfg], GlbCfg)}; arm: per-cycle arm_i; freed(cycle):
        entries freed by OKAY responses by the start of that cycle; bus_err:
        per-cycle controller bus-error input; ts_deposit: (cycle, value)
        forcing the time base at the start of that cycle; freed_marks: the
        cycles in which freed(cycle + 1) changes (the OKAY responses), so
        that quiet cycles with entries still unacknowledged can be jumped."""
        import bisect
        sync = sync_lines(raw_at_edge, end_cycle, self.n_ch)
        fe = self.fe = FrontEnd(self.n_ch, self.clk_per_us)
        ctrl = capture_model.CtrlModel(self.n_ch)
        ring = capture_model.RingModel(
            self.pre_depth_param, item_max=ITEM_MAX,
            depth=capture_model.buffer_depth(self.pre_depth_param, self.n_ch, ITEM_MAX))
        self.retained = {}
        outs, readings, pushes = [], [], []
        trig_changes, arm_starts, firings, glbs, hit_cycles = [(0, 0)], [], [], [], []
        session = -1
        committed = freed_base = 0
        readable = 0
        head_kind = None
        starts = [None] * self.n_ch
        hits = [None] * self.n_ch
        last_bits = [None] * self.n_ch
        # the cycles at which an input may change: a quiet stretch ends there
        marks = set(self._changes(sync, end_cycle)) | set(self._changes(arm, end_cycle))
        marks |= set(applies)
        if bus_err:
            marks |= set(self._changes(bus_err, end_cycle))
        if ts_deposit is not None:
            marks.add(ts_deposit[0])
        marks |= {c for c in freed_marks if 0 <= c <= end_cycle}
        mark_set = marks
        marks = sorted(marks)
        ctrl_steady = False
        n = 0
        while n <= end_cycle:
            no_commit = ring.rp == ring.cp or (
                freed is not None and freed_marks
                and freed(n + 1) - freed_base - committed <= 0)
            if ctrl_steady and readable == 0 and no_commit and not ring.mid \
                    and (ring.avail_raw() == 0 or ctrl.state not in (CAP_TRIGGERED, CAP_FLUSH)) \
                    and not ctrl.pending(arm[n]) and n not in mark_set:
                nxt = bisect.bisect_right(marks, n)
                limit = (marks[nxt] if nxt < len(marks) else end_cycle + 1) - n
                span = fe.quiet_span(sync[n], limit)
                if span > 0:
                    fe.skip(sync[n], span)
                    ctrl.ts = (ctrl.ts + span) & TS_MASK
                    ctrl.arm_q = int(bool(arm[n]))
                    if keep_outs:
                        outs.extend([outs[-1]] * span)
                    n += span
                    continue
            if ts_deposit is not None and n == ts_deposit[0]:
                ctrl.ts = ts_deposit[1] & TS_MASK
            sig_before = ctrl.signature()
            pre = ctrl.comb(arm[n], 1)
            if (pre["state"] == CAP_TRIGGERED and session >= 0
                    and session not in self.retained):
                self.retained[session] = ring.contents()
            ts_now = ctrl.ts
            res = fe.step(sync[n], applies.get(n), ts_now, pre["arm_start"], pre["capture"],
                          pre["fire"])
            pk = res["pack"]
            for c, rd in enumerate(res["rd"]):
                if rd["start"]:
                    starts[c], hits[c], last_bits[c] = n, None, None
                if rd["hit"]:
                    hits[c] = n
                if rd["last_bit"]:
                    last_bits[c] = n
                if rd["end"]:
                    readings.append(ReadingEvent(c, starts[c], n, rd["end_kind"], rd["keep"],
                                                 fe.readers[c].held if rd["keep"] else None,
                                                 hits[c], last_bits[c], rd["cfg"]))
            draining = pre["state"] in (CAP_TRIGGERED, CAP_FLUSH) and not pre["arm_start"]
            rd_en = int(draining and readable > 0)
            in_hand = (ring.rp - ring.cp) % ring.ptr_mod
            want = in_hand if freed is None else max(freed(n + 1) - freed_base - committed, 0)
            commit_len = 0 if pre["arm_start"] else min(want, in_hand)
            wp_before = ring.wp
            rout = ring.step({"clear": pre["arm_start"], "store": pre["store"],
                              "pretrig": pre["pretrig"], "pre_depth": ctrl.glb.pre_depth,
                              "push": pk["push"], "push_rec": pk["push_rec"],
                              "push_len": pk["push_len"], "push_capt": pk["push_capt"],
                              "flush_capt": pre["flush_capt"], "rd_en": rd_en,
                              "commit": int(commit_len > 0), "commit_len": commit_len})
            committed += commit_len
            readable = rout["avail"] - rd_en
            if pk["push"]:
                assert rout["head"] == pk["head"], \
                    f"model: cycle {n}: the buffer and the packer disagree on an item's head"
            if pk["push"] and session >= 0:
                if rout["written"]:
                    kind = "pretrig" if pre["pretrig"] else "post"
                    record = ring.mem[wp_before % ring.depth]
                elif pk["head"]:
                    kind = "dropped" if rout["taken"] and not pre["pretrig"] else "discarded"
                    record = pk["push_rec"]
                else:
                    kind = "dropped" if head_kind == "dropped" else "discarded"
                    record = pk["push_rec"]
                if pk["head"]:
                    head_kind = kind
                pushes.append(Push(n, session, record, kind, pk["push_capt"], pre["state"]))
            out = ctrl.step({"arm": arm[n], "hit": res["hit"], "glb_cfg": res["glb_pending"],
                             "wr_idle": 1, "ring_empty": 1,
                             "bus_err": bus_err[n] if bus_err else 0,
                             "inflight": res["inflight"], "push_capt": pk["push_capt"],
                             "stored": rout["stored"], "stored_trig": rout["stored_trig"],
                             "dropped_trig": rout["dropped_trig"]})
            ctrl_steady = ctrl.signature() == sig_before and not pk["push"] and not res["hit"]
            if out["trig"] != trig_changes[-1][1]:
                trig_changes.append((n, out["trig"]))
            if res["hit"]:
                hit_cycles.append((n, res["hit"], out["event"], out["firing"]))
            if out["firing"]:
                firings.append(n)
            if keep_outs:
                out["ts_now"] = ts_now
                out["hit_mask"] = res["hit"]
                out["push"] = pk["push"]
                out["states"] = [rd["state"] for rd in res["rd"]]
                out["adopt"] = [s["adopt"] for s in res["shadow"]]
                out["change"] = [s["change"] for s in res["shadow"]]
                out["lines"] = res["lines"]
                outs.append(out)
            if out["arm_start"]:
                session += 1
                arm_starts.append(n)
                glbs.append(None)
                committed = 0
                freed_base = freed(n + 1) if freed is not None else 0
                readable = 0
                ctrl_steady = False
            elif glbs and glbs[-1] is None:
                glbs[-1] = ctrl.glb
            n += 1
        if ctrl.state == CAP_TRIGGERED and session >= 0 and session not in self.retained:
            self.retained[session] = ring.contents()
        # the trig_o level of every cycle, from its changes
        trig_cycles = [c for c, _ in trig_changes]
        trig_values = [v for _, v in trig_changes]

        def trig_at(cycle):
            return trig_values[bisect.bisect_right(trig_cycles, cycle) - 1]
        return SimpleNamespace(outs=outs, readings=readings, pushes=pushes, sync=sync,
                               trig_changes=trig_changes, trig_at=trig_at,
                               arm_starts=arm_starts, firings=firings, glbs=glbs,
                               hit_cycles=hit_cycles, retained=self.retained,
                               end_cycle=end_cycle, ovf=ring.ovf)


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


def sessions_of(res):
    """Sessions (captures) of a DhtChain run."""
    import bisect
    sessions = []
    for index, arm_cycle in enumerate(res.arm_starts):
        s = Session(arm_cycle)
        s.glb = res.glbs[index] or GlbCfg()
        nxt = res.arm_starts[index + 1] if index + 1 < len(res.arm_starts) else None
        i = bisect.bisect_right(res.firings, arm_cycle)
        if i < len(res.firings) and (nxt is None or res.firings[i] < nxt):
            s.trigger_cycle = res.firings[i]
            assert index in res.retained, \
                f"model: no buffer contents at the trigger of capture {index}"
            s.retained = list(res.retained[index])
        sessions.append(s)
    for p in res.pushes:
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
