"""Cycle-based reference models of the capture path: record packer, capture
buffer, capture controller and the writer's trigger-address tracking, written
from the specification (sections 4.4, 5.2, 5.3, 6, 7, 7.5 and 8), not from
the RTL.

Timing convention. Cycle 0 is the clock period in which ``rst_ni`` rises, so
every flop still holds its reset value; cycle k (k >= 1) begins with the k-th
rising edge after that. A model starts in its reset state (cycle 0). Each
``step(inputs)`` takes the input values of the current cycle as a dict keyed
by port name without its ``_i`` suffix, returns the outputs of that cycle
(keyed by port name without ``_o``; combinational outputs already reflect
``inputs``) and then advances to the next cycle, as the rising edge does.
``reset()`` models an asynchronous reset at any time.

Predicting pre-trigger retention at the top level. ``RingModel`` can also be
driven alongside a full-chip test: every cycle, pass ``store``/``pretrig``
(from ``CtrlModel`` or the design's controller state), ``pre_depth`` (the
latched global configuration), ``push``/``push_rec`` (the packer's push, from
``PackModel`` or observed) and ``clear`` (``arm_start``), and ``push_capt``/``flush_capt`` for the FLUSH
rule; keep ``rd_en`` and ``commit`` at 0 while in PRETRIG. ``store`` is low during ``ts_clear`` (the arm
cycle and the two after it, spec 4.4), so a push in PRETRIG can be discarded
then. In the cycle the controller enters TRIGGERED,
``RingModel.contents()`` lists, oldest first, exactly the pre-trigger records
that the buffer keeps and that must reach memory first. When only the order of
records pushed in PRETRIG is known, ``retained(records, pre_depth, PRE_DEPTH)``
gives the same answer without cycle timing; with items of several records
(spec 7.5) ``retained_items`` does.
"""
from dataclasses import replace

from model.ot_types import (AXI_EXOKAY, AXI_OKAY, CAP_FLUSH, CAP_HALTED, CAP_IDLE,
                            CAP_PRETRIG, CAP_TRIGGERED, TRIG_PULSE, TS_SYNC_LATENCY, TS_W,
                            Frame, GlbCfg, Record)

TS_MASK = (1 << TS_W) - 1
LOST_COUNT_MAX = 7
# Items (spec 7.5): up to four records of one event, bit 63 of every record
# but an item's last one set.
ITEM_MAX_LIMIT = 4
ITEM_CONT_BIT = 63


def record_from_frame(frame, channel):
    """The packer's record for one frame (spec 6.1, 6.2): lost fields 0."""
    return Record(ts=(frame.ts - TS_SYNC_LATENCY) & TS_MASK, data=frame.data,
                  channel=channel, parity_err=frame.parity_err,
                  framing_err=frame.framing_err, brk=frame.brk,
                  trigger=frame.trigger, gap=frame.gap, lost=0, lost_count=0,
                  reserved=0)


def retained(records, pre_depth, pre_depth_param=32):
    """Records kept by pre-trigger retention: the newest clamped pre_depth."""
    keep = min(pre_depth, pre_depth_param)
    return list(records[-keep:]) if keep else []


def split_items(records):
    """Packed records grouped into items by item_cont (bit 63): each item
    ends with a record whose bit 63 is 0; an unfinished last item is
    returned as it is."""
    items, current = [], []
    for record in records:
        current.append(record)
        if not (record >> ITEM_CONT_BIT) & 1:
            items.append(current)
            current = []
    if current:
        items.append(current)
    return items


def retained_items(records, pre_depth, pre_depth_param=32, item_max=1, pre_count=None):
    """Pre-trigger retention with items (spec 7.5), without cycle timing.
    ``records``: what the buffer wrote in one capture, in order, the first
    ``pre_count`` of them (default all) in PRETRIG cycles. Of those the
    buffer keeps the newest whole items whose records add up to at most the
    clamped pre_depth, or the newest item alone when it is longer; an item
    cut by the trigger counts with its records written in PRETRIG, and its
    rest, like every record written after the trigger, follows with no
    discard before it. Returns the records that leave the buffer for memory,
    in order. At item_max 1 every record is an item: ``retained``'s answer
    for the PRETRIG part."""
    keep = min(pre_depth, pre_depth_param)
    pre_count = len(records) if pre_count is None else pre_count
    if item_max == 1:
        return retained(records[:pre_count], pre_depth, pre_depth_param) + \
            list(records[pre_count:])
    items = split_items(records[:pre_count])
    kept, total = [], 0
    for item in reversed(items if keep else []):
        if kept and total + len(item) > keep:
            break
        kept.insert(0, item)
        total += len(item)
    return [record for item in kept for record in item] + list(records[pre_count:])


