#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# trace_ref.py
# Trace encoder reference and byte comparison of a bench log
# -----------------------------------------------------------------------------

import argparse
import collections
import copy
import sys

# =============================================================================
# Datasheet figures
# =============================================================================

FIFO_BYTES = 256
RECOVER_FREE = 128
PORT_BYTES = 4
RUN_MAX = 255
ATOMS_PER_BYTE = 5
SU_POS_MAX = 4095
K_POS_MAX = 255
SU_POS_SYNC = 2048
CANCEL_CYCLES = 5
END_FREE = 5
ATOM_BYTES_MAX = 8

# Cycles from the transfer of the last flushed byte to o_afready. The datasheet
# gives no figure, so the bench takes the latency of the RTL and holds it fixed.
FLUSH_LATENCY = 2

# A flush passes the stages like the events of its cycle, so it completes no
# earlier than this many cycles after that cycle, even with nothing to send
FLUSH_PASS = 5

RUN_SU, RUN_K, VALUE, KSTART, KDROP, RETURN = 0x01, 0x02, 0x03, 0x04, 0x05, 0x06
ENTRY, HALT, RESUME, SYNC, TS, OVERFLOW, END, FLUSH = 0x07, 0x08, 0x09, 0x0A, 0x0B, 0x0C, 0x0D, 0x0E
LENGTHS = {RUN_SU: 2, RUN_K: 2, VALUE: 5, KSTART: 4, KDROP: 1, RETURN: 8, ENTRY: 12, HALT: 7,
           RESUME: 4, SYNC: 29, TS: 5, OVERFLOW: 1, END: 4, FLUSH: 4}
NAMES = {RUN_SU: "RUN_SU", RUN_K: "RUN_K", VALUE: "VALUE", KSTART: "KSTART", KDROP: "KDROP",
         RETURN: "RETURN", ENTRY: "ENTRY", HALT: "HALT", RESUME: "RESUME", SYNC: "SYNC", TS: "TS",
         OVERFLOW: "OVERFLOW", END: "END", FLUSH: "FLUSH"}

REG_CTRL, REG_SYNC, REG_ATID, REG_STATUS = 0x00, 0x04, 0x08, 0x0C
CSR_LOOP_FIRST, CSR_LOOP_LAST = 0x010, 0x015

# Fields of a C line of the bench log, in order
FIELDS = """cycle rst_n su_issue k_issue atom_valid atom jr_taken rti_taken target
ih ib oh ob lp1_active lp1_start lp1_end lp0_active lp0_start lp0_end
claim trigger claim_start claim_count drop k_running k_suspended k_start k_count k_next
sih sib soh sob slp1_active slp1_start slp1_end slp0_active slp0_start slp0_end
csr_valid csr_addr csr_data trap_valid trap_irq trap_line trap_cause trap_pc trap_tval
entry_valid entry_pc kill halt_valid halt_pc start start_pc next_pc mode handler
estatus_mode eseq time sel write addr wdata strb atready afvalid""".split()
OUT_FIELDS = "cycle rdata slverr atdata atbytes atid atvalid afready".split()


class Event:
    def __init__(self, values):
        for name, value in zip(FIELDS, values):
            setattr(self, name, value)


