"""Reference model of the trigger matcher, configuration clamping and adoption,
and the trig_o output modes, from the specification (sections 2, 5).

Cycle numbering follows the receiver model: a frame's events are named by the
cycles of its data_done, stop strobe and completion.
"""
import copy
from dataclasses import dataclass

from model.ot_types import ACC_W, ChCfg, PAR_NONE, TRIG_LEVEL, TRIG_PULSE

DATA_BITS_MIN, DATA_BITS_MAX = 5, 9
PAT_BYTES = 4
HIST_DEPTH = PAT_BYTES - 1


def clamp_ch_cfg(raw, acc_w=ACC_W):
    """The active copy a channel holds after adopting ``raw`` (spec 2.1):
    baud_inc keeps its low ACC_W bits, and an enabled channel whose
    increment is then 0 (it could never finish a frame) reads as disabled."""
    cfg = copy.deepcopy(raw)
    cfg.data_bits = min(max(cfg.data_bits, DATA_BITS_MIN), DATA_BITS_MAX)
    if cfg.parity == 3:
        cfg.parity = PAR_NONE
    cfg.pat_len = min(cfg.pat_len, PAT_BYTES)
    cfg.baud_inc &= (1 << acc_w) - 1
    if cfg.baud_inc == 0:
        cfg.enable = 0
    return cfg


def same_settings(raw, active, acc_w=ACC_W):
    """Spec 2.3: an adoption whose clamped pending part equals the active
    configuration changes nothing."""
    return clamp_ch_cfg(raw, acc_w) == active


def width_mask(data_bits):
    return (1 << data_bits) - 1


def byte_matches(value, pat_byte, pat_mask, data_bits):
    return ((value ^ pat_byte) & pat_mask & width_mask(data_bits)) == 0


@dataclass
class MatchEvent:
    """The classification of one frame as the matcher sees it."""
    data: int
    parity_err: int = 0
    framing_err: int = 0      # first stop bit low (strobe-cycle flag)
    brk: int = 0
    framing2_err: int = 0     # second stop bit low, found after the strobe

    @property
    def good(self):
        return not (self.parity_err or self.framing_err or self.brk or self.framing2_err)


class MatchModel:
    """One channel's matcher: three-entry good-frame history and hit rule.

    ``hist[0]`` is h0 (newest); each entry is a data value or None (invalid).
    The pattern compare uses the history as it stands at the frame's
    data_done (it is registered there), the error terms the strobe-cycle flags.
    """

    def __init__(self, ch_cfg=None, clamped=False, acc_w=ACC_W):
        self.hist = [None] * HIST_DEPTH
        self.acc_w = acc_w
        self.cfg = ChCfg()
        self.set_cfg(ch_cfg if ch_cfg is not None else ChCfg(), clamped)

    def set_cfg(self, ch_cfg, clamped=False):
        """Change the active settings without touching the history."""
        self.cfg = copy.deepcopy(ch_cfg) if clamped else clamp_ch_cfg(ch_cfg, self.acc_w)

    def adopt(self, raw_cfg):
        """Adoption (spec 2.3): the clamped copy becomes active and the
        history clears, unless the clamped copy equals the active settings:
        then nothing changes. Returns whether the settings changed."""
        if same_settings(raw_cfg, self.cfg, self.acc_w):
            return False
        self.set_cfg(raw_cfg)
        self.clear()
        return True

    def clear(self):
        self.hist = [None] * HIST_DEPTH

    def pattern_match(self, data):
        """pat_match_q: the pattern against history plus the current data."""
        cfg = self.cfg
        length = cfg.pat_len
        if length == 0:
            return False
        # byte i (first in time) meets the frame length-1-i places back
        for i in range(length):
            back = length - 1 - i
            value = data if back == 0 else self.hist[back - 1]
            if value is None:
                return False
            if not byte_matches(value, cfg.pat_byte[i], cfg.pat_mask[i], cfg.data_bits):
                return False
        return True

    def strobe_hit(self, pat_match_q, parity_err, framing_err, brk):
        """hit in the stop strobe cycle from the registered pattern compare."""
        cfg = self.cfg
        pattern_hit = pat_match_q and not parity_err and not framing_err and not brk
        return bool(pattern_hit
                    or (cfg.trig_parity_en and parity_err)
                    or (cfg.trig_framing_en and framing_err)
                    or (cfg.trig_break_en and brk))

    def complete(self, data, good):
        """Frame completion: a good frame shifts in, any other clears."""
        if good:
            self.hist = [data] + self.hist[:-1]
        else:
            self.clear()

    def frame(self, event):
        """Whole frame in one call: returns hit and updates the history."""
        hit = self.strobe_hit(self.pattern_match(event.data), event.parity_err,
                              event.framing_err, event.brk)
        self.complete(event.data, event.good)
        return hit