def buffer_depth(pre_depth_param, n_hit=1, item_max=1):
    """Buffer entries (spec 7.1): 2 x max(PRE_DEPTH, S), S = N_HIT x ITEM_MAX
    rounded up to a power of two."""
    lanes = 1 << (n_hit * item_max - 1).bit_length()
    return 2 * max(pre_depth_param, lanes)


def ptr_width(pre_depth_param, n_hit=1, item_max=1):
    """PTR_W = $clog2(DEPTH) + 1 (spec 12)."""
    return (buffer_depth(pre_depth_param, n_hit, item_max) - 1).bit_length() + 1


class PackModel:
    """ot_rec_pack: round-robin grant over frame_valid, record pushed a cycle later.

    Inputs: ``frame_valid`` (bit mask), ``frame`` (list of N_CH Frame or packed
    ints). Outputs: ``frame_ready`` (bit mask, combinational grant), ``push``,
    ``push_rec`` (packed int; meaningful only with ``push``), ``push_capt``
    (the pushed frame's ``capt`` bit, only with ``push``, spec 6.2).
    """

    def __init__(self, n_ch=4):
        self.n_ch = n_ch
        self.reset()

    def reset(self):
        # Channel 0 has priority after reset; the pointer then moves past each grant.
        self.next_ch = 0
        self.push = 0
        self.push_rec = 0
        self.push_capt = 0

    def grant(self, frame_valid):
        for offset in range(self.n_ch):
            channel = (self.next_ch + offset) % self.n_ch
            if (frame_valid >> channel) & 1:
                return channel
        return None

    def step(self, inputs):
        frame_valid = inputs["frame_valid"]
        frames = [Frame.unpack(f) if isinstance(f, int) else f for f in inputs["frame"]]
        granted = self.grant(frame_valid)
        out = {"frame_ready": 0 if granted is None else 1 << granted,
               "push": self.push, "push_rec": self.push_rec,
               "push_capt": self.push_capt & self.push, "granted": granted}
        if granted is None:
            self.push = 0
            self.push_capt = 0
        else:
            self.push = 1
            self.push_rec = record_from_frame(frames[granted], granted).pack()
            self.push_capt = int(frames[granted].capt)
            self.next_ch = (granted + 1) % self.n_ch
        return out


