#!/usr/bin/env python3
# =============================================================================
# trace_decode.py : trace decoder and check against the commit log
# =============================================================================

import argparse
import bisect
import sys

PACKET_BYTES = 32
IMEM_PACKETS = 2048
PC_MASK = IMEM_PACKETS - 1
SHOWN = 6


class DecodeError(Exception):
    pass


# =============================================================================
# Files
# =============================================================================

def read_load(path):
    """IMEM packets of the load image, by packet address, as eight slot words."""
    words = {}
    with open(path) as source:
        for number, line in enumerate(source, 1):
            fields = line.split()
            if not fields:
                continue
            if len(fields) != 2:
                raise DecodeError("%s:%d: unparsed line" % (path, number))
            address = int(fields[0], 16)
            if address < IMEM_PACKETS * PACKET_BYTES:
                words[address] = int(fields[1], 16)
    packets = {}
    for address, word in words.items():
        pc = address // PACKET_BYTES
        slots = packets.setdefault(pc, [0] * 8)
        offset = address % PACKET_BYTES
        slots[offset // 4] = word & 0xFFFFFFFF
        slots[offset // 4 + 1] = word >> 32
    return packets


def read_commit(path):
    """Issue events of each stream and trap entries of a commit log."""
    streams = ([], [])
    traps = []
    with open(path) as source:
        for line in source:
            fields = line.split()
            if len(fields) < 2:
                continue
            cycle = int(fields[0])
            kind = fields[1].upper()
            if kind == "I":
                streams[int(fields[2], 16)].append((cycle, int(fields[3], 16)))
            elif kind == "T":
                traps.append((cycle, int(fields[2], 16), int(fields[3], 16),
                              int(fields[4], 16)))
    for stream in streams:
        stream.sort()
    traps.sort()
    return streams, traps


def read_model_trace(path):
    """Kernel claims and the STATUS.MODE and HANDLER changes of the model's
    trace log."""
    claims = []
    states = []
    with open(path) as source:
        for number, line in enumerate(source, 1):
            fields = line.split()
            if not fields:
                continue
            try:
                cycle = int(fields[0])
                if fields[1] == "K" and len(fields) == 5:
                    claims.append(Claim(cycle, fields[2] == "1", int(fields[3], 16),
                                        int(fields[4], 16) or 128))
                elif fields[1] == "M" and len(fields) == 4:
                    states.append((cycle, int(fields[2]), int(fields[3])))
                else:
                    raise ValueError
            except (ValueError, IndexError):
                raise DecodeError("%s:%d: unparsed line" % (path, number))
    if not states:
        raise DecodeError("%s holds no mode line" % path)
    return claims, states


class Claim:
    __slots__ = ("cycle", "trigger", "start", "count")

    def __init__(self, cycle, trigger, start, count):
        self.cycle = cycle
        self.trigger = trigger
        self.start = start
        self.count = count

    def __repr__(self):
        return "kernel %03x+%d by %s in cycle %d" % (
            self.start, self.count, "a trigger" if self.trigger else "start_l", self.cycle)


class Capture:
    """Bytes accepted on the ATB port, with the flush and reset marks. Byte
    offsets count from the first accepted byte, and cycles from E."""

    def __init__(self, path):
        self.data = bytearray()
        self.flushes = []
        self.resets = []
        self.writes = []
        requested = None
        run_cycle = None
        with open(path) as source:
            for number, line in enumerate(source, 1):
                fields = line.split()
                if not fields:
                    continue
                try:
                    cycle = int(fields[0])
                    kind = fields[1]
                except (ValueError, IndexError):
                    raise DecodeError("%s:%d: unparsed line" % (path, number))
                if kind == "E" and run_cycle is None and len(fields) == 2:
                    run_cycle = cycle
                    continue
                if run_cycle is None:
                    raise DecodeError("%s: no run cycle line first" % path)
                cycle -= run_cycle
                if kind == "D" and len(fields) >= 4 and len(fields) <= 7:
                    for text in fields[3:]:
                        self.data.append(int(text, 16))
                elif kind == "F" and len(fields) == 2:
                    requested = cycle
                elif kind == "A" and len(fields) == 2:
                    if requested is None:
                        raise DecodeError("%s:%d: flush done with no request" % (path, number))
                    self.flushes.append((requested, cycle, len(self.data)))
                    requested = None
                elif kind == "R" and len(fields) == 2:
                    self.resets.append((cycle, len(self.data)))
                elif kind == "W" and len(fields) == 4:
                    self.writes.append((cycle, len(self.data), int(fields[2], 16),
                                        int(fields[3], 16)))
                else:
                    raise DecodeError("%s:%d: unparsed line" % (path, number))
        if run_cycle is None:
            raise DecodeError("%s is empty" % path)
        if requested is not None:
            raise DecodeError("flush requested in cycle %d never completed" % requested)


    def control_at(self, offset):
        """TRC_CTRL as the last write before the given byte set it."""
        value = 0
        for _, position, register, data in self.writes:
            if register == TRC_CTRL and position <= offset:
                value = data
        return value

    def controls(self, offset):
        """TRC_CTRL writes after the given byte."""
        return [data for _, position, register, data in self.writes
                if register == TRC_CTRL and position > offset]

    def control_in(self, cycle):
        """TRC_CTRL as the events of a cycle see it. A write applies to the
        events of its own access cycle."""
        value = 0
        for written, _, register, data in self.writes:
            if register == TRC_CTRL and written <= cycle:
                value = data
        return value


class SysTime:
    """i_sys_time in every cycle from E, as the stimulus sets it."""

    def __init__(self, path):
        self.points = [(0, 0, 1)]
        if path:
            with open(path) as source:
                for line in source:
                    fields = line.split()
                    if len(fields) == 4 and fields[1] == "time":
                        self.points.append((int(fields[0]), int(fields[2], 16),
                                            int(fields[3])))
        self.points.sort(key=lambda point: point[0])
        self.starts = [point[0] for point in self.points]

    def at(self, cycle):
        if cycle < 0:
            return 0
        index = bisect.bisect_right(self.starts, cycle) - 1
        start, value, step = self.points[max(index, 0)]
        return (value + step * (cycle - start)) & ((1 << 64) - 1)

    def cycle_of(self, value):
        """The cycles whose time equals value, for a stimulus that counts on."""
        found = []
        for index, (start, base, step) in enumerate(self.points):
            end = self.points[index + 1][0] if index + 1 < len(self.points) else None
            if step == 0:
                if value == base:
                    found.append(start)
                continue
            offset = value - base
            if offset % step:
                continue
            cycle = start + offset // step
            if cycle >= start and (end is None or cycle < end):
                found.append(cycle)
        return found


# =============================================================================
# Control slot of a packet
# =============================================================================

OP_BR = 0x01
OP_JAL = 0x02
OP_JR = 0x03
OP_LOOP = 0x04
OP_CSRW = 0x06
OP_HALT = 0x07
OP_RTI = 0x08
OP_START_L = 0x0A
OP_VREL = 0x0B
OP_WAIT = 0x09

LOOP_CSRS = {0x010: (0, "start"), 0x011: (0, "end"), 0x012: (0, "count"),
             0x013: (1, "start"), 0x014: (1, "end"), 0x015: (1, "count")}
LOOP_ACTIVE_BIT = 16


class Control:
    """What the program image tells of a packet's CTL slot."""

    def __init__(self, pc, word):
        self.pc = pc
        self.op = word >> 26
        self.negate = bool((word >> 25) & 1)
        self.predicate = (word >> 22) & 7
        # trig.arm holds its queue entry where the predicate would be
        self.conditional = (self.op not in (0x0D, 0x10)
                            and (self.negate or self.predicate != 0))
        self.target = word & PC_MASK
        self.csr = word & 0xFFF
        self.kernel = (word >> 7) & PC_MASK, (word & 0x7F) or 128
        self.loop_id = (word >> 21) & 1
        self.loop_start = (pc + ((word >> 16) & 0xF)) & PC_MASK
        self.loop_end = (pc + ((word >> 6) & 0x3FF)) & PC_MASK

    @property
    def is_branch(self):
        return self.op in (OP_BR, OP_JAL, OP_JR, OP_RTI)

    @property
    def loop_csr(self):
        return LOOP_CSRS.get(self.csr) if self.op == OP_CSRW else None


class Image:
    def __init__(self, packets):
        self.packets = packets
        self.controls = {}

    def control(self, pc):
        if pc not in self.controls:
            if pc not in self.packets:
                raise DecodeError("decoded flow reaches packet 0x%03x, which the image "
                                  "does not hold" % pc)
            self.controls[pc] = Control(pc, self.packets[pc][3])
        return self.controls[pc]


class Loop:
    def __init__(self):
        self.active = False
        self.start = 0
        self.end = 0

    def copy(self):
        other = Loop()
        other.active, other.start, other.end = self.active, self.start, self.end
        return other

    def __repr__(self):
        return "%s %03x-%03x" % ("on" if self.active else "off", self.start, self.end)


# =============================================================================
# Comparison with the commit log
# =============================================================================

class Record:
    """One decoded packet issue. offset is the end of the trace packet that
    decided it, or None for a packet that follows from the image alone."""

    __slots__ = ("pc", "offset", "note", "decided")

    def __init__(self, pc, offset, note=None, decided=False):
        self.pc = pc
        self.offset = offset
        self.note = note
        self.decided = decided


class Segment:
    """Packets decoded from one sync up to the next gap. cycle is the cycle
    that the sync's time gives, and gap_after tells why the stream stops."""

    def __init__(self, kind, offset, cycle, on=(True, True)):
        self.kind = kind
        self.offset = offset
        self.cycle = cycle
        self.on = on
        self.records = ([], [])
        self.gap_after = None


def describe(events, index):
    if index >= len(events):
        return "end of log"
    return "cycle %d PC 0x%03x" % events[index]


def match_stream(stream, events, segments, problems, slack):
    """Places every segment's packets on the stream's commit events, in order.
    Returns the commit cycle of every matched record, by segment."""
    position = 0
    placed = []
    for number, segment in enumerate(segments):
        records = segment.records[stream]
        pcs = [record.pc for record in records]
        first = position
        if not segment.on[stream] and segment.cycle is None and number > 0:
            # A stream off from an enable change skips to the next stretch
            placed.append([])
            continue
        contiguous = number == 0 or segments[number - 1].gap_after is None
        if not contiguous and segment.cycle is not None:
            while first < len(events) and events[first][0] < segment.cycle - slack:
                first += 1
        if not pcs:
            placed.append([])
            if contiguous:
                continue
            position = first
            continue
        found = None
        if contiguous or segment.cycle is not None:
            # A resume SYNC holds the state at the start of its cycle, so its
            # first packet is the first one issued from that cycle on
            window = [pc for _, pc in events[first:first + len(pcs)]]
            if window == pcs:
                found = first
        else:
            limit = len(events) - len(pcs)
            for start in range(first, limit + 1):
                if events[start][1] == pcs[0] and \
                        [pc for _, pc in events[start:start + len(pcs)]] == pcs:
                    found = start
                    break
        if found is None:
            mismatch = first
            while mismatch - first < len(pcs) and mismatch < len(events) and \
                    events[mismatch][1] == pcs[mismatch - first]:
                mismatch += 1
            index = mismatch - first
            problems.append(
                "stream %d, segment %d (%s at byte %d): decoded packet %d is 0x%03x%s, "
                "the commit log has %s" % (
                    stream, number, segment.kind, segment.offset, index,
                    pcs[index] if index < len(pcs) else -1,
                    " (%s)" % records[index].note if index < len(pcs) and records[index].note
                    else "", describe(events, mismatch)))
            placed.append(None)
            return placed
        placed.append([events[found + index][0] for index in range(len(pcs))])
        position = found + len(pcs)
    if position != len(events) and (not segments or (segments[-1].gap_after is None and
                                                     segments[-1].on[stream])):
        problems.append("stream %d: %d issued packets after the last decoded one, from %s"
                        % (stream, len(events) - position, describe(events, position)))
    return placed


# =============================================================================
# Packets
# =============================================================================

H_RUN_SU = 0x01
H_RUN_K = 0x02
H_VALUE = 0x03
H_KSTART = 0x04
H_KDROP = 0x05
H_RETURN = 0x06
H_ENTRY = 0x07
H_HALT = 0x08
H_RESUME = 0x09
H_SYNC = 0x0A
H_TS = 0x0B
H_OVERFLOW = 0x0C
H_END = 0x0D
H_FLUSH = 0x0E

# Bytes of each packet, header included
LENGTHS = {H_RUN_SU: 2, H_RUN_K: 2, H_VALUE: 5, H_KSTART: 4, H_KDROP: 1, H_RETURN: 8,
           H_ENTRY: 12, H_HALT: 7, H_RESUME: 4, H_SYNC: 29, H_TS: 5, H_OVERFLOW: 1,
           H_END: 4, H_FLUSH: 4}
NAMES = {H_RUN_SU: "RUN SU", H_RUN_K: "RUN K", H_VALUE: "VALUE", H_KSTART: "KSTART",
         H_KDROP: "KDROP", H_RETURN: "RETURN", H_ENTRY: "ENTRY", H_HALT: "HALT",
         H_RESUME: "RESUME", H_SYNC: "SYNC", H_TS: "TS", H_OVERFLOW: "OVERFLOW", H_END: "END",
         H_FLUSH: "FLUSH"}

# DMEM_ALIGN, DMEM_RANGE and VMEM_PARITY
PRECISE_CAUSES = (10, 11, 12)

SU_POS_MAX = (1 << 12) - 1
K_POS_MAX = (1 << 8) - 1
# A VALUE position has 12 bits as well
VALUE_POS_MAX = (1 << 12) - 1


def bits(value, low, high):
    return (value >> low) & ((1 << (high - low + 1)) - 1)


def split(data, offset):
    """Returns the header kind, the packet length and the payload as an integer."""
    header = data[offset]
    if header & 0x80:
        return "ATOM", 1, header
    if header & 0xE0 == 0x40:
        return "ADDR", 1, header
    if header & 0xE0 == 0x60:
        return "ADDR", 2, header
    if header not in LENGTHS:
        raise DecodeError("byte %d: header 0x%02x is never sent" % (offset, header))
    length = LENGTHS[header]
    if offset + length > len(data):
        raise DecodeError("byte %d: %s cut short by the end of the capture"
                          % (offset, NAMES[header]))
    payload = int.from_bytes(data[offset + 1:offset + length], "little")
    return header, length, payload


def atoms_of(header):
    """Atoms of an ATOM header, oldest first, under its stop bit."""
    field = header & 0x3F
    count = field.bit_length() - 1
    if count < 1 or count > 5:
        raise DecodeError("ATOM header 0x%02x holds no stop bit of 1 to 5 atoms" % header)
    return [bool((field >> index) & 1) for index in range(count)]


# =============================================================================
# Stream state
# =============================================================================

class Su:
    def __init__(self):
        self.next = None
        self.loops = [Loop(), Loop()]
        self.stopped = False
        self.waiting = None

    def snapshot(self):
        other = Su()
        other.next = self.next
        other.loops = [loop.copy() for loop in self.loops]
        other.stopped = self.stopped
        other.waiting = self.waiting
        return other


class Kernel:
    def __init__(self):
        self.valid = False
        self.suspended = False
        self.next = None
        self.start = 0
        self.count = 0
        self.loops = [Loop(), Loop()]

    @property
    def running(self):
        return self.valid and not self.suspended

    @property
    def last(self):
        return (self.start + self.count - 1) & PC_MASK

    def snapshot(self):
        other = Kernel()
        other.valid, other.suspended, other.next = self.valid, self.suspended, self.next
        other.start, other.count = self.start, self.count
        other.loops = [loop.copy() for loop in self.loops]
        return other

    def __repr__(self):
        if not self.valid:
            return "no kernel"
        return "kernel %03x+%d %s next %03x" % (self.start, self.count,
                                               "suspended" if self.suspended else "running",
                                               self.next)


class Stream:
    """Atoms, position count and undo history of one stream."""

    def __init__(self, number):
        self.number = number
        self.queue = []
        self.head = 0
        self.since = 0
        self.partial = None
        self.history = []

    def pending(self):
        return len(self.queue) - self.head

    def take(self):
        atom = self.queue[self.head]
        self.head += 1
        if self.head == len(self.queue):
            self.queue = []
            self.head = 0
        return atom

    def reset(self, history=False):
        """A new reference point. The undo history survives it, because a
        precise trap may cancel packets issued before the reference point."""
        self.queue = []
        self.head = 0
        self.since = 0
        self.partial = None
        if history:
            self.history = []


HISTORY = 16


# =============================================================================
# Decoder
# =============================================================================

class Decoder:
    def __init__(self, image, su_on=True, k_on=True, ts_on=True, capture=None, claims=None,
                 traps=None):
        self.image = image
        self.on = (su_on, k_on)
        self.ts_on = ts_on
        # With the model's claims and entries, TS_EN is taken in the cycle of
        # each KSTART and ENTRY from the TRC_CTRL writes of the capture
        self.capture = capture
        self.ts_changes = False
        self.claims = claims
        self.claim_next = 0
        self.claim_gap = None
        self.gaps = 0
        self.traps = traps
        self.trap_next = 0
        self.sync_states = []
        self.su = Su()
        self.kernel = Kernel()
        self.streams = (Stream(0), Stream(1))
        self.synced = False
        self.segments = []
        self.segment = None
        self.offset = 0
        self.time = 0
        self.time_known = False
        self.addr_reference = 0
        self.values = []
        self.stamps = []
        self.kstart_cycle = None
        self.ts_due = None
        self.ts_cycle = None
        self.counts = {}
        self.overflows = 0
        self.syncs_checked = 0
        self.returns = []
        self.sequence = 0
        self.kernel_stopped = None

    # -------------------------------------------------------------------------
    # Records and undo
    # -------------------------------------------------------------------------

    def fail(self, message):
        raise DecodeError("byte %d: %s" % (self.offset, message))

    def record(self, stream, pc, decided, note=None):
        records = self.segment.records[stream]
        self.sequence += 1
        self.streams[stream].history.append(
            [len(records), self.su.snapshot() if stream == 0 else self.kernel.snapshot(),
             len(self.values), None, self.sequence])
        if len(self.streams[stream].history) > HISTORY:
            del self.streams[stream].history[0]
        records.append(Record(pc, self.offset, note, decided))
        if decided:
            self.streams[stream].since = 0
        else:
            self.streams[stream].since += 1

    def kernel_before(self, su_drop, k_drop):
        """The kernel state ahead of the oldest cancelled change of the kernel
        stream: a cancelled kernel packet or the RETURN of a cancelled rti."""
        found = None
        if 0 < k_drop <= len(self.streams[1].history):
            entry = self.streams[1].history[-k_drop]
            found = (entry[4], entry[1])
        if 0 < su_drop <= len(self.streams[0].history):
            for entry in self.streams[0].history[-su_drop:]:
                if entry[3] is not None and (found is None or entry[3][0] < found[0]):
                    found = entry[3]
        return found[1] if found else None

    def undo(self, stream, drop):
        """Removes the effect of the last drop packets of a stream, which a
        precise trap cancelled. Their records stay, because they issued."""
        if drop == 0:
            return True
        history = self.streams[stream].history
        if drop > len(history):
            # A decode that started at a SYNC inside the cancel window never
            # rebuilt the cancelled packets, and starts again at the next SYNC
            if len(self.segment.records[stream]) < drop:
                self.lost("cancel")
                return False
            self.fail("stream %d: %d packets to cancel, %d walked" % (stream, drop, len(history)))
        records = self.segment.records[stream]
        index, state, values = history[-drop][:3]
        for record in records[index:]:
            record.note = "cancelled"
        if stream == 0:
            self.su = state
            for value in self.values[values:]:
                self.apply_value(*value)
        else:
            self.kernel = state
        del history[-drop:]
        self.streams[stream].partial = None
        return True

    # -------------------------------------------------------------------------
    # SU walk
    # -------------------------------------------------------------------------

    def su_decision(self, pc):
        control = self.image.control(pc)
        if control.is_branch or control.op == OP_LOOP:
            return True
        return any(loop.active and loop.end == pc for loop in self.su.loops)

    def su_step(self):
        """Walks one SU packet with atoms. Returns False when the packet needs
        an atom that is not there yet."""
        stream = self.streams[0]
        su = self.su
        pc = su.next
        if pc is None or su.stopped:
            self.fail("SU atom while the SU stream has no next packet")
        if su.waiting:
            self.fail("SU atom while a %s waits for its target" % su.waiting)
        if not self.su_decision(pc):
            self.record(0, pc, False)
            su.next = (pc + 1) & PC_MASK
            return True
        control = self.image.control(pc)
        if stream.partial is None:
            stream.partial = {"stage": 0, "setup": None}
        partial = stream.partial
        if partial["stage"] == 0:
            if control.is_branch or control.op == OP_LOOP:
                if not stream.pending():
                    return False
                taken = stream.take()
                if control.is_branch and taken:
                    stream.partial = None
                    self.record(0, pc, True)
                    if control.op == OP_JR:
                        su.waiting = "jr"
                        su.next = None
                    elif control.op == OP_RTI:
                        su.waiting = "rti"
                        su.next = None
                    else:
                        su.next = control.target
                    return True
                if control.op == OP_LOOP and taken:
                    partial["setup"] = control
            partial["stage"] = 1
        for stage, index in ((1, 1), (2, 0)):
            if partial["stage"] != stage:
                continue
            loop = su.loops[index]
            if loop.active and loop.end == pc:
                if not stream.pending():
                    return False
                if stream.take():
                    stream.partial = None
                    self.record(0, pc, True)
                    # The END branches to its old START, also when the loop
                    # of its own packet rewrites this loop
                    start = loop.start
                    self.su_setup(partial["setup"])
                    su.next = start
                    return True
                loop.active = False
            partial["stage"] = stage + 1
        stream.partial = None
        self.record(0, pc, True)
        self.su_setup(partial["setup"])
        su.next = (pc + 1) & PC_MASK
        return True

    def su_setup(self, control):
        if control is not None:
            loop = self.su.loops[control.loop_id]
            loop.active = True
            loop.start = control.loop_start
            loop.end = control.loop_end

    def su_walk_to(self, position, what):
        stream = self.streams[0]
        if not self.on[0]:
            return
        if position == SU_POS_MAX:
            self.lost("%s with a saturated SU position" % what)
            return
        if stream.partial is not None or stream.pending():
            self.fail("%s while SU atoms are still unused" % what)
        while stream.since < position:
            pc = self.su.next
            if pc is None or self.su.stopped or self.su.waiting:
                self.fail("%s walks the SU %d packets past its stop" % (what, position - stream.since))
            if self.su_decision(pc):
                self.fail("%s walks the SU through decision point 0x%03x, %d packets short"
                          % (what, pc, position - stream.since))
            self.record(0, pc, False)
            self.su.next = (pc + 1) & PC_MASK
        if stream.since > position:
            self.fail("%s gives SU position %d, %d packets walked" % (what, position, stream.since))

    # -------------------------------------------------------------------------
    # Kernel walk
    # -------------------------------------------------------------------------

    def k_decision(self, pc):
        return any(loop.active and loop.end == pc for loop in self.kernel.loops)

    def k_advance(self, pc, decided):
        """Records a kernel packet that does not branch back and moves on."""
        kernel = self.kernel
        self.record(1, pc, decided)
        control = self.image.control(pc)
        if control.op == OP_LOOP:
            loop = kernel.loops[control.loop_id]
            loop.active = True
            loop.start = control.loop_start
            loop.end = control.loop_end
        if pc == kernel.last:
            kernel.valid = False
            kernel.next = None
        else:
            kernel.next = (pc + 1) & PC_MASK

    def k_step(self):
        stream = self.streams[1]
        kernel = self.kernel
        if not kernel.running:
            self.fail("kernel atom with no running kernel (%s)" % kernel)
        pc = kernel.next
        if not self.k_decision(pc):
            self.k_advance(pc, False)
            return True
        if stream.partial is None:
            stream.partial = {"stage": 1}
        partial = stream.partial
        for stage, index in ((1, 1), (2, 0)):
            if partial["stage"] != stage:
                continue
            loop = kernel.loops[index]
            if loop.active and loop.end == pc:
                if not stream.pending():
                    return False
                if stream.take():
                    stream.partial = None
                    self.record(1, pc, True)
                    start = loop.start
                    control = self.image.control(pc)
                    if control.op == OP_LOOP:
                        other = kernel.loops[control.loop_id]
                        other.active, other.start, other.end = \
                            True, control.loop_start, control.loop_end
                    kernel.next = start
                    return True
                loop.active = False
            partial["stage"] = stage + 1
        stream.partial = None
        self.k_advance(pc, True)
        return True

    def k_walk_to(self, position, what):
        stream = self.streams[1]
        if not self.on[1]:
            return
        if position == K_POS_MAX:
            self.lost("%s with a saturated kernel position" % what)
            return
        if stream.partial is not None or stream.pending():
            self.fail("%s while kernel atoms are still unused" % what)
        while stream.since < position:
            if not self.kernel.running:
                self.fail("%s walks the kernel %d packets past its end (%s)"
                          % (what, position - stream.since, self.kernel))
            pc = self.kernel.next
            if self.k_decision(pc):
                self.fail("%s walks the kernel through loop end 0x%03x" % (what, pc))
            self.k_advance(pc, False)
        if stream.since > position:
            self.fail("%s gives kernel position %d, %d packets walked"
                      % (what, position, stream.since))

    def k_walk_end(self, what):
        """Walks a running kernel to its last packet, which no atom may follow."""
        steps = 0
        while self.on[1] and self.kernel.running:
            pc = self.kernel.next
            if self.k_decision(pc):
                self.fail("%s finds the previous kernel at loop end 0x%03x with no atom"
                          % (what, pc))
            self.k_advance(pc, False)
            steps += 1
            if steps > 128:
                self.fail("%s: previous kernel runs past 128 packets" % what)

    # -------------------------------------------------------------------------
    # Atoms
    # -------------------------------------------------------------------------

    def add_atoms(self, stream, atoms):
        self.streams[stream].queue.extend(atoms)
        if not self.on[stream]:
            self.fail("atoms of stream %d, which is off" % stream)
        step = self.su_step if stream == 0 else self.k_step
        while self.streams[stream].pending():
            if not step():
                break

    # -------------------------------------------------------------------------
    # Synchronization
    # -------------------------------------------------------------------------

    def lost(self, why):
        """Decoding of both streams stops until the next SYNC."""
        if self.segment is not None:
            self.segment.gap_after = why
        self.synced = False
        self.gaps += 1

    def sync(self, payload):
        state = Su()
        state.next = bits(payload, 0, 10)
        # A SYNC does not tell whether the core is halted
        state.stopped = None
        for index, low in ((0, 13), (1, 36)):
            loop = state.loops[index]
            loop.active = bool(bits(payload, low, low))
            loop.start = bits(payload, low + 1, low + 11)
            loop.end = bits(payload, low + 12, low + 22)
        kernel = Kernel()
        kernel.valid = bool(bits(payload, 59, 59))
        kernel.suspended = bool(bits(payload, 60, 60))
        kernel.next = bits(payload, 61, 71)
        kernel.count = bits(payload, 72, 78) or 128
        kernel.start = bits(payload, 79, 89)
        for index, low in ((0, 90), (1, 113)):
            loop = kernel.loops[index]
            loop.active = bool(bits(payload, low, low))
            loop.start = bits(payload, low + 1, low + 11)
            loop.end = bits(payload, low + 12, low + 22)
        time = bits(payload, 136, 199)
        enables = (bool(bits(payload, 220, 220)), bool(bits(payload, 221, 221)))
        self.sync_states.append((self.offset - LENGTHS[H_SYNC], time, bits(payload, 11, 11),
                                 bits(payload, 12, 12)))

        if self.synced:
            self.su_walk_to(bits(payload, 200, 211), "SYNC")
            self.k_walk_to(bits(payload, 212, 219), "SYNC")
        if self.synced and enables != self.on:
            # A stream switched on or off starts a new stretch at this SYNC
            self.lost("enables")
        if self.synced:
            self.sync_check(state, kernel, time)
        else:
            self.on = enables
            self.segment = Segment("first" if not self.segments else "resume", self.offset,
                                   None, enables)
            self.segment.time = time
            self.segments.append(self.segment)
        self.su = state
        self.kernel = kernel
        if not kernel.valid:
            kernel.next = None
        for stream in self.streams:
            stream.reset(history=not self.synced)
        self.synced = True
        self.time = time
        self.time_known = True
        self.addr_reference = 0

    def sync_check(self, state, kernel, time):
        """A SYNC met while decoding must agree with the decoded state."""
        self.syncs_checked += 1
        if self.on[0]:
            if self.su.next != state.next:
                self.fail("SYNC gives SU next 0x%03x, decoded 0x%s" % (
                    state.next, "---" if self.su.next is None else "%03x" % self.su.next))
            for index in range(2):
                mine, theirs = self.su.loops[index], state.loops[index]
                if mine.active != theirs.active or \
                        (mine.active and (mine.start, mine.end) != (theirs.start, theirs.end)):
                    self.fail("SYNC gives LP%d %s, decoded %s" % (index, theirs, mine))
        if self.on[1]:
            mine = self.kernel
            if mine.valid != kernel.valid or (kernel.valid and (
                    mine.suspended != kernel.suspended or mine.next != kernel.next or
                    (mine.start, mine.count) != (kernel.start, kernel.count))):
                self.fail("SYNC gives %s, decoded %s" % (kernel, mine))
            if kernel.valid:
                for index in range(2):
                    mine, theirs = self.kernel.loops[index], kernel.loops[index]
                    if mine.active != theirs.active or (
                            mine.active and (mine.start, mine.end) != (theirs.start, theirs.end)):
                        self.fail("SYNC gives SLP%d %s, decoded %s" % (index, theirs, mine))
        if self.time_known and time < self.time:
            self.fail("SYNC time 0x%x is below the last time 0x%x" % (time, self.time))

    # -------------------------------------------------------------------------
    # Packets
    # -------------------------------------------------------------------------

    def apply_value(self, register, data):
        loop = self.su.loops[register // 3]
        field = register % 3
        if field == 0:
            loop.start = data & PC_MASK
        elif field == 1:
            loop.end = data & PC_MASK
        else:
            loop.active = bool((data >> LOOP_ACTIVE_BIT) & 1)

    def value(self, payload):
        register = bits(payload, 0, 2)
        position = bits(payload, 3, 14)
        data = bits(payload, 15, 31)
        if register > 5:
            self.fail("VALUE of register %d" % register)
        if not self.on[0]:
            self.fail("VALUE while the SU stream is off")
        if position == VALUE_POS_MAX:
            self.lost("VALUE with a saturated position")
            return
        self.su_walk_to(position, "VALUE")
        self.apply_value(register, data)
        self.values.append((register, data))

    def kstart(self, payload):
        trigger = bits(payload, 0, 0)
        count = bits(payload, 1, 7) or 128
        start = bits(payload, 8, 18)
        if not self.on[1]:
            self.fail("KSTART while the kernel stream is off")
        if self.streams[1].pending() or self.streams[1].partial:
            self.fail("KSTART while kernel atoms are still unused")
        if self.kernel.suspended:
            self.fail("KSTART with a suspended kernel (%s)" % self.kernel)
        self.k_walk_end("KSTART")
        # SLP0 and SLP1 keep their state from one kernel to the next
        loops = self.kernel.loops
        self.kernel = Kernel()
        self.kernel.loops = loops
        self.kernel.valid = True
        self.kernel.start, self.kernel.count, self.kernel.next = start, count, start
        self.streams[1].since = 0
        self.kstart_trigger = bool(trigger)
        self.kstart_records = len(self.segment.records[1])
        self.counts["trigger_starts" if trigger else "start_l_starts"] = \
            self.counts.get("trigger_starts" if trigger else "start_l_starts", 0) + 1
        cycle = None
        if self.claims is not None:
            claim = self.match_claim(start, count)
            if claim.trigger != bool(trigger):
                self.fail("KSTART of kernel %03x+%d gives trigger %d, the model has %s"
                          % (start, count, trigger, claim))
            self.counts["claims_checked"] = self.counts.get("claims_checked", 0) + 1
            cycle = claim.cycle
        self.kstart_cycle = cycle
        if self.stamp_due(cycle, "KSTART"):
            self.ts_due = ("KSTART", 1, self.segment, len(self.segment.records[1]),
                           (bool(trigger), start, count))
            self.ts_cycle = cycle

    def match_claim(self, start, count):
        """The model's claim of a KSTART. With no gap since the last KSTART it
        must be the next claim, and after a gap the next one of the same
        kernel."""
        strict = self.claim_gap == self.gaps
        index = self.claim_next
        while index < len(self.claims):
            claim = self.claims[index]
            if (claim.start, claim.count) == (start, count):
                break
            if strict:
                self.fail("KSTART of kernel %03x+%d, the model's next claim is %s"
                          % (start, count, claim))
            index += 1
        if index == len(self.claims):
            self.fail("KSTART of kernel %03x+%d, which the model never claims after claim %d"
                      % (start, count, self.claim_next))
        self.claim_next = index + 1
        self.claim_gap = self.gaps
        return self.claims[index]

    def stamp_due(self, cycle, what):
        """Whether TS_EN was set in the cycle of a KSTART or ENTRY."""
        if cycle is None and self.ts_changes:
            self.fail("%s of a trace in which TS_EN changes, with no cycle from the model"
                      % what)
        if self.capture is None or cycle is None:
            on = self.ts_on
        else:
            control = self.capture.control_in(cycle)
            on = bool(control & CTRL_EN and control & CTRL_TS_EN)
        if not on:
            name = "stamps_off"
            self.counts[name] = self.counts.get(name, 0) + 1
        return on

    def kdrop(self):
        if not self.kernel.running or self.kernel.next != self.kernel.start or \
                len(self.segment.records[1]) != getattr(self, "kstart_records", -1):
            self.fail("KDROP of a kernel that issued or did not start (%s)" % self.kernel)
        if not getattr(self, "kstart_trigger", False):
            self.fail("KDROP of a kernel that start_l took")
        # The ENTRY of a precise trap taken at the end of D + 1 or D + 2 ends
        # the kernel itself, also when a window has cancelled the start in
        # D + 2, so that stop has no KDROP
        if self.traps is not None and self.kstart_cycle is not None and any(
                cycle - self.kstart_cycle in (1, 2) and cause in PRECISE_CAUSES
                for cycle, cause, _, _ in self.traps):
            self.fail("KDROP of the trigger start claimed in cycle %d, which a precise trap "
                      "stops at the end of D + 1 or D + 2" % self.kstart_cycle)
        self.kernel.valid = False
        self.kernel.next = None

    def addr(self, length, header, payload_byte):
        su = self.su
        if su.waiting != "jr":
            self.fail("ADDR with no taken jr waiting")
        if length == 1:
            target = (self.addr_reference & 0x7E0) | (header & 0x1F)
        else:
            target = ((payload_byte & 0x3F) << 5) | (header & 0x1F)
            if payload_byte & 0xC0:
                self.fail("ADDR long with bits above [10:5] set")
        self.addr_reference = target
        su.waiting = None
        su.next = target

    def returned(self, payload):
        su = self.su
        if self.on[0] and su.waiting != "rti":
            self.fail("RETURN with no taken rti waiting")
        target = bits(payload, 0, 10)
        loose = bits(payload, 11, 11)
        eseq = bits(payload, 12, 41)
        k_pos = bits(payload, 42, 49)
        resume = bits(eseq, 0, 10)
        valid = bits(eseq, 11, 11)
        start = bits(eseq, 19, 29)
        count = bits(eseq, 12, 18) or 128
        su.waiting = None
        su.next = target

        # Kernel packets up to the rti's cycle
        self.k_walk_to(k_pos, "RETURN")
        if not self.synced:
            return
        if self.on[1] and self.on[0] and self.segment.records[0]:
            self.returns.append((self.segment, len(self.segment.records[0]) - 1,
                                 len(self.segment.records[1]), k_pos, self.offset))

        # Undo point of a precise trap that cancels the rti
        history = self.streams[0].history
        if history:
            self.sequence += 1
            history[-1][3] = (self.sequence, self.kernel.snapshot())

        kernel = self.kernel
        running = kernel.running
        if running and (not loose or valid):
            kernel.valid = False
            kernel.next = None
            self.counts["kernels_ended"] = self.counts.get("kernels_ended", 0) + 1
            self.kernel_stopped = (self.segment, len(self.segment.records[1]))
            for stamp in self.stamps[-2:]:
                kind, stream, segment, index, _ = stamp[0]
                if kind == "KSTART" and (segment, index) == self.kernel_stopped:
                    stamp[2] = False
        if loose and valid:
            # A handler may write ESEQ, so the kernel resumes where the RETURN
            # says, as the SU does at its target
            kernel.valid, kernel.suspended = True, False
            kernel.start, kernel.count, kernel.next = start, count, resume
            self.counts["kernel_resumes"] = self.counts.get("kernel_resumes", 0) + 1
        elif loose and kernel.suspended:
            kernel.valid = False
            kernel.suspended = False
            kernel.next = None
            self.counts["kernels_dropped"] = self.counts.get("kernels_dropped", 0) + 1
        elif loose and running:
            self.counts["kernels_kept"] = self.counts.get("kernels_kept", 0) + 1
        self.streams[1].reset()

    def entry(self, payload):
        irq = bits(payload, 0, 0)
        code = bits(payload, 1, 5)
        precise = bits(payload, 6, 6)
        entered = bits(payload, 7, 7)
        su_pos = bits(payload, 8, 19)
        su_drop = bits(payload, 20, 22)
        k_pos = bits(payload, 23, 30)
        k_drop = bits(payload, 31, 33)
        epc = bits(payload, 34, 44)
        eseq = bits(payload, 45, 74)
        handler = bits(payload, 75, 85)
        what = "interrupt %d" % code if irq else "trap %d" % code
        self.su_walk_to(su_pos, "ENTRY")
        self.k_walk_to(k_pos, "ENTRY")
        self.stamp_stopped()
        if not self.synced:
            return
        if (su_drop or k_drop) and not precise:
            self.fail("%s cancels packets without the precise bit" % what)
        kernel = self.kernel_before(su_drop, k_drop)
        if not self.undo(1, k_drop) or not self.undo(0, su_drop):
            return
        if kernel is not None:
            self.kernel = kernel
        if self.on[0] and self.su.next != epc:
            self.fail("%s EPC 0x%03x, decoded SU next 0x%03x" % (what, epc, self.su.next or 0))
        kernel = self.kernel
        if irq:
            if bits(eseq, 11, 11):
                # A nested entry finds the kernel suspended already
                resume = (bits(eseq, 19, 29), bits(eseq, 12, 18) or 128, bits(eseq, 0, 10))
                if self.on[1] and (not kernel.valid or
                                   (kernel.start, kernel.count, kernel.next) != resume):
                    self.fail("%s suspends kernel %03x+%d at 0x%03x, decoded %s"
                              % ((what,) + resume + (kernel,)))
                kernel.suspended = True
            elif kernel.running and self.on[1]:
                self.fail("%s leaves ESEQ invalid while %s" % (what, kernel))
            cycle = self.entry_cycle(code, epc)
            if self.stamp_due(cycle, "ENTRY"):
                # One TS serves a KSTART and an ENTRY of the same cycle
                if self.ts_due is not None and None not in (cycle, self.ts_cycle) and \
                        cycle != self.ts_cycle:
                    self.fail("%s of cycle %d finds the %s of cycle %d without its TS"
                              % (what, cycle, self.ts_due[0], self.ts_cycle))
                self.ts_due = ("ENTRY", 0, self.segment, len(self.segment.records[0]), None)
                self.ts_cycle = cycle
        elif kernel.running:
            kernel.valid = False
            kernel.next = None
        self.streams[0].reset()
        self.streams[1].reset()
        self.su.waiting = None
        if entered:
            self.su.next = handler
            self.su.stopped = False
        else:
            self.su.next = epc
            self.su.stopped = True
        name = "interrupt_entries" if irq else "trap_entries"
        self.counts[name] = self.counts.get(name, 0) + 1
        if precise:
            self.counts["precise_entries"] = self.counts.get("precise_entries", 0) + 1
        self.entries.append((irq, code, epc, handler, entered, len(self.segment.records[0])))

    def entry_cycle(self, line, epc):
        """The cycle of an interrupt ENTRY, the one after the boundary at
        which the commit log has its T event."""
        if self.traps is None:
            return None
        index = self.trap_next
        while index < len(self.traps) and self.traps[index][1:3] != (0x20 + line, epc):
            index += 1
        if index == len(self.traps):
            if self.ts_changes:
                self.fail("interrupt %d at EPC 0x%03x has no T event in the commit log, so "
                          "its TS_EN is not known" % (line, epc))
            return None
        self.trap_next = index + 1
        return self.traps[index][0] + 1

    def stamp_stopped(self):
        """A kernel taken but stopped by an entry or a halt before its first
        packet has no issue cycle that its TS can be checked against."""
        for stamp in self.stamps[-2:]:
            kind, stream, segment, index, _ = stamp[0]
            if segment is self.segment and len(self.segment.records[stream]) == index:
                stamp[2] = False

    def halt(self, payload):
        su_pos = bits(payload, 0, 11)
        k_pos = bits(payload, 12, 19)
        su_next = bits(payload, 20, 30)
        k_run = bits(payload, 31, 31)
        k_next = bits(payload, 32, 42)
        self.su_walk_to(su_pos, "HALT")
        self.k_walk_to(k_pos, "HALT")
        self.stamp_stopped()
        if not self.synced:
            return
        if self.on[0] and not self.su.stopped and self.su.next != su_next:
            self.fail("HALT at SU 0x%03x, decoded 0x%03x" % (su_next, self.su.next or 0))
        if self.on[0] and self.su.stopped and self.su.next != su_next:
            self.fail("HALT at SU 0x%03x after a trap halt at 0x%03x" % (su_next, self.su.next))
        if self.on[1] and k_run and (not self.kernel.running or self.kernel.next != k_next):
            self.fail("HALT with the kernel at 0x%03x, decoded %s" % (k_next, self.kernel))
        if self.on[1] and not k_run and self.kernel.running:
            self.fail("HALT with no running kernel, decoded %s" % self.kernel)
        self.su.next = su_next
        self.su.stopped = True
        self.counts["halts"] = self.counts.get("halts", 0) + 1

    def resume(self, payload):
        start = bits(payload, 0, 10)
        k_run = bits(payload, 11, 11)
        k_next = bits(payload, 12, 22)
        if self.on[0] and self.su.stopped is False and self.streams[0].since:
            self.fail("RESUME while the SU runs")
        if self.on[1] and k_run and not self.kernel.running:
            self.fail("RESUME of a kernel, decoded %s" % self.kernel)
        if self.on[1] and not k_run and self.kernel.running:
            self.fail("RESUME without the running kernel, decoded %s" % self.kernel)
        self.su.next = start
        self.su.stopped = False
        if k_run:
            self.kernel.next = k_next
        self.streams[0].reset()
        self.streams[1].reset()
        self.counts["resumes"] = self.counts.get("resumes", 0) + 1

    def timestamp(self, payload):
        if self.ts_due is None:
            self.fail("TS with no KSTART or interrupt ENTRY of a cycle with TS_EN set before it")
        low = payload & 0xFFFFFFFF
        self.time += (low - self.time) & 0xFFFFFFFF
        # A KSTART whose kernel an rti of the same cycle ended has no first packet
        kind, _, segment, index, _ = self.ts_due
        checkable = not (kind == "KSTART" and (segment, index) == self.kernel_stopped)
        self.stamps.append([self.ts_due, self.time, checkable])
        self.ts_due = None

    def flush(self, payload):
        self.su_walk_to(bits(payload, 0, 11), "FLUSH")
        self.k_walk_to(bits(payload, 12, 19), "FLUSH")

    def end(self, payload):
        self.su_walk_to(bits(payload, 0, 11), "END")
        self.k_walk_to(bits(payload, 12, 19), "END")
        self.lost("end")
        self.counts["ends"] = self.counts.get("ends", 0) + 1

    # -------------------------------------------------------------------------
    # Stream
    # -------------------------------------------------------------------------

    GROUP2 = (H_SYNC, H_VALUE, H_KSTART, H_OVERFLOW)

    def run(self, data, dump=None):
        self.entries = []
        offset = 0
        while offset < len(data):
            kind, length, payload = split(data, offset)
            if dump is not None:
                dump.write("%6d %-8s %s\n" % (offset, NAMES.get(kind, kind),
                                              data[offset:offset + length].hex(" ")))
            self.offset = offset + length
            self.counts[NAMES.get(kind, kind)] = self.counts.get(NAMES.get(kind, kind), 0) + 1
            if self.ts_due is not None and kind in self.GROUP2:
                self.fail("%s after %s with no TS" % (NAMES[kind], self.ts_due[0]))
            if kind == H_OVERFLOW:
                self.overflows += 1
                self.lost("overflow")
            elif kind == H_SYNC:
                self.sync(payload)
            elif not self.synced:
                if kind != H_END or self.segment is None or self.segment.gap_after != "overflow":
                    self.fail("%s before the first SYNC of a trace"
                              % NAMES.get(kind, kind))
                self.counts["ends"] = self.counts.get("ends", 0) + 1
            elif kind == "ATOM":
                self.add_atoms((payload >> 6) & 1, atoms_of(payload))
            elif kind == "ADDR":
                self.addr(length, data[offset], data[offset + 1] if length == 2 else 0)
            elif kind in (H_RUN_SU, H_RUN_K):
                if payload == 0:
                    self.fail("RUN of length 0")
                self.add_atoms(0 if kind == H_RUN_SU else 1, [True] * payload)
            elif kind == H_VALUE:
                self.value(payload)
            elif kind == H_KSTART:
                self.kstart(payload)
            elif kind == H_KDROP:
                self.kdrop()
            elif kind == H_RETURN:
                self.returned(payload)
            elif kind == H_ENTRY:
                self.entry(payload)
            elif kind == H_HALT:
                self.halt(payload)
            elif kind == H_RESUME:
                self.resume(payload)
            elif kind == H_TS:
                self.timestamp(payload)
            elif kind == H_END:
                self.end(payload)
            elif kind == H_FLUSH:
                self.flush(payload)
            offset += length
        self.offset = offset
        if self.ts_due is not None:
            self.fail("trace ends after %s with no TS" % self.ts_due[0])


# =============================================================================
# Checks
# =============================================================================

TRC_CTRL = 0xA00
CTRL_EN, CTRL_SU_EN, CTRL_K_EN, CTRL_TS_EN = 1, 2, 4, 8


def segment_cycles(segments, time):
    """The cycle of each resume SYNC, from its time and the stimulus."""
    last = None
    for segment in segments:
        if segment.kind == "first":
            segment.cycle = None
            continue
        candidates = [cycle for cycle in time.cycle_of(segment.time)
                      if last is None or cycle >= last]
        segment.cycle = min(candidates) if candidates else None
        if segment.cycle is not None:
            last = segment.cycle


def check_flushes(capture, segments, placed, problems):
    """Every packet issued up to and including the cycle of a flush request
    must be decoded from bytes that left the port up to o_afready."""
    checked = 0
    for requested, done, limit in capture.flushes:
        for stream in range(2):
            for segment, cycles in zip(segments, placed[stream]):
                if not cycles:
                    continue
                for record, cycle in zip(segment.records[stream], cycles):
                    if cycle > requested:
                        break
                    checked += 1
                    if record.offset > limit and record.offset is not None:
                        problems.append(
                            "flush requested in cycle %d, done in %d after byte %d: packet "
                            "0x%03x of stream %d issued in cycle %d is decided by byte %d"
                            % (requested, done, limit, record.pc, stream, cycle, record.offset))
                        return checked
    return checked


def check_returns(decoder, streams, placed, problems):
    """The kernel position of every RETURN against the model's kernel packets
    issued up to and including the cycle of its rti. Returns the number
    checked."""
    checked = 0
    cycles = [event[0] for event in streams[1]]
    for segment, su_index, k_records, k_pos, offset in decoder.returns:
        number = decoder.segments.index(segment)
        su_cycles = placed[0][number]
        k_cycles = placed[1][number]
        if not su_cycles or su_index >= len(su_cycles) or k_cycles is None:
            continue
        rti = su_cycles[su_index]
        if number == 0:
            base = 0
        elif k_cycles:
            base = bisect.bisect_left(cycles, k_cycles[0])
        elif segment.cycle is not None:
            base = bisect.bisect_left(cycles, segment.cycle)
        else:
            continue
        issued = bisect.bisect_right(cycles, rti) - base
        checked += 1
        if 0 < k_records <= len(k_cycles) and k_cycles[k_records - 1] == rti:
            decoder.counts["returns_beside_kernel"] = \
                decoder.counts.get("returns_beside_kernel", 0) + 1
            if segment.records[1][k_records - 1].decided:
                decoder.counts["returns_beside_kernel_atom"] = \
                    decoder.counts.get("returns_beside_kernel_atom", 0) + 1
        if issued != k_records:
            problems.append("RETURN at byte %d of the rti issued in cycle %d gives k_pos %d, "
                            "the model's kernel packets up to that cycle give %d"
                            % (offset, rti, k_pos, k_pos + issued - k_records))
            return checked
    return checked


def check_entries(decoder, traps, problems):
    """Decoded entries in order against the T events of the commit log."""
    position = 0
    gaps = any(segment.gap_after for segment in decoder.segments[:-1])
    for irq, code, epc, handler, entered, _ in decoder.entries:
        cause = 0x20 + code if irq else code
        while position < len(traps) and (traps[position][1], traps[position][2]) != (cause, epc):
            if not gaps:
                problems.append("commit log has %s cause 0x%02x at 0x%03x in cycle %d, the "
                                "trace %s" % ("interrupt" if traps[position][1] >= 0x20
                                              else "trap", traps[position][1],
                                              traps[position][2], traps[position][0],
                                              "skips it"))
                return
            position += 1
        if position == len(traps):
            problems.append("trace has ENTRY cause 0x%02x EPC 0x%03x that the commit log "
                            "does not have" % (cause, epc))
            return
        position += 1
    if not gaps and position != len(traps):
        problems.append("%d trap or interrupt entries of the commit log are not in the trace"
                        % (len(traps) - position))


def check_sync_states(decoder, time, states, problems):
    """MODE and HANDLER of every SYNC against the model's state at the start
    of the SYNC's cycle, found from its time. A time held over several cycles
    passes when any of them agrees. Returns the number checked."""
    checked = 0
    last = None
    cycles = [state[0] for state in states]
    for number, (offset, value, mode, handler) in enumerate(decoder.sync_states):
        candidates = [cycle for cycle in time.cycle_of(value) if last is None or cycle >= last]
        if not candidates and number == 0 and value <= time.at(0):
            # The enable SYNC comes before the run cycle, in the reset state
            candidates = [-1]
        if not candidates:
            problems.append("SYNC at byte %d holds time 0x%x, which no cycle of the stimulus "
                            "has" % (offset, value))
            return checked
        expected = []
        for cycle in candidates:
            index = bisect.bisect_right(cycles, cycle) - 1
            expected.append(states[index][1:] if index >= 0 else (0, 0))
        checked += 1
        if (mode, handler) not in expected:
            problems.append("SYNC at byte %d of cycle %d gives MODE %d HANDLER %d, the model "
                            "has MODE %d HANDLER %d" % ((offset, candidates[0], mode, handler) +
                                                        tuple(expected[0])))
            return checked
        last = candidates[0]
    return checked


def check_stamps(decoder, placed, time, problems):
    """A TS follows each KSTART and interrupt ENTRY with the low 32 bits of
    the time of its cycle. The KSTART of a start_l has the cycle in which the
    start_l issued. Any other KSTART or ENTRY lies after the stream's packet
    before it and at least two cycles before the kernel's or the handler's
    first packet, which a hold can delay further. Returns the number checked."""
    checked = 0
    mask = 0xFFFFFFFF
    for (kind, stream, segment, index, extra), value, checkable in decoder.stamps:
        number = decoder.segments.index(segment)
        cycles = placed[stream][number]
        if not checkable or cycles is None or index >= len(cycles):
            continue
        first = cycles[index]
        checked += 1
        expected = None
        if kind == "KSTART" and not extra[0] and placed[0][number]:
            su_records = segment.records[0]
            su_cycles = placed[0][number]
            for position in range(len(su_cycles) - 1, -1, -1):
                if su_cycles[position] > first - TS_LEAD:
                    continue
                control = decoder.image.control(su_records[position].pc)
                if control.op == OP_START_L and control.kernel == extra[1:]:
                    expected = su_cycles[position]
                    break
        if expected is not None:
            if value & mask != time.at(expected) & mask:
                problems.append("TS after the KSTART of the start_l issued in cycle %d is 0x%x, "
                                "time 0x%x" % (expected, value & mask, time.at(expected) & mask))
            continue
        low = cycles[index - 1] if index > 0 else first - TS_SEARCH
        if not any(time.at(cycle) & mask == value & mask
                   for cycle in range(low, first - TS_LEAD + 1)):
            problems.append("TS after %s is 0x%x, no cycle from %d to %d has that time, the "
                            "packet it names issued in cycle %d" % (
                                kind, value & mask, low, first - TS_LEAD, first))
    return checked


TS_SEARCH = 4096
TS_LEAD = 2


def main():
    parser = argparse.ArgumentParser(description="decode a Meilen-VDSP trace capture")
    parser.add_argument("--load", required=True, help="load image of the program")
    parser.add_argument("--capture", required=True, help="ATB capture of the testbench")
    parser.add_argument("--commit", help="commit log of the model; without it the capture "
                        "after its last reset is decoded and not compared")
    parser.add_argument("--stim", help="stimulus, for i_sys_time")
    parser.add_argument("--model-trace", help="the model's kernel claims and mode changes, "
                        "which the KSTART trigger bits, the SYNC MODE and HANDLER bits and a "
                        "TS_EN change need")
    parser.add_argument("--dump", action="store_true", help="print every packet")
    parser.add_argument("--expect", action="append", default=[],
                        help="NAME=N: the decode must count at least N of NAME, "
                        "NAME==N: exactly N")
    args = parser.parse_args()

    problems = []
    try:
        image = Image(read_load(args.load))
        capture = Capture(args.capture)
        time = SysTime(args.stim)
        start = 0
        if args.commit:
            streams, traps = read_commit(args.commit)
        else:
            streams, traps = ([], []), []
            start = capture.resets[-1][1] if capture.resets else 0
        control = capture.control_at(start)
        ts_changes = any(later & CTRL_EN and (later ^ control) & CTRL_TS_EN
                         for later in capture.controls(start))
        if ts_changes and not args.model_trace:
            raise DecodeError("TRC_CTRL changes TS_EN during the trace, which is followed "
                              "only with the model's trace log")
        claims, states = None, None
        if args.model_trace:
            claims, states = read_model_trace(args.model_trace)
        decoder = Decoder(image, bool(control & CTRL_SU_EN), bool(control & CTRL_K_EN),
                          bool(control & CTRL_TS_EN), capture if args.model_trace else None,
                          claims, traps if args.model_trace else None)
        decoder.ts_changes = ts_changes
        if control & CTRL_EN:
            decoder.run(capture.data[start:], sys.stdout if args.dump else None)
        elif capture.data:
            raise DecodeError("%d bytes captured with the trace off" % len(capture.data))
    except DecodeError as error:
        print("TRACE DECODE FAILED: %s" % error)
        return 1

    if not args.commit:
        decoded = [sum(len(segment.records[stream]) for segment in decoder.segments)
                   for stream in range(2)]
        print("trace after byte %d: %d bytes, %d SU and %d kernel packets decoded, not compared"
              % (start, len(capture.data) - start, decoded[0], decoded[1]))
        if not decoder.segments:
            print("TRACE DECODE FAILED: no SYNC after the last reset")
            return 1
        print("TRACE DECODE PASSED")
        return 0

    segment_cycles(decoder.segments, time)
    placed = [[], []]
    for stream in range(2):
        if any(segment.on[stream] for segment in decoder.segments):
            placed[stream] = match_stream(stream, streams[stream], decoder.segments, problems, 0)
        else:
            placed[stream] = [None] * len(decoder.segments)
    flushes = 0
    stamps = 0
    states_checked = 0
    if not problems:
        flushes = check_flushes(capture, decoder.segments, placed, problems)
        check_entries(decoder, traps, problems)
        stamps = check_stamps(decoder, placed, time, problems)
        decoder.counts["returns_checked"] = check_returns(decoder, streams, placed, problems)
    if not problems and states is not None:
        states_checked = check_sync_states(decoder, time, states, problems)
    decoder.counts["flushes"] = len(capture.flushes)
    decoder.counts["stretches"] = len(decoder.segments)
    for expectation in args.expect:
        name, _, count = expectation.partition("=")
        exact = count.startswith("=")
        count = int(count.lstrip("=") or 1)
        seen = decoder.overflows if name == "overflows" else decoder.counts.get(name, 0)
        if exact and seen != count:
            problems.append("expected exactly %d %s, decoded %d" % (count, name, seen))
        elif not exact and seen < count:
            problems.append("expected at least %d %s, decoded %d" % (count, name, seen))

    decoded = [sum(len(segment.records[stream]) for segment in decoder.segments)
               for stream in range(2)]
    print("trace: %d bytes, %d segments, %d overflows, %d syncs checked, %d flushes (%d "
          "packets checked against them)" % (len(capture.data), len(decoder.segments),
                                             decoder.overflows, decoder.syncs_checked,
                                             len(capture.flushes), flushes))
    print("decoded %d SU and %d kernel packets of %d and %d issued, %d of %d TS checked" % (
        decoded[0], decoded[1], len(streams[0]), len(streams[1]), stamps, len(decoder.stamps)))
    print("MODE and HANDLER of %d of %d SYNC checked, trigger bits of %d KSTART checked" % (
        states_checked, len(decoder.sync_states), decoder.counts.get("claims_checked", 0)))
    print("packets: " + ", ".join("%s %d" % item for item in sorted(decoder.counts.items())))
    if problems:
        for problem in problems[:SHOWN]:
            print("TRACE MISMATCH: " + problem)
        return 1
    print("TRACE DECODE PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