def adopted_configs(adopt_cycles, cfgs, initial_cfg=None):
    """Pair each adoption cycle with the raw settings it takes.

    ``cfgs`` is the list of (pending_from_cycle, raw ChCfg) given to the
    receiver model's set_cfg; an adoption in cycle c takes the latest one
    pending by then (the latest apply wins).
    """
    ordered = sorted(cfgs, key=lambda item: item[0])
    pairs = []
    for cycle in sorted(adopt_cycles):
        chosen = initial_cfg
        for pending_from, raw in ordered:
            if pending_from <= cycle:
                chosen = raw
        if chosen is None:
            raise ValueError(f"adoption in cycle {cycle} with nothing pending")
        pairs.append((cycle, chosen))
    return pairs


def channel_hits(frames, adopt_cycles, cfgs, initial_cfg=None, dropped=(), fire_at=None,
                 acc_w=ACC_W):
    """Walk receiver-model frames in order and return one hit per frame.

    frames: RxFrame-like objects with start_cycle, data, parity_err,
    framing_err (either stop bit), brk, good, strobe_cycle; a frame whose
    framing_err came only from the second stop bit has good False but its
    strobe-cycle flags clean, which is told apart by ``stop1_err`` (the
    receiver model's strobe-cycle flag) if the frame has it, else
    ``framing_err`` is taken as a first-stop error.
    adopt_cycles, cfgs: see adopted_configs; initial_cfg defaults to reset.
    Each adoption that changes the settings clears the history and sets the
    settings used by the frames that start after it; one with unchanged
    settings changes nothing (spec 2.3). Sets ``frame.hit`` (the channel's
    ungated hit_o) and ``frame.trigger`` (hit & fire in the strobe cycle,
    spec 4.5 and 12; ``fire_at(cycle)``, None: fire always 1) on objects
    that allow it; returns the list of hits (ungated).
    dropped: frames dropped across an arm (spec 4.4), kept apart from
    ``frames``: they change no history; one whose stop strobe came before
    its clear (``strobe_cycle >= 0``) gets that strobe's hit set on it, and
    no entry in the returned list.
    """
    adoptions = adopted_configs(adopt_cycles, cfgs, initial_cfg)
    model = MatchModel(initial_cfg if initial_cfg is not None else ChCfg(), acc_w=acc_w)
    hits = []
    next_adopt = 0
    struck = [(frame, True) for frame in dropped if frame.strobe_cycle >= 0]
    walk = sorted([(frame, False) for frame in frames] + struck,
                  key=lambda item: item[0].start_cycle)
    for frame, was_dropped in walk:
        while next_adopt < len(adoptions) and adoptions[next_adopt][0] < frame.start_cycle:
            model.adopt(adoptions[next_adopt][1])
            next_adopt += 1
        framing1 = strobe_framing(frame)
        hit = model.strobe_hit(model.pattern_match(frame.data), frame.parity_err,
                               framing1, frame.brk)
        fire = 1 if fire_at is None else int(bool(fire_at(frame.strobe_cycle)))
        for name, value in (("hit", int(hit)), ("trigger", int(hit) & fire)):
            try:
                setattr(frame, name, value)
            except AttributeError:
                pass
        if was_dropped:
            continue
        model.complete(frame.data, frame.good)
        hits.append(hit)
    return hits