class RingModel:
    """ot_rec_ring: ``depth`` entries (parameter DEPTH, default 2 x
    PRE_DEPTH; ``ot_capture_path`` gives ``buffer_depth``), pointers
    wp/rp/cp with a wrap bit, and items of up to ``item_max`` records (spec
    7.1, 7.5, 12).

    Inputs: ``clear``, ``store``, ``pretrig``, ``pre_depth`` (raw 6 bits),
    ``push``, ``push_rec`` (packed int), ``push_len`` (the item's record
    count with its head; absent means 1, ignored on other records and at
    ``item_max`` 1), ``push_capt``, ``flush_capt``, ``rd_en``, ``commit``,
    ``commit_len``. Outputs: ``avail``, ``held``, ``empty``, ``ovf``,
    ``stored``, ``stored_trig`` and ``dropped_trig`` (combinational, spec
    7.1, for heads only, spec 7.5), ``rd_data`` (packed int, None when never
    read) and ``rd_fresh`` (1 in the cycle after ``rd_en``, the only cycle
    the port list defines ``rd_data_o``); and, not ports, ``head`` (this
    cycle's push is a head), ``taken`` (a head: taken by the rule of 7.1 and
    not in a ``clear`` cycle; another record: written) and ``written``.

    A push is taken when ``push & (store | (flush_capt & push_capt))``;
    ``pretrig`` selects the PRETRIG rule, otherwise a taken push follows the
    TRIGGERED rule (written, or dropped when the buffer is full).
    ``dropped_trig`` is the ``trigger`` bit (55) of a taken push dropped for a
    full buffer.

    Items (spec 7.5). A push is a head when the previous push (taken or not,
    across ``clear``) had ``item_cont`` (bit 63) 0; with ``item_max`` 1 every
    push is a head and bit 63 is not looked at. The head decides for the
    whole item: written in PRETRIG when the clamped ``pre_depth`` is not 0;
    after the trigger written when ``held + push_len <= DEPTH``, else
    the whole item is dropped and the drop count (items) rises; any other
    head, and its item, is discarded. A later record of the item is written
    exactly when its head was, whatever the state in its cycle, unless a
    ``clear`` came since the head (or in its own cycle). Before each record
    written in a PRETRIG cycle, when ``held >= pre_depth`` and the oldest item
    held is complete, that whole item is discarded (``rp`` and ``cp`` advance
    by its length, not a loss). ``avail`` counts records of complete items
    only: ``(item_busy ? item_wp : wp) - rp``, 0 in PRETRIG.

    Stimulus rules the model asserts when ``strict`` (the controller, writer
    and front end keep them): ``rd_en`` only while ``avail > 0``;
    ``commit_len`` at most the entries read and not yet committed; a head's
    ``push_len`` in 1..``item_max`` and equal to its item's record count, the
    item's records in consecutive cycles. (``pretrig`` without ``store`` is
    legal since the spec lowers ``store`` during ``ts_clear``, spec 4.4 and
    12.) An arm does not restart the item chain: the front end does not see
    it.
    """

    def __init__(self, pre_depth_param=32, item_max=1, strict=True, depth=None):
        assert 1 <= item_max <= min(ITEM_MAX_LIMIT, pre_depth_param), \
            f"ITEM_MAX {item_max} outside 1..min(4, PRE_DEPTH)"
        self.pre_depth_param = pre_depth_param
        self.item_max = item_max
        self.strict = strict
        self.depth = depth or 2 * pre_depth_param
        assert self.depth >= 2 * pre_depth_param and not self.depth & (self.depth - 1), \
            f"DEPTH {self.depth}: a power of two, at least 2 x PRE_DEPTH"
        # A pointer with a wrap bit counts modulo twice the depth (a plain
        # PTR_W-bit wrap when the depth is a power of two).
        self.ptr_mod = 2 * self.depth
        self.mem = [None] * self.depth
        # item_cont of each entry as written: the oldest item's length.
        self.cont = [0] * self.depth
        self.rd_data = None
        self.rd_fresh = 0
        self.reset()

    def reset(self):
        self.wp = self.rp = self.cp = 0
        self.drops = 0
        self.ovf = 0
        self.rd_fresh = 0
        self.mid = 0          # item_cont of the last push
        self.item_keep = 0    # the current item's head was written
        self.item_busy = 0    # an item is being written
        self.item_wp = 0      # wp at its head
        # Stimulus checks only: records still due in the current item and
        # whether the last cycle had a push.
        self.item_left = 0
        self.pushed_last = 0

    def held(self):
        return (self.wp - self.cp) % self.ptr_mod

    def avail_raw(self):
        """Entries the writer may read outside PRETRIG: complete items only."""
        end = self.item_wp if self.item_busy else self.wp
        return (end - self.rp) % self.ptr_mod

    def contents(self):
        """Packed records held (cp .. wp-1), oldest first."""
        return [self.mem[(self.cp + i) % self.depth] for i in range(self.held())]

    def unread(self):
        """Packed records not yet handed to the writer (rp .. wp-1), the
        records of an item still being written included."""
        return [self.mem[(self.rp + i) % self.depth]
                for i in range((self.wp - self.rp) % self.ptr_mod)]

    def clamp(self, pre_depth):
        return min(pre_depth, self.pre_depth_param)

    def item_cont(self, record):
        return (record >> ITEM_CONT_BIT) & 1 if self.item_max > 1 else 0

    def oldest_item_len(self):
        """Records of the item at cp, from the entries' item_cont flags."""
        length = 1
        while self.cont[(self.cp + length - 1) % self.depth] and length < self.held():
            length += 1
        return length

    def taken(self, inputs):
        """Whether this cycle's push is taken (spec 7.1)."""
        return bool(inputs.get("push", 0)) and (
            bool(inputs.get("store", 0))
            or (bool(inputs.get("flush_capt", 0)) and bool(inputs.get("push_capt", 0))))

    def _check_item_stimulus(self, push, head, record, push_len):
        if not self.strict:
            return
        if push:
            cont = self.item_cont(record)
            if head:
                assert 1 <= push_len <= self.item_max, \
                    f"stimulus: push_len {push_len} with a head, ITEM_MAX {self.item_max}"
                self.item_left = push_len - 1
            else:
                assert self.pushed_last, "stimulus: an item's records not in consecutive cycles"
                assert self.item_left > 0, "stimulus: item longer than its head's push_len"
                self.item_left -= 1
            assert cont == int(self.item_left > 0), \
                f"stimulus: item_cont {cont} with {self.item_left} records of the item to come"
        else:
            assert not self.mid, "stimulus: an item's records not in consecutive cycles"

    def step(self, inputs):
        held = self.held()
        pretrig = bool(inputs.get("pretrig", 0))
        clear = bool(inputs.get("clear", 0))
        push = bool(inputs.get("push", 0))
        record = inputs.get("push_rec", 0)
        head = push and not self.mid
        push_len = inputs.get("push_len", 1) if self.item_max > 1 else 1
        if self.item_max > 1:
            self._check_item_stimulus(push, head, record, push_len)
        avail = 0 if pretrig else self.avail_raw()
        taken = head and self.taken(inputs) and not clear
        write = drop = False
        if taken:
            if pretrig:
                write = self.clamp(inputs["pre_depth"]) != 0
            else:
                write = held + push_len <= self.depth
                drop = not write
        elif push and not head:
            # The rest of an item follows its head, whatever the state.
            write = bool(self.item_keep) and not clear
        stored = int(head and write)
        dropped = int(drop)
        trig_bit = (record >> 55) & 1
        out = {"avail": avail, "held": held, "empty": int(held == 0),
               "ovf": self.ovf, "rd_data": self.rd_data, "rd_fresh": self.rd_fresh,
               "stored": stored, "stored_trig": stored & trig_bit,
               "dropped_trig": dropped & trig_bit,
               "taken": int(taken if head else write), "head": int(head),
               "written": int(write)}
        self.rd_fresh = 0
        self.pushed_last = int(push)
        if push:
            self.mid = self.item_cont(record)
        if clear:
            self.wp = self.rp = self.cp = 0
            self.drops = 0
            self.ovf = 0
            self.item_keep = self.item_busy = 0
            return out
        next_wp, next_rp, next_cp = self.wp, self.rp, self.cp
        if inputs.get("rd_en", 0):
            if self.strict:
                assert avail > 0, "stimulus: rd_en with avail 0"
            # Registered read of the entry at rp, before this cycle's write lands.
            self.rd_data = self.mem[self.rp % self.depth]
            self.rd_fresh = 1
            next_rp += 1
        if inputs.get("commit", 0):
            if self.strict:
                assert inputs["commit_len"] <= (self.rp - self.cp) % self.ptr_mod, \
                    "stimulus: commit beyond the entries read"
            next_cp += inputs["commit_len"]
        if head:
            self.item_keep = int(write)
        if write:
            freed = 0
            if pretrig:
                keep = self.clamp(inputs["pre_depth"])
                oldest_done = held > 0 and not (self.item_busy and self.item_wp == self.cp)
                if held >= keep and oldest_done:
                    # Retention: the oldest whole item goes, not a loss.
                    freed = self.oldest_item_len()
                    next_rp += freed
                    next_cp += freed
            elif head:
                # The written head reports the items dropped since the last one.
                if self.drops:
                    record = replace(Record.unpack(record), lost=1,
                                     lost_count=self.drops).pack()
                self.drops = 0
            # Never reached with the controller's sequencing: PRETRIG starts
            # from an empty buffer, and a head after it reserves its item.
            assert held - freed < self.depth, "model: a write into a full buffer"
            cont = self.item_cont(record)
            self.mem[self.wp % self.depth] = record
            self.cont[self.wp % self.depth] = cont
            if head and cont:
                self.item_wp = self.wp
            self.item_busy = cont
            next_wp += 1
        elif drop:
            self.drops = min(self.drops + 1, LOST_COUNT_MAX)
            self.ovf = 1
        self.wp = next_wp % self.ptr_mod
        self.rp = next_rp % self.ptr_mod
        self.cp = next_cp % self.ptr_mod
        return out


