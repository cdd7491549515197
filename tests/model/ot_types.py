"""Bit layouts of the ot_pkg structs, for driving and reading struct ports.

Packed structs put their first field at the most significant end; a packed
array ``t [N-1:0]`` puts element N-1 at the most significant end.
"""
from dataclasses import dataclass, field, fields

ACC_W = 24          # default ACC_W parameter
BAUD_INC_W = 32     # width of ch_cfg_t.baud_inc (AccWMax)
TS_W = 40
DATA_W = 9
TS_SYNC_LATENCY = 2
PAR_NONE, PAR_EVEN, PAR_ODD = 0, 1, 2
TRIG_LEVEL, TRIG_PULSE = 0, 1
CAP_IDLE, CAP_PRETRIG, CAP_TRIGGERED, CAP_FLUSH, CAP_HALTED = range(5)
AXI_OKAY, AXI_EXOKAY, AXI_SLVERR, AXI_DECERR = range(4)


def _pack(obj, layout):
    value = 0
    for name, width in layout:
        item = getattr(obj, name)
        if isinstance(item, (list, tuple)):
            sub_w = width // len(item)
            for element in reversed(item):  # element N-1 first (MSB)
                value = (value << sub_w) | (int(element) & ((1 << sub_w) - 1))
        else:
            value = (value << width) | (int(item) & ((1 << width) - 1))
    return value


def _unpack(cls, value, layout, lists=None):
    lists = lists or {}
    kwargs = {}
    shift = sum(w for _, w in layout)
    for name, width in layout:
        shift -= width
        raw = (value >> shift) & ((1 << width) - 1)
        if name in lists:
            count = lists[name]
            sub_w = width // count
            kwargs[name] = [(raw >> (sub_w * i)) & ((1 << sub_w) - 1) for i in range(count)]
        else:
            kwargs[name] = raw
    return cls(**kwargs)


@dataclass
class ChCfg:
    enable: int = 0
    baud_inc: int = 0
    data_bits: int = 8
    parity: int = PAR_NONE
    two_stop: int = 0
    pat_len: int = 0
    pat_byte: list = field(default_factory=lambda: [0, 0, 0, 0])
    pat_mask: list = field(default_factory=lambda: [0, 0, 0, 0])
    trig_parity_en: int = 0
    trig_framing_en: int = 0
    trig_break_en: int = 0
    idle_gap: int = 0

    LAYOUT = (("enable", 1), ("baud_inc", BAUD_INC_W), ("data_bits", 4), ("parity", 2),
              ("two_stop", 1), ("pat_len", 3), ("pat_byte", 36), ("pat_mask", 36),
              ("trig_parity_en", 1), ("trig_framing_en", 1), ("trig_break_en", 1),
              ("idle_gap", 8))
    WIDTH = 126

    def pack(self):
        return _pack(self, self.LAYOUT)

    @classmethod
    def unpack(cls, value):
        return _unpack(cls, value, cls.LAYOUT, {"pat_byte": 4, "pat_mask": 4})


@dataclass
class GlbCfg:
    ring_base: int = 0
    ring_size: int = 0
    pre_depth: int = 0
    trig_mode: int = TRIG_LEVEL
    flush_timeout: int = 0
    post_count: int = 0
    trig_count: int = 0

    LAYOUT = (("ring_base", 32), ("ring_size", 32), ("pre_depth", 6),
              ("trig_mode", 1), ("flush_timeout", 16), ("post_count", 32),
              ("trig_count", 16))
    WIDTH = 135

    def pack(self):
        return _pack(self, self.LAYOUT)

    @classmethod
    def unpack(cls, value):
        return _unpack(cls, value, cls.LAYOUT)


def pack_cfg(channels, glb):
    """cfg_t: ch[N-1] at the MSB end, glb at the LSB end."""
    value = 0
    for ch in reversed(channels):
        value = (value << ChCfg.WIDTH) | ch.pack()
    return (value << GlbCfg.WIDTH) | glb.pack()