def pack(fields):
    """Payload bytes from (value, width) pairs, bit 0 first."""
    value, shift = 0, 0
    for field, width in fields:
        value |= (field & ((1 << width) - 1)) << shift
        shift += width
    return list(value.to_bytes((shift + 7) // 8, "little"))


def packet(header, fields=()):
    return [header] + (pack(fields) if fields else [])


# =============================================================================
# Packet formation state of one trace
# =============================================================================

class Form:
    def __init__(self):
        self.open = [[], []]
        self.run = [0, 0]
        self.su_pos = 0
        self.k_pos = 0
        self.addr_ref = 0

    def close(self, stream):
        if self.open[stream]:
            atoms = self.open[stream]
            self.open[stream] = []
            return [self.atom_byte(stream, atoms)]
        if self.run[stream]:
            length = self.run[stream]
            self.run[stream] = 0
            return packet(RUN_K if stream else RUN_SU, [(length, 8)])
        return []

    def close_both(self):
        return self.close(0) + self.close(1)

    def holds_atoms(self):
        return bool(self.open[0] or self.open[1] or self.run[0] or self.run[1])

    @staticmethod
    def atom_byte(stream, atoms):
        value = 0x80 | (stream << 6) | (1 << len(atoms))
        for k, atom in enumerate(atoms):
            value |= atom << k
        return value

    def add_atoms(self, stream, atoms):
        out = []
        if not atoms:
            return out
        if not self.open[stream] and all(atoms):
            if self.run[stream] + len(atoms) > RUN_MAX:
                out += self.close(stream)
            self.run[stream] += len(atoms)
            return out
        if self.run[stream]:
            out += self.close(stream)
        self.open[stream] = self.open[stream] + list(atoms)
        if len(self.open[stream]) >= ATOMS_PER_BYTE:
            out.append(self.atom_byte(stream, self.open[stream][:ATOMS_PER_BYTE]))
            self.open[stream] = self.open[stream][ATOMS_PER_BYTE:]
        return out


# =============================================================================
# Encoder reference
# =============================================================================

class Reference:
    def __init__(self, log):
        self.errors = 0
        self.checks = 0
        self.log = log
        self.counts = collections.Counter()
        self.edge_free = collections.Counter()
        self.longest = collections.Counter()
        self.worst_next = None
        self.printed = 0
        self.show = False
        self.reset()

    # After the first 40 errors, one error is printed in each stretch of 500
    # cycles, so a later fault still shows behind the trail of an earlier one
    def error(self, cycle, text):
        self.errors += 1
        if self.errors <= 40 or cycle >= self.printed + 500:
            self.printed = cycle
            self.log(f"ERROR cycle {cycle}: {text}")
            self.show = True
        else:
            self.show = False

    def expect(self, cycle, what, seen, expected):
        self.checks += 1
        if seen != expected:
            self.error(cycle, f"{what}: expected {expected:#x}, seen {seen:#x}")
            return False
        return True

    def reset(self):
        self.en = self.su_en = self.k_en = self.ts_en = 0
        self.period = 1024
        self.atid = 1
        self.overflows = 0
        self.overflow = False
        self.end_pending = None
        self.started = False
        self.sync_req = False
        self.sync_reasons = set()
        self.su_wait = self.k_wait = False
        self.enable_change = False
        self.form = Form()
        self.sync_bytes = 0
        self.period_due = False
        self.fifo = collections.deque()
        self.origin = collections.deque()
        self.port_origin = []
        self.port = None
        self.pipe = {}
        self.formed = 0
        self.accepted = 0
        self.flush = None
        self.flush_mark = None
        self.flush_done_at = None
        self.prev = None
        self.synced = False
        self.resume_point = None
        self.fit_length = 0
        self.issues = collections.deque([(0, 0)] * CANCEL_CYCLES, maxlen=CANCEL_CYCLES)
        self.atoms_held = collections.deque([False] * 3, maxlen=3)

    # -------------------------------------------------------------------------
    # Registers
    # -------------------------------------------------------------------------

    def empty(self, cycle):
        staged = any(self.pipe.get(cycle - k) for k in (1, 2, 3))
        return (not self.fifo and self.port is None and not staged
                and not self.atoms_held[-1] and self.end_pending is None)

    def read(self, cycle, addr):
        if addr == REG_CTRL:
            return self.en | self.su_en << 1 | self.k_en << 2 | self.ts_en << 3, 0
        if addr == REG_SYNC:
            return self.period, 0
        if addr == REG_ATID:
            return self.atid, 0
        if addr == REG_STATUS:
            return self.overflows | int(self.empty(cycle)) << 16 | int(self.overflow) << 17, 0
        return 0, 1

    def write(self, cycle, ev):
        mask = 0
        for b in range(4):
            if ev.strb >> b & 1:
                mask |= 0xFF << (8 * b)
        if ev.addr == REG_CTRL:
            old = self.en | self.su_en << 1 | self.k_en << 2 | self.ts_en << 3
            new = ((old & ~mask) | (ev.wdata & mask)) & 0xF
            en, su_en, k_en = new & 1, new >> 1 & 1, new >> 2 & 1
            if en and not self.en:
                self.start_trace()
            elif en and self.enable_change:
                self.request("enable change")
                self.enable_change = False
            if not (en and self.en):
                self.su_en, self.k_en = su_en, k_en
            self.en, self.ts_en = en, new >> 3 & 1
        elif ev.addr == REG_SYNC:
            self.period = ((self.period & ~mask) | (ev.wdata & mask)) & 0xFFFF
        elif ev.addr == REG_ATID:
            if not self.en and self.empty(cycle):
                self.atid = ((self.atid & ~mask) | (ev.wdata & mask)) & 0x7F

    def stream_enables(self, ev):
        """SU_EN, K_EN and TS_EN written while tracing take effect with the
        events of the cycle of the write, as clearing EN does."""
        mask = 0xFF if ev.strb & 1 else 0
        old = self.su_en << 1 | self.k_en << 2 | self.ts_en << 3
        new = ((old & ~mask) | (ev.wdata & mask))
        su_en, k_en = new >> 1 & 1, new >> 2 & 1

        # The END and FLUSH of a disable count under the enables before it
        if not (self.en and new & 1):
            return
        if su_en != self.su_en or k_en != self.k_en:
            self.enable_change = True
            self.counts["stream enable changes"] += 1
        self.su_wait |= bool(su_en and not self.su_en)
        self.k_wait |= bool(k_en and not self.k_en)
        self.su_en, self.k_en = su_en, k_en
        if self.ts_en != new >> 3 & 1:
            self.counts["TS enable changes"] += 1
        self.ts_en = new >> 3 & 1

    def start_trace(self):
        self.overflows = 0
        self.overflow = False
        self.started = False
        self.sync_req = True
        self.su_wait = self.k_wait = False
        self.form = Form()
        self.sync_bytes = 0
        self.period_due = False

    # -------------------------------------------------------------------------
    # Packets of one traced cycle
    # -------------------------------------------------------------------------

    def positions(self, form):
        su_wait = self.su_wait and not self.synced
        k_wait = self.k_wait and not self.synced
        su = min(form.su_pos, SU_POS_MAX) if self.su_en and not su_wait else 0
        k = min(form.k_pos, K_POS_MAX) if self.k_en and not k_wait else 0
        return [(su, 12), (k, 8)]

    def sync_packet(self, ev, form):
        return packet(SYNC, [
            (self.su_next(ev), 11), (ev.mode, 1), (ev.handler, 1),
            (ev.lp0_active, 1), (ev.lp0_start, 11), (ev.lp0_end, 11),
            (ev.lp1_active, 1), (ev.lp1_start, 11), (ev.lp1_end, 11),
            (ev.k_running | ev.k_suspended, 1), (ev.k_suspended, 1), (ev.k_next, 11),
            (ev.k_count, 7), (ev.k_start, 11),
            (ev.slp0_active, 1), (ev.slp0_start, 11), (ev.slp0_end, 11),
            (ev.slp1_active, 1), (ev.slp1_start, 11), (ev.slp1_end, 11),
            (ev.time, 64)] + self.positions(form) + [(self.su_en, 1), (self.k_en, 1)])

    def su_next(self, ev):
        """SU next packet of a SYNC, the resume point of an entry until the SU issues."""
        if self.resume_point is not None:
            self.counts["SYNC with an entry's resume point"] += 1
            return self.resume_point
        return ev.next_pc

    @staticmethod
    def su_atoms(ev):
        atoms = []
        if not ev.su_issue:
            return atoms
        if ev.atom_valid:
            atoms.append(ev.atom)
        if ev.ih:
            atoms.append(ev.ib)
        if ev.oh and not (ev.ih and ev.ib):
            atoms.append(ev.ob)
        return atoms

    @staticmethod
    def k_atoms(ev):
        atoms = []
        if not ev.k_issue:
            return atoms
        if ev.sih:
            atoms.append(ev.sib)
        if ev.soh and not (ev.sih and ev.sib):
            atoms.append(ev.sob)
        return atoms

    def traced_cycle(self, ev, free, flush_new):
        """Packets of a cycle while tracing, as (bytes, form, sync, precise, resume)."""
        prev = self.prev
        self.synced = False
        su_on = self.su_en and not self.su_wait
        k_on = self.k_en and not self.k_wait
        entry = prev is not None and prev.trap_valid
        value = (ev.csr_valid and CSR_LOOP_FIRST <= ev.csr_addr <= CSR_LOOP_LAST)
        irq_entry = entry and prev.trap_irq
        ts = self.ts_en and ((ev.claim and self.k_en) or irq_entry)
        blocked = ((value and self.su_en) or ((ev.claim or ev.drop) and self.k_en)
                   or (ev.rti_taken and (self.su_en or self.k_en)) or entry
                   or ev.halt_valid or ev.start or ts)
        recover = self.overflow and free >= RECOVER_FREE
        sync = self.sync_req and not blocked and (recover or not self.overflow)
        if self.overflow and not sync:
            recover = False
        if not self.started and not sync:
            return None

        form = copy.deepcopy(self.form)
        group2 = []
        if recover:
            group2 += packet(OVERFLOW)
        if sync:
            group2 += self.sync_packet(ev, form)
            self.synced = True
            self.counts["SYNC"] += 1
            form.su_pos = form.k_pos = 0
            form.addr_ref = 0
        if value and su_on:
            group2 += packet(VALUE, [(ev.csr_addr - CSR_LOOP_FIRST, 3),
                                     (min(form.su_pos, SU_POS_MAX), 12), (ev.csr_data, 17)])
        if ev.claim and k_on:
            group2 += packet(KSTART, [(ev.trigger, 1), (ev.claim_count, 7),
                                      (ev.claim_start, 11)])
            form.k_pos = 0
        closed = form.close_both() if group2 else []
        atom_bytes = len(closed)
        out = closed + group2

        su_atoms = self.su_atoms(ev) if su_on or (sync and self.su_en) else []
        k_atoms = self.k_atoms(ev) if k_on or (sync and self.k_en) else []
        own = form.add_atoms(0, su_atoms) + form.add_atoms(1, k_atoms)
        atom_bytes += len(own)
        out += own
        if ev.su_issue:
            form.su_pos = 0 if self.su_atoms(ev) else form.su_pos + 1
        if ev.k_issue:
            form.k_pos = 0 if self.k_atoms(ev) else form.k_pos + 1

        group5 = []
        su_stream = su_on or (sync and self.su_en)
        k_stream = k_on or (sync and self.k_en)
        if ev.jr_taken and su_stream:
            if ev.target >> 5 == form.addr_ref >> 5:
                group5 += [0x40 | (ev.target & 0x1F)]
            else:
                group5 += [0x60 | (ev.target & 0x1F), ev.target >> 5]
            form.addr_ref = ev.target
        elif ev.rti_taken and (su_stream or k_stream):
            group5 += packet(RETURN, [(ev.target, 11), (ev.estatus_mode, 1), (ev.eseq, 30),
                                      self.positions(form)[1]])
            form.k_pos = 0
        if ev.drop and k_stream:
            group5 += packet(KDROP)
        if entry:
            window = list(self.issues)[1:] + [(ev.su_issue and su_on, ev.k_issue and k_on)]
            su_drop = sum(s for s, _ in window) if ev.kill and su_on else 0
            k_drop = sum(k for _, k in window) if ev.kill and k_on else 0
            code = prev.trap_line if prev.trap_irq else prev.trap_cause
            group5 += packet(ENTRY, [(prev.trap_irq, 1), (code, 5), (ev.kill, 1),
                                     (prev.entry_valid, 1)] + self.positions(form)[:1]
                             + [(su_drop, 3)] + self.positions(form)[1:] + [
                                 (k_drop, 3), (prev.trap_pc, 11),
                                 (prev.trap_tval if prev.trap_irq else 0, 30),
                                 (prev.entry_pc, 11)])
            form.su_pos = form.k_pos = 0
        if ev.halt_valid:
            group5 += packet(HALT, self.positions(form) + [(ev.halt_pc, 11), (ev.k_running, 1),
                                                           (ev.k_next if ev.k_running else 0, 11)])
        if ev.start:
            group5 += packet(RESUME, [(ev.start_pc, 11), (ev.k_running, 1),
                                      (ev.k_next if ev.k_running else 0, 11)])
            form.su_pos = form.k_pos = 0
        if ts:
            group5 += packet(TS, [(ev.time, 32)])
        if flush_new:
            group5 += packet(FLUSH, self.positions(form))
        if group5:
            closed = form.close_both()
            atom_bytes += len(closed)
            out += closed
        out += group5
        self.fit_length = len(out) - atom_bytes + ATOM_BYTES_MAX
        form.su_pos = min(form.su_pos, SU_POS_MAX)
        form.k_pos = min(form.k_pos, K_POS_MAX)
        return out, form, sync, entry and ev.kill, bool(ev.start)

    # -------------------------------------------------------------------------
    # One cycle of the log
    # -------------------------------------------------------------------------

    def commit(self, cycle, data):
        self.pipe[cycle] = data
        self.formed += len(data)
        self.count_packets(data)

    def count_packets(self, data):
        k = 0
        while k < len(data):
            header = data[k]
            if header & 0x80:
                self.counts["ATOM"] += 1
                k += 1
            elif header >> 5 == 2:
                self.counts["ADDR_SHORT"] += 1
                k += 1
            elif header in (RUN_SU, RUN_K) and k + 1 < len(data) and data[k + 1] == RUN_MAX:
                self.counts["RUN of 255"] += 1
                k += 2
            elif header >> 5 == 3:
                self.counts["ADDR_LONG"] += 1
                k += 2
            else:
                self.counts[NAMES.get(header, "BAD")] += 1
                k += LENGTHS.get(header, 1)

    def set_mark(self, cycle, mark):
        self.flush = "mark"
        self.flush_mark = mark
        self.flush_cycle = cycle

    def form_cycle(self, cycle, ev, free, done_now):
        # Packets that the drop counts of a later ENTRY may hold
        self.traced_issues = (0, 0)
        flush_new = bool(ev.afvalid and self.flush is None and not done_now)
        if flush_new:
            self.counts["flush requests"] += 1
        disable = self.en and ev.sel and ev.write and ev.addr == REG_CTRL and ev.strb & 1 \
            and not ev.wdata & 1

        if flush_new and self.overflow:
            self.counts["flush in the overflow state"] += 1
        if self.en and disable:
            self.counts["disable"] += 1
            if flush_new:
                self.counts["flush in the disable cycle"] += 1
            form = self.form
            out = form.close_both()
            atom_bytes = len(out)
            if flush_new:
                out += packet(FLUSH, self.positions(form))
            end = packet(END, self.positions(form))
            if any(end[1:]):
                self.counts["END with a position"] += 1
            out += end
            if self.overflow or len(out) - atom_bytes + ATOM_BYTES_MAX > free:
                self.drop(cycle)
                self.end_pending = end
                if flush_new:
                    self.flush = "overflow"
                self.commit(cycle, [])
            else:
                self.commit(cycle, out)
                if flush_new:
                    self.set_mark(cycle, self.formed)
            self.form = Form()
            return

        if not self.en:
            out = []
            if self.end_pending is not None and free >= END_FREE:
                out = packet(OVERFLOW) + self.end_pending
                self.end_pending = None
                self.overflow = False
                self.counts["OVERFLOW with END"] += 1
            self.commit(cycle, out)
            if self.flush == "overflow" and out:
                self.set_mark(cycle, self.formed)
            if flush_new:
                if self.end_pending is not None:
                    self.flush = "overflow"
                else:
                    self.set_mark(cycle, self.formed)
            return

        su_on = self.su_en and not self.su_wait
        k_on = self.k_en and not self.k_wait
        self.traced_issues = (ev.su_issue and su_on, ev.k_issue and k_on)
        result = self.traced_cycle(ev, free, flush_new and not self.overflow)
        if result is None:
            self.commit(cycle, [])
            if flush_new:
                self.set_mark(cycle, self.formed)
            return
        out, form, sync, precise, resume = result
        if self.overflow and not sync:
            # Dropped, or OVERFLOW alone for a flush that waits for it
            waiting = flush_new or self.flush == "overflow"
            lone = waiting and free >= 1
            self.commit(cycle, packet(OVERFLOW) if lone else [])
            if lone:
                self.counts["OVERFLOW alone"] += 1
                self.set_mark(cycle, self.formed)
            elif flush_new:
                self.flush = "overflow"
            self.keep_positions(form)
            return
        if not self.overflow and self.fit_length > free:
            self.drop(cycle)
            self.commit(cycle, [])
            if flush_new:
                self.flush = "overflow"
            self.keep_positions(form)
            return

        recovered = self.overflow
        self.form = form
        self.overflow = False
        self.started = True
        self.commit(cycle, out)
        if recovered:
            self.counts["recoveries"] += 1
            if self.flush == "overflow" or flush_new:
                self.set_mark(cycle, self.formed)
        elif flush_new:
            self.set_mark(cycle, self.formed)
        if sync:
            for reason in self.sync_reasons:
                if not reason.startswith("period") or reason in ("period 1", "period 65535"):
                    self.counts[f"SYNC after {reason}"] += 1
            self.sync_reasons = set()
            self.sync_req = False
            self.su_wait = self.k_wait = False
            self.sync_bytes = 0
            self.period_due = False
        else:
            self.sync_bytes += len(out)
            self.longest[self.period] = max(self.longest[self.period], self.sync_bytes)
        if self.period_due:
            self.request(f"period {self.period}")
        self.period_due = bool(self.period and self.sync_bytes >= self.period)
        if form.su_pos >= SU_POS_SYNC:
            self.request("SU position")
        if precise:
            self.request("precise trap")
        if resume:
            self.request("RESUME")

    def request(self, reason):
        self.sync_req = True
        self.sync_reasons.add(reason)

    def keep_positions(self, form):
        self.form.su_pos = self.form.k_pos = 0
        self.form.open = [[], []]
        self.form.run = [0, 0]

    def drop(self, cycle):
        if not self.overflow:
            self.overflows = min(self.overflows + 1, 0xFFFF)
            self.counts["drops"] += 1
        self.overflow = True
        self.sync_req = True
        self.form.su_pos = self.form.k_pos = 0
        self.form.open = [[], []]
        self.form.run = [0, 0]

    def step(self, ev, out):
        cycle = ev.cycle

        # Outputs of this cycle
        port = self.port
        self.expect(cycle, "o_atvalid", out["atvalid"], int(port is not None))
        if port is not None:
            data, atid = port
            word = sum(b << (8 * k) for k, b in enumerate(data))
            ok = self.expect(cycle, "o_atbytes", out["atbytes"], len(data) - 1)
            ok &= self.expect(cycle, "o_atdata", out["atdata"], word)
            self.expect(cycle, "o_atid", out["atid"], atid)
            if not ok:
                self.show_context(cycle)
        self.expect(cycle, "o_afready", out["afready"], int(self.flush_done_at == cycle))
        if ev.sel and not ev.write:
            rdata, slverr = self.read(cycle, ev.addr)
            self.expect(cycle, f"read data of {ev.addr:#x}", out["rdata"], rdata)
            self.expect(cycle, f"read error of {ev.addr:#x}", out["slverr"], slverr)
            if ev.addr == REG_STATUS:
                self.counts["status reads"] += 1
                if rdata & 0xFFFF:
                    self.counts["status reads with overflows"] += 1
                if rdata >> 17 & 1:
                    self.counts["status reads in the overflow state"] += 1
        elif ev.sel:
            self.expect(cycle, f"write error of {ev.addr:#x}", out["slverr"], int(ev.addr >= 0x10))

        # Port and FIFO
        if port is not None and ev.atready:
            self.accepted += len(port[0])
            self.counts["transfers"] += 1
            port = None
        if port is None and self.fifo:
            count = min(PORT_BYTES, len(self.fifo))
            data = [self.fifo.popleft() for _ in range(count)]
            self.port_origin = [self.origin.popleft() for _ in range(count)]
            port = (data, self.atid)
        self.port = port
        self.fifo.extend(self.pipe.pop(cycle - 3, []))
        self.origin.extend([cycle - 3] * (len(self.fifo) - len(self.origin)))
        free = FIFO_BYTES - len(self.fifo) - len(self.pipe.get(cycle - 1, [])) \
            - len(self.pipe.get(cycle - 2, []))

        # Flush completion
        done_now = self.flush_done_at == cycle
        if done_now:
            self.flush_done_at = None
            self.flush = None
        if self.flush == "mark" and self.accepted >= self.flush_mark:
            self.flush = "done"
            self.flush_done_at = max(cycle + FLUSH_LATENCY, self.flush_cycle + FLUSH_PASS)
            self.counts["flushes"] += 1

        # Events of this cycle
        if self.worst_next == cycle:
            self.edge_free[free] += 1
            self.log(f"worst cycle {cycle}: {free} bytes free")
        if ev.sel and ev.write and ev.addr == REG_CTRL:
            self.stream_enables(ev)
        self.form_cycle(cycle, ev, free, done_now)
        if ev.sel and ev.write:
            self.write(cycle, ev)
        self.atoms_held.append(self.form.holds_atoms())
        self.issues.append(self.traced_issues)
        if ev.su_issue:
            self.resume_point = None
        if self.prev is not None and self.prev.trap_valid:
            self.resume_point = self.prev.entry_pc if self.prev.entry_valid else self.prev.trap_pc
        self.prev = ev

    def show_context(self, cycle):
        if self.show:
            self.log(f"    the expected bytes were formed from the events of cycles "
                     f"{sorted(set(self.port_origin))}")


# =============================================================================
# Handshake rules, independent of the reference
# =============================================================================

def check_handshake(lines, log):
    errors = 0
    last = None
    for kind, ev, out in lines:
        if kind == "R":
            last = None
            continue
        if out["atvalid"] and out["atdata"] >> (8 * (out["atbytes"] + 1)) != 0:
            errors += 1
            log(f"ERROR cycle {ev.cycle}: o_atdata holds bits above its {out['atbytes'] + 1} bytes")
        if last is not None:
            prev_ev, prev_out = last
            if prev_out["atvalid"] and not prev_ev.atready:
                for name in ("atvalid", "atdata", "atbytes", "atid"):
                    if out[name] != prev_out[name]:
                        errors += 1
                        log(f"ERROR cycle {ev.cycle}: o_{name} changed while the transfer waited")
            if prev_out["afready"] and out["afready"]:
                errors += 1
                log(f"ERROR cycle {ev.cycle}: o_afready high for two cycles")
        last = (ev, out)
    return errors


# =============================================================================
# Main
# =============================================================================

def to_int(word):
    """A value with unknown bits reads -1, which no expected value matches."""
    try:
        return int(word)
    except ValueError:
        return -1


def main():
    parser = argparse.ArgumentParser(description="Check a trace bench log against the reference")
    parser.add_argument("log")
    args = parser.parse_args()

    lines = []
    pending = None
    worst = set()
    finished = False
    stuck = []
    with open(args.log) as handle:
        for text in handle:
            words = text.split()
            if not words:
                continue
            if words[0] == "C":
                pending = Event([to_int(w) for w in words[1:]])
            elif words[0] == "O":
                values = dict(zip(OUT_FIELDS, (to_int(w) for w in words[1:])))
                lines.append(("C", pending, values))
            elif words[0] == "R":
                values = dict(zip(["cycle", "atdata", "atbytes", "atid", "atvalid", "afready"],
                                  (to_int(w) for w in words[1:])))
                lines.append(("R", None, values))
            elif words[0] == "W":
                worst.add(int(words[1]))
            elif words[0] == "E":
                finished = True
            elif words[0] == "F":
                stuck.append(int(words[1]))

    ref = Reference(print)
    reset_run = 0
    for kind, ev, out in lines:
        if kind == "R":
            reset_run += 1
            if reset_run == 1:
                ref.counts["resets"] += 1
            ref.reset()
            if reset_run > 1:
                for name in ("atdata", "atbytes", "atid", "atvalid", "afready"):
                    ref.expect(out["cycle"], f"o_{name} in reset", out[name], 0)
            continue
        reset_run = 0
        ref.worst_next = ev.cycle if ev.cycle in worst else None
        ref.step(ev, out)

    errors = ref.errors + check_handshake(lines, print)
    print("packets and events:", ", ".join(f"{k} {v}" for k, v in sorted(ref.counts.items())))
    print("free bytes at the worst cycles:", dict(sorted(ref.edge_free.items())))
    print("most bytes between two SYNC packets, by period:", dict(sorted(ref.longest.items())))

    # Every packet and case must have been reached
    required = ["ATOM", "ADDR_SHORT", "ADDR_LONG", "RUN of 255", "drops", "recoveries",
                "OVERFLOW alone", "OVERFLOW with END", "flushes", "flush in the overflow state",
                "flush in the disable cycle", "SYNC after period 1", "SYNC after period 65535",
                "SYNC after SU position", "SYNC after precise trap", "SYNC after RESUME",
                "status reads with overflows", "status reads in the overflow state", "resets",
                "END with a position"]
    for name in list(NAMES.values()) + required:
        if ref.counts[name] == 0:
            errors += 1
            print(f"ERROR: {name} never reached")
    for free in (58, 57):
        if ref.edge_free[free] == 0:
            errors += 1
            print(f"ERROR: the worst cycle never met {free} free bytes")
    for cycle in stuck:
        errors += 1
        print(f"ERROR cycle {cycle}: the bench waited 3,000 cycles for o_afready in vain")
    if not finished:
        errors += 1
        print("ERROR: the bench log has no end line")
    if not lines:
        errors += 1
        print("ERROR: the bench log is empty")

    if errors == 0:
        print(f"TEST PASSED: trace reference, {ref.checks} checks over {len(lines)} cycles")
    else:
        print(f"TEST FAILED: trace reference, {errors} errors in {ref.checks} checks")
    return 0 if errors == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