class CtrlModel:
    """ot_capture_ctrl: arm request, capture states, time base, n-th event,
    trig_o, post-trigger count and the end of a capture.

    Inputs: ``arm``, ``hit`` (bit mask), ``glb_cfg`` (GlbCfg or packed int),
    ``wr_idle``, ``ring_empty``, ``bus_err``, ``inflight`` (bit mask),
    ``push_capt``, ``stored``, ``stored_trig``, ``dropped_trig`` (the last
    five default to 0; ``stored_trig`` and ``dropped_trig`` come from one push,
    so never both).
    Outputs: ``ts``, ``trig``, ``state``, ``arm_start`` (combinational),
    ``ts_clear`` (the arm_start cycle and the TsSyncLatency = 2 cycles after
    it, spec 4.4 and 12), ``glb_cfg`` (packed int; the latched copy, in the
    arm cycle still the old one), ``ring_base`` (the latched ring_base, in the
    arm cycle ``glb_cfg_i.ring_base``), ``store`` (PRETRIG or TRIGGERED, and
    not during ``ts_clear``), ``pretrig``, ``drain``, ``flush``, ``busy``
    (combinational in ``wr_idle``), ``capture``, ``fire`` (the fire flop
    gated by capture), ``flush_capt`` (FLUSH and not stopped), ``done``,
    ``trig_lost`` (combinational: the trigger record dropped for a full
    buffer, in the first TRIGGERED or FLUSH cycle with ``stored_trig |
    dropped_trig``, spec 7.3), plus
    ``event``, ``firing``, ``count_complete`` and ``stop`` (no ports).

    Spec 7.2: a bus error halts from TRIGGERED or FLUSH only (no burst is
    issued before the trigger, so ``bus_err`` high in PRETRIG is illegal
    stimulus, which the model asserts against); an arm request still pending
    in the cycle the controller halts is dropped, so only a rising edge of
    ``arm`` after the halt re-arms. Spec 7.3: FLUSH ends once the writer is
    idle and either the latched ``ring_size`` is below 8 (no burst can ever
    drain it) or the buffer is empty and (``stop`` is set or no captured
    frame is in flight).

    A bus error is taken before a disarm, the count or the end of a flush in
    the same cycle (the transition lists of spec 7.3 put it first).
    """

    def __init__(self, n_ch=4):
        self.n_ch = n_ch
        self.reset()

    def reset(self):
        self.state = CAP_IDLE
        self.ts = 0
        self.trig = 0
        self.arm_q = 0
        self.arm_pend = 0
        self.glb = GlbCfg()
        self.glb_packed = None
        # Cycles since the last arm took effect, for ts_clear (None: none yet).
        self.since_arm = None
        self.evt_left = 0
        self.fire = 0
        self.trig_seen = 0
        self.post_left = 0
        self.stop = 0
        self.done = 0

    def signature(self):
        """Every flop but the time base: equal before and after a cycle with
        quiet inputs means the next such cycle changes nothing but ts."""
        return (self.state, self.trig, self.arm_q, self.arm_pend, self.since_arm,
                self.evt_left, self.fire, self.trig_seen, self.post_left, self.stop,
                self.done, id(self.glb))

    def has_ring(self):
        """Whether any burst can be issued: latched ring_size (bits 2:0 ignored) >= 8."""
        return (self.glb.ring_size & ~7) != 0

    def pending(self, arm):
        """An arm request: a rising edge of arm_i, remembered while it stays high."""
        return bool(arm) and (not self.arm_q or bool(self.arm_pend))

    def comb(self, arm, wr_idle):
        """The outputs that depend only on the flops, ``arm_i`` and
        ``wr_idle_i``: state, arm_start, ts_clear, capture, fire, store,
        pretrig, flush_capt (what the channels, packer and buffer see before
        this cycle's hits and pushes are known)."""
        state = self.state
        arm_start = self.pending(arm) and state in (CAP_IDLE, CAP_HALTED) and bool(wr_idle)
        capturing = state in (CAP_PRETRIG, CAP_TRIGGERED)
        capture = capturing and bool(arm)
        ts_clear = arm_start or (self.since_arm is not None
                                 and self.since_arm < TS_SYNC_LATENCY)
        return {"state": state, "arm_start": int(arm_start), "ts_clear": int(ts_clear),
                "capture": int(capture), "fire": int(bool(self.fire) and capture),
                "store": int(capturing and not ts_clear),
                "pretrig": int(state == CAP_PRETRIG),
                "flush_capt": int(state == CAP_FLUSH and not self.stop)}

    def step(self, inputs):
        arm = inputs["arm"]
        wr_idle = inputs["wr_idle"]
        state = self.state
        pending = self.pending(arm)
        # A caller that already asked comb() for this cycle may pass it in.
        comb = inputs.get("comb") or self.comb(arm, wr_idle)
        arm_start = bool(comb["arm_start"])
        capturing = state in (CAP_PRETRIG, CAP_TRIGGERED)
        capture = bool(comb["capture"])
        event = bool(inputs["hit"]) and capture
        firing = event and bool(self.fire)
        stored = bool(inputs.get("stored", 0))
        stored_trig = stored and bool(inputs.get("stored_trig", 0))
        dropped_trig = bool(inputs.get("dropped_trig", 0))
        assert not (stored and dropped_trig), "stimulus: stored and dropped_trig together"
        counting = state in (CAP_TRIGGERED, CAP_FLUSH)
        # The trigger record is the first flagged record the buffer takes,
        # written or dropped (spec 7.3); a dropped one is reported to the writer.
        trig_taken = counting and not self.trig_seen and (stored_trig or dropped_trig)
        trig_lost = trig_taken and dropped_trig
        count_complete = counting and stored and bool(self.trig_seen) and self.post_left == 1
        glb_in = inputs["glb_cfg"]
        if isinstance(glb_in, int):
            glb_in = GlbCfg.unpack(glb_in)
        elif arm_start:
            glb_in = replace(glb_in)
        if self.glb_packed is None:
            self.glb_packed = self.glb.pack()
        # Only ring_base passes through in the arm cycle, so that the writer
        # restarts at the new base on the same edge (spec 8, 12).
        out = dict(comb)
        out.update({"ts": self.ts, "trig": self.trig,
                    "glb_cfg": self.glb_packed,
                    "ring_base": glb_in.ring_base if arm_start else self.glb.ring_base,
                    "drain": int(state in (CAP_TRIGGERED, CAP_FLUSH)),
                    "flush": int(state == CAP_FLUSH),
                    "busy": int(state in (CAP_PRETRIG, CAP_TRIGGERED, CAP_FLUSH) or not wr_idle),
                    "done": self.done, "trig_lost": int(trig_lost),
                    "event": int(event), "firing": int(firing),
                    "count_complete": int(count_complete), "stop": self.stop})
        if self.glb.trig_mode == TRIG_PULSE:
            self.trig = int(firing)
        else:
            self.trig = int(firing or (self.trig and arm))
        # No burst is issued before the trigger, so no error can come in PRETRIG.
        assert not (state == CAP_PRETRIG and inputs["bus_err"]), "stimulus: bus_err in PRETRIG"
        halt = state in (CAP_TRIGGERED, CAP_FLUSH) and bool(inputs["bus_err"])
        in_flight = bool(inputs.get("inflight", 0)) or bool(inputs.get("push_capt", 0))
        self.arm_q = int(bool(arm))
        # A request still pending when the controller halts is dropped (spec 7.2).
        self.arm_pend = int(pending and not arm_start and not halt)
        self.ts = 0 if arm_start else (self.ts + 1) & TS_MASK
        if arm_start:
            self.since_arm = 0
        elif self.since_arm is not None:
            self.since_arm = min(self.since_arm + 1, TS_SYNC_LATENCY)
        # n-th event (spec 5.3).
        if arm_start:
            n = glb_in.trig_count
            self.evt_left = max(n, 1) - 1
            self.fire = int(n <= 1)
        elif event and not self.fire:
            self.fire = int(self.evt_left == 1)
            self.evt_left = (self.evt_left - 1) & 0xFFFF
        # Post-trigger count (spec 7.3).
        stop_was = self.stop
        if arm_start:
            self.trig_seen = 0
            self.post_left = glb_in.post_count
            self.stop = 0
            self.done = 0
        else:
            if stored and self.trig_seen and self.post_left != 0:
                self.post_left -= 1
            if trig_taken:
                self.trig_seen = 1
            if count_complete:
                self.stop = 1
        if arm_start:
            self.glb = glb_in
            self.glb_packed = None
            self.state = CAP_PRETRIG
        elif halt:
            self.state = CAP_HALTED
        elif state == CAP_PRETRIG:
            if not arm:
                self.state = CAP_IDLE
            elif firing:
                self.state = CAP_TRIGGERED
        elif state == CAP_TRIGGERED:
            if count_complete or not arm:
                self.state = CAP_FLUSH
        elif state == CAP_FLUSH:
            if wr_idle and (not self.has_ring()
                            or (inputs["ring_empty"] and (stop_was or not in_flight))):
                self.state = CAP_IDLE
                if stop_was:
                    self.done = 1
        return out