def unpack_cfg(value, n_ch=4):
    glb = GlbCfg.unpack(value & ((1 << GlbCfg.WIDTH) - 1))
    value >>= GlbCfg.WIDTH
    chans = [ChCfg.unpack((value >> (ChCfg.WIDTH * i)) & ((1 << ChCfg.WIDTH) - 1))
             for i in range(n_ch)]
    return chans, glb


@dataclass
class Frame:
    ts: int = 0
    data: int = 0
    parity_err: int = 0
    framing_err: int = 0
    brk: int = 0
    trigger: int = 0
    gap: int = 0
    capt: int = 0

    LAYOUT = (("ts", TS_W), ("data", DATA_W), ("parity_err", 1), ("framing_err", 1),
              ("brk", 1), ("trigger", 1), ("gap", 1), ("capt", 1))
    WIDTH = 55

    def pack(self):
        return _pack(self, self.LAYOUT)

    @classmethod
    def unpack(cls, value):
        return _unpack(cls, value, cls.LAYOUT)


@dataclass
class Record:
    reserved: int = 0
    lost_count: int = 0
    gap: int = 0
    lost: int = 0
    trigger: int = 0
    brk: int = 0
    framing_err: int = 0
    parity_err: int = 0
    channel: int = 0
    data: int = 0
    ts: int = 0

    LAYOUT = (("reserved", 3), ("lost_count", 3), ("gap", 1), ("lost", 1),
              ("trigger", 1), ("brk", 1), ("framing_err", 1), ("parity_err", 1),
              ("channel", 3), ("data", DATA_W), ("ts", TS_W))
    WIDTH = 64

    def pack(self):
        return _pack(self, self.LAYOUT)

    @classmethod
    def unpack(cls, value):
        return _unpack(cls, value, cls.LAYOUT)


@dataclass
class AxiReq:
    aw_id: int = 0
    aw_addr: int = 0
    aw_len: int = 0
    aw_size: int = 0
    aw_burst: int = 0
    aw_lock: int = 0
    aw_cache: int = 0
    aw_prot: int = 0
    aw_valid: int = 0
    w_data: int = 0
    w_strb: int = 0
    w_last: int = 0
    w_valid: int = 0
    b_ready: int = 0

    LAYOUT = (("aw_id", 4), ("aw_addr", 32), ("aw_len", 8), ("aw_size", 3),
              ("aw_burst", 2), ("aw_lock", 1), ("aw_cache", 4), ("aw_prot", 3),
              ("aw_valid", 1), ("w_data", 64), ("w_strb", 8), ("w_last", 1),
              ("w_valid", 1), ("b_ready", 1))
    WIDTH = 133

    @classmethod
    def unpack(cls, value):
        return _unpack(cls, value, cls.LAYOUT)


@dataclass
class AxiRsp:
    aw_ready: int = 0
    w_ready: int = 0
    b_id: int = 0
    b_resp: int = 0
    b_valid: int = 0

    LAYOUT = (("aw_ready", 1), ("w_ready", 1), ("b_id", 4), ("b_resp", 2), ("b_valid", 1))
    WIDTH = 9

    def pack(self):
        return _pack(self, self.LAYOUT)


def baud_inc_for(baud, oversample=16, f_clk=50_000_000, acc_w=ACC_W):
    """Nearest increment for a baud rate (spec section 3)."""
    return round(baud * oversample * (1 << acc_w) / f_clk)


assert baud_inc_for(115200) == 618475
assert sum(w for _, w in ChCfg.LAYOUT) == ChCfg.WIDTH
assert sum(w for _, w in GlbCfg.LAYOUT) == GlbCfg.WIDTH
assert sum(w for _, w in Frame.LAYOUT) == Frame.WIDTH
assert sum(w for _, w in Record.LAYOUT) == Record.WIDTH
assert sum(w for _, w in AxiReq.LAYOUT) == AxiReq.WIDTH
assert sum(w for _, w in AxiRsp.LAYOUT) == AxiRsp.WIDTH