def strobe_framing(frame):
    """The framing flag as known in the strobe cycle (first stop bit only)."""
    for name in ("stop1_err",):
        if hasattr(frame, name):
            return int(getattr(frame, name))
    return int(frame.framing_err)


def trig_out(hits_by_cycle, arm, mode, active=None):
    """trig_o per cycle (spec 5.3); index n is the flop's value in cycle n.

    hits_by_cycle[n]: some channel's hit in cycle n; arm[n]: arm_i in cycle
    n; active[n]: controller in PRETRIG or TRIGGERED (defaults to arm).
    trig_o is 0 in cycle 0 (reset value) and one longer than the inputs.
    """
    if active is None:
        active = arm
    trig = [0]
    for n, hit in enumerate(hits_by_cycle):
        event = bool(hit) and bool(arm[n]) and bool(active[n])
        if mode == TRIG_PULSE:
            trig.append(int(event))
        elif mode == TRIG_LEVEL:
            trig.append(int(event or (trig[-1] and bool(arm[n]))))
        else:
            raise ValueError(f"trig_mode {mode}")
    return trig


def _self_check():
    """Spec examples that the model must reproduce."""
    cfg = ChCfg(pat_len=2, pat_byte=[0x41, 0x41, 0, 0], pat_mask=[0x1FF] * 4)
    model = MatchModel(cfg)
    assert [model.frame(MatchEvent(0x41)) for _ in range(3)] == [False, True, True]
    # bits at and above data_bits are never compared
    cfg = ChCfg(data_bits=5, pat_len=1, pat_byte=[0x1E5, 0, 0, 0], pat_mask=[0x1FF] * 4)
    assert MatchModel(cfg).frame(MatchEvent(0x05))
    # pat_len above 4 reads as 4; data_bits out of range clamp
    assert clamp_ch_cfg(ChCfg(pat_len=7, data_bits=15, parity=3)).pat_len == 4
    assert clamp_ch_cfg(ChCfg(data_bits=0)).data_bits == 5
    assert clamp_ch_cfg(ChCfg(data_bits=15)).data_bits == 9
    # an errored frame clears the history
    cfg = ChCfg(pat_len=2, pat_byte=[1, 2, 0, 0], pat_mask=[0x1FF] * 4)
    model = MatchModel(cfg)
    model.frame(MatchEvent(1))
    model.frame(MatchEvent(7, parity_err=1))
    assert not model.frame(MatchEvent(2))
    # unchanged settings keep the history; changed ones clear it
    cfg = ChCfg(enable=1, baud_inc=618475, pat_len=2, pat_byte=[1, 2, 0, 0],
                pat_mask=[0x1FF] * 4)
    model = MatchModel(cfg)
    model.frame(MatchEvent(1))
    assert not model.adopt(ChCfg(enable=1, baud_inc=618475 | (1 << 24), data_bits=8,
                                 pat_len=2, pat_byte=[1, 2, 0, 0], pat_mask=[0x1FF] * 4))
    assert model.frame(MatchEvent(2))
    model.frame(MatchEvent(1))
    assert model.adopt(ChCfg(enable=1, baud_inc=618476, pat_len=2, pat_byte=[1, 2, 0, 0],
                             pat_mask=[0x1FF] * 4))
    assert not model.frame(MatchEvent(2))
    # baud_inc: bits at and above ACC_W cleared; enable with a zero increment reads disabled
    assert clamp_ch_cfg(ChCfg(enable=1, baud_inc=1 << 24)).enable == 0
    assert clamp_ch_cfg(ChCfg(enable=1, baud_inc=1 << 24), acc_w=32).enable == 1
    assert clamp_ch_cfg(ChCfg(enable=1, baud_inc=0xFFFF_0005), acc_w=16).baud_inc == 5
    assert trig_out([0, 1, 0, 0], [1, 1, 1, 0], TRIG_LEVEL) == [0, 0, 1, 1, 0]
    assert trig_out([0, 1, 0, 1], [1, 1, 1, 1], TRIG_PULSE) == [0, 0, 1, 0, 1]


_self_check()