class TrigAddrModel:
    """The writer's trigger-address tracking (spec 8), from the W and B
    handshakes it makes.

    Inputs per cycle: ``start`` (start_i), ``ring_base`` (ring_base_i, taken
    with ``start``), ``ring_size`` (the value latched at start, taken from the
    cycle after it), ``w_hs`` (WVALID & WREADY), ``w_data``, ``w_last``,
    ``b_hs`` (BVALID & BREADY), ``b_resp``, ``trig_lost`` (trig_lost_i: the
    trigger record was dropped, so ``trig_found`` sets with no address and no
    later flagged beat is the trigger record). Outputs (flops, before this
    cycle's update): ``trig_addr``, ``trig_addr_valid``, ``trig_found``.
    """

    def __init__(self):
        self.reset()

    def reset(self):
        self.trig_addr = 0
        self.valid = 0
        self.found = 0
        self.base = 0
        self.next_addr = 0
        self.size = 0
        self.err = 0
        self.open_has_trig = False
        # Bursts whose last beat went out and whose response has not come:
        # True for the one holding the trigger beat.
        self.waiting = []
        self.trig_beat_addr = None

    def step(self, inputs):
        out = {"trig_addr": self.trig_addr, "trig_addr_valid": self.valid,
               "trig_found": self.found}
        if inputs.get("start", 0):
            self.base = inputs["ring_base"] & ~7 & 0xFFFFFFFF
            self.next_addr = self.base
            self.trig_addr = 0
            self.valid = 0
            self.found = 0
            self.err = 0
            self.open_has_trig = False
            self.waiting = []
            return out
        size = inputs.get("ring_size", self.size) & ~7 & 0xFFFFFFFF
        self.size = size
        if inputs.get("b_hs", 0):
            assert self.waiting, "stimulus: B response with no burst completed"
            has_trig = self.waiting.pop(0)
            okay = inputs["b_resp"] in (AXI_OKAY, AXI_EXOKAY)
            if not okay:
                self.err = 1
            elif has_trig and not self.err:
                self.valid = 1
        # A flagged beat on the bus was stored after the trigger record was
        # taken, so it cannot go out in the cycle that reports the drop.
        flagged_beat = bool(inputs.get("w_hs", 0)) and bool((inputs.get("w_data", 0) >> 55) & 1)
        assert not (inputs.get("trig_lost", 0) and flagged_beat and not self.found), \
            "stimulus: trig_lost with a flagged beat before any trigger record"
        if inputs.get("trig_lost", 0):
            self.found = 1
        if inputs.get("w_hs", 0):
            addr = self.next_addr
            if (inputs["w_data"] >> 55) & 1 and not self.found:
                self.found = 1
                self.trig_addr = addr
                self.open_has_trig = True
            self.next_addr = self.base if addr == self.base + size - 8 else (addr + 8) & 0xFFFFFFFF
            if inputs.get("w_last", 0):
                self.waiting.append(self.open_has_trig)
                self.open_has_trig = False
        return out
