#!/usr/bin/env python3
# =============================================================================
# rand_rti.py : random trials of an rti around a kernel's due packet
# =============================================================================

import argparse
import os
import random
import re
import subprocess
import sys
import tempfile

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import vmem_map  # noqa: E402

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
ASSEMBLER = os.path.join(ROOT, "dv", "asm", "mvdasm.py")

# -----------------------------------------------------------------------------
# Draws
# -----------------------------------------------------------------------------

CLAIMS = ["handler", "startl", "trigger", "resume"]
MODES = ["tight", "loose"]
KINDS = ["issue", "pop", "decode", "loop"]
LENGTHS = ["1", "2", "several"]
EXTRAS = ["none", "irq", "trap"]
# Offset of the rti from the due cycle of the first or resumed packet. A
# start_l and its rti share the CTL slot, so the handler and top-level start_l
# claims begin at -1.
OFFSETS = {"handler": (-1, 4), "startl": (-1, 4), "trigger": (-2, 4), "resume": (-2, 4)}
TRIALS = 40

# -----------------------------------------------------------------------------
# Program layout
# -----------------------------------------------------------------------------

CODE_END = 0x480
IVEC = 0x480
SHARED = 0x500
KERNELS = 0x540
IMEM_END = 0x800
LINES = 32
CLAIM_LINES = range(8, 16)
EXTRA_LINES = [line for line in range(29) if line not in CLAIM_LINES]
LATE_LINE = 31
IRQ_ENABLE = 0x9FFFFFFF

LOG = 0x2000
LOG_BYTES = 0x1000
VMEM_BASE = 0x1000
SLOT_BYTES = 64
ESEQ_STORES = 32

# Reserved V0 opcode 0x25, a decode cause of the kernel packet
RESERVED_V0 = 0x25 << 26
# Every trigger entry is armed over the APB ahead of RUN, so a program holds
# at most one trigger trial per entry. An entry waits at a far time until its
# trial is placed, because its descriptor already decides the prefetch at RUN.
TRIGGER_ENTRIES = 8
FAR_TIME = 0x7FFFFFFF
HEAD_WAIT = 48
ESTATUS_LOOSE = 0x2


class Trial:
    def __init__(self, index):
        self.index = index
        self.claim = "startl"
        self.mode = "tight"
        self.valid = False
        self.stale = False
        self.kind = "issue"
        self.length = 1
        self.position = 0
        self.offset = 0
        self.extra = "none"
        self.extra_at = 0
        self.extra_line = 0
        self.reach = FAR_TIME
        self.line = 8
        self.ie = 0
        self.resident = True
        self.eseq_length = 0
        self.eseq_position = 0
        self.eseq_write = False
        self.value = 0
        self.entry = 0
        self.spin_delay = 0
        self.pads = 0
        self.kernel_at = 0

    def name(self, suffix=""):
        return "t%d%s" % (self.index, suffix)

    def length_class(self):
        return {1: "1", 2: "2"}.get(self.length, "several")

    # Writes that the resume trial's landing issues ahead of its second rti
    def landing_writes(self):
        writes = []
        if self.claim != "resume":
            return writes
        if self.estatus() != ESTATUS_LOOSE:
            writes.append(("ESTATUS", "r53"))
        if not self.valid or self.eseq_write:
            writes.append(("ESEQ", "r54"))
        return writes

    def eseq_state(self):
        if self.valid:
            return "valid"
        return "clear, stale kernel" if self.stale and self.eseq_length else "clear"

    def estatus(self):
        return (ESTATUS_LOOSE if self.mode == "loose" else 0) | self.ie

    def describe(self):
        text = "%s %s eseq %s, %s packet %d of %d, offset %+d" % (
            self.claim, self.mode, self.eseq_state(), self.kind,
            self.position, self.length, self.offset)
        if self.claim == "resume":
            text += ", %s" % ("resident" if self.resident else "copied again")
        if self.extra == "irq":
            text += ", line %d at rti %+d" % (self.extra_line, self.extra_at)
        elif self.extra == "trap":
            text += ", DMEM_ALIGN at packet %+d" % self.extra_at
        return text

    def draws(self):
        return {"claim": self.claim, "mode": self.mode,
                "eseq": "valid" if self.valid else "clear", "packet": self.kind,
                "length": self.length_class(), "offset": str(self.offset), "extra": self.extra}


# =============================================================================
# Trial draws
# =============================================================================

def draw_trial(rng, index, triggers):
    trial = Trial(index)
    trial.claim = rng.choice(CLAIMS if triggers < TRIGGER_ENTRIES else
                             [claim for claim in CLAIMS if claim != "trigger"])
    trial.mode = rng.choice(MODES)
    trial.valid = rng.random() < 0.5
    trial.stale = not trial.valid and rng.random() < 0.5
    trial.kind = rng.choice(KINDS)
    trial.value = rng.randrange(1, 0x7FFF)

    if trial.kind == "loop":
        trial.length = rng.randint(4, 6)
    else:
        trial.length = rng.choice([1, 2, rng.randint(3, 6)])
    if trial.claim == "resume":
        last = trial.length - (4 if trial.kind == "loop" else 1)
        trial.position = rng.randint(0, last)
        trial.resident = rng.random() < 0.5

    # A decode cause that no rti discards traps in its due cycle and blocks
    # the next three, so a later rti never issues
    low, high = OFFSETS[trial.claim]
    if trial.claim == "resume" and trial.resident:
        low = 0
    if trial.kind == "decode":
        high = 0
    trial.offset = rng.randint(low, high)

    if trial.claim in ("startl", "trigger"):
        trial.ie = rng.randrange(2)
    elif trial.claim == "resume" and trial.mode == "tight":
        trial.ie = rng.randrange(2)
    # The second rti of a resume trial returns to the first one's kernel
    # unless the landing rewrites ESEQ, and a resident resume leaves time for
    # one landing write only, at offset 4
    if trial.claim == "resume":
        trial.eseq_write = trial.valid and rng.random() < 0.5
        if trial.resident:
            if len(trial.landing_writes()) > 1:
                trial.valid = True
                trial.eseq_write = False
            if trial.landing_writes() and trial.kind == "decode":
                trial.mode = "loose"
                trial.valid = True
                trial.eseq_write = False
                trial.ie = 0
            if trial.landing_writes():
                trial.offset = 4
    # A clear ESEQ names a kernel now and then, which must not resume
    named = trial.valid or trial.stale
    if named and (trial.claim != "resume" or trial.eseq_write or not trial.valid):
        trial.eseq_length = rng.randint(2, 3)
        trial.eseq_position = rng.randrange(trial.eseq_length)

    choice = rng.random()
    if choice < 0.2:
        trial.extra = "irq"
        trial.extra_line = rng.choice(EXTRA_LINES)
        trial.extra_at = rng.randint(-4, 6)
        # The line is taken as the rti restores IE, unless a top-level rti
        # restores it clear
        if trial.claim in ("startl", "trigger"):
            trial.ie = 1
    elif choice < 0.35:
        trial.extra = "trap"
        trial.extra_at = rng.randint(-3, 0 if trial.claim == "handler" else 3)

    if trial.claim == "handler":
        trial.line = rng.choice(CLAIM_LINES)
        trial.spin_delay = rng.randint(0, 8)
    if trial.claim == "trigger":
        trial.entry = triggers
    return trial


# =============================================================================
# Program text
# =============================================================================

class Builder:
    def __init__(self, trials, lanes, probe=None):
        self.trials = trials
        self.lanes = lanes
        # The probe trial runs with its second rti off and a plain resume packet
        self.probe = probe
        self.main = []

    def emit(self, *ops):
        self.main.append("    " + (" || ".join(op for op in ops if op) or "nop"))

    def label(self, name):
        self.main.append(name + ":")

    # -------------------------------------------------------------------------
    # Kernels
    # -------------------------------------------------------------------------

    def kernel_packet(self, trial, offset, kind):
        store = "vst.4.w [va1+%d], v2" % offset
        if kind == "pop":
            return "valu.add.w v3, v2, bcq || " + store
        if kind == "decode":
            return "raw.v0 0x%08x || %s" % (RESERVED_V0, store)
        if kind == "loop":
            return "loop lp0, 2, %s, %s || %s" % (trial.name("_kb"), trial.name("_ke"), store)
        return store

    def kernel_text(self, trial):
        lines = [".org 0x%03x" % trial.kernel_at, ".kernel " + trial.name("_k")]
        for position in range(trial.length):
            label = ""
            if trial.kind == "loop" and position == trial.position + 1:
                label = trial.name("_kb") + ":\n"
            if trial.kind == "loop" and position == trial.position + 3:
                label += trial.name("_ke") + ":\n"
            kind = "issue"
            if position == trial.position and self.probe is not trial:
                kind = trial.kind
            lines.append(label + "    " + self.kernel_packet(trial, 4 * position, kind))
        lines.append(".endkernel")
        if trial.eseq_length:
            lines.append(".kernel " + trial.name("_e"))
            for position in range(trial.eseq_length):
                lines.append("    vst.4.w [va1+%d], v2" % (ESEQ_STORES + 4 * position))
            lines.append(".endkernel")
        return lines

    def eseq_value(self, trial, resumed=False):
        if resumed:
            start, count, position = trial.kernel_at, trial.length, trial.position
        elif trial.eseq_length:
            start = trial.kernel_at + trial.length
            count, position = trial.eseq_length, trial.eseq_position
        else:
            return 0
        valid = resumed or trial.valid
        return (start + position) | (valid << 11) | (((start << 7) | count) << 12)

    # -------------------------------------------------------------------------
    # Top-level claims
    # -------------------------------------------------------------------------

    def trap_op(self, trial, position):
        if trial.extra == "trap" and trial.extra_at == position and self.probe is not trial:
            return "ldw r45, [r0+2]"
        return ""

    def setup(self, trial, following, estatus, eseq):
        slot = VMEM_BASE + SLOT_BYTES * trial.index
        self.label(trial.name())
        self.emit("movi r2, 0x%04x" % slot, "movi r3, %d" % trial.value)
        self.emit("csrw VA_ADDR1, r2", "movi r62, " + following)
        self.emit("vmov.w v2, r3", "movi r50, %d" % estatus)
        landing = "" if trial.claim == "handler" else "movi r52, " + trial.name("_land")
        self.emit("movi r51, 0x%04x" % (eseq & 0xFFFF), landing)
        self.emit("movhi r51, 0x%04x" % (eseq >> 16))
        if trial.claim != "resume" or trial.resident:
            self.emit("ibpf " + trial.name("_k"))
        if trial.eseq_length and trial.valid:
            self.emit("ibpf " + trial.name("_e"))

    def top_level(self, trial, following):
        if trial.claim == "resume":
            # The first rti resumes the kernel loose with IE clear, and the
            # landing sets up the second
            self.setup(trial, following, ESTATUS_LOOSE, self.eseq_value(trial, resumed=True))
            second = self.eseq_value(trial) if trial.eseq_write or not trial.valid else 0
            self.emit("movi r53, %d" % trial.estatus(), "movi r54, 0x%04x" % (second & 0xFFFF))
            self.emit("movhi r54, 0x%04x" % (second >> 16))
        else:
            self.setup(trial, following, trial.estatus(), self.eseq_value(trial))
        self.emit("csrw ESTATUS, r50")
        self.emit("csrw EPC, r52")
        self.emit("csrw ESEQ, r51")
        armed = "cmpi.eq p1, r0, %d" % (1 if self.probe is trial else 0)
        self.emit("csrw STATUS, r0", armed if trial.claim == "resume" else "")
        settle = trial.length + trial.eseq_length + 10
        self.emit("loop lp0, %d, %s, %s" % (settle, trial.name("_w"), trial.name("_w")))
        self.emit()
        self.emit()
        self.label(trial.name("_w"))
        self.emit()

        if trial.claim == "startl":
            ops = ["start_l " + trial.name("_k")] + [""] * (trial.offset + 1)
        elif trial.claim == "trigger":
            ops = ["vrel"] + [""] * 9
        else:
            ops = []
        for position, op in enumerate(ops):
            self.emit(op, self.trap_op(trial, position - len(ops)))
        self.label(trial.name("_rti"))
        self.emit("rti", self.trap_op(trial, 0) if trial.claim != "resume" else "")
        self.label(trial.name("_land"))

        if trial.claim == "resume":
            landing = [("csrw %s, %s" % write) for write in trial.landing_writes()]
            landing += [""] * trial.pads
            for position, op in enumerate(landing):
                self.emit(op, self.trap_op(trial, position - len(landing)))
            self.label(trial.name("_r2"))
            self.emit("(p1) rti", "cmpi.eq p1, r0, 1", self.trap_op(trial, 0))
        self.landing(trial)

    def landing(self, trial):
        push = "bpush r5" if trial.kind == "pop" else ""
        self.emit("csrr r20, STATUS", push, self.trap_op(trial, 1))
        self.emit(self.trap_op(trial, 2))
        self.emit("br common_cont", self.trap_op(trial, 3))

    # -------------------------------------------------------------------------
    # Handler claim
    # -------------------------------------------------------------------------

    def handler_trial(self, trial, following):
        self.setup(trial, following, 0, self.eseq_value(trial))
        self.emit("movi r61, " + trial.name("_h"))
        if trial.mode == "loose":
            self.emit("vrel")
        spin = trial.length + trial.eseq_length + 40
        self.label(trial.name("_spin"))
        self.emit("loop lp0, %d, %s, %s" % (spin, trial.name("_s"), trial.name("_s")))
        self.emit()
        self.emit()
        self.label(trial.name("_s"))
        self.emit()
        self.emit("bpush r5" if trial.kind == "pop" else "")
        self.emit("br common_cont")

        # ESTATUS and ESEQ come from the entry unless ESEQ is written here
        self.label(trial.name("_h"))
        ops = ["", ""]
        if trial.eseq_length:
            ops += ["csrw ESEQ, r51", "", "", ""]
        ops += ["start_l " + trial.name("_k")] + [""] * (trial.offset + 1)
        for position, op in enumerate(ops):
            self.emit(op, self.trap_op(trial, position - len(ops)))
        self.label(trial.name("_hr"))
        self.emit("rti", self.trap_op(trial, 0))

    # -------------------------------------------------------------------------
    # Shared code
    # -------------------------------------------------------------------------

    def head(self):
        armed = [trial for trial in self.trials if trial.claim == "trigger"]
        apb = []
        for trial in armed:
            base = 0x840 + 0x10 * trial.entry
            apb += [".apb 0x%03x 0x%x" % (base, trial.reach), ".apb 0x%03x 0" % (base + 4),
                    ".apb 0x%03x 0x%x" % (base + 8, (trial.kernel_at << 7) | trial.length)]
        if armed:
            apb.append(".apb 0x824 0x%x" % sum(1 << trial.entry for trial in armed))
        return [
            "; generated by dv/gen/rand_rti.py",
            ".apb 0x004 0"] + apb + [
            "    movi r1, 0x%04x || movi r2, -1" % IVEC,
            "    csrw IVEC, r1 || movhi r2, 0x%04x" % (IRQ_ENABLE >> 16),
            "    csrw IRQ_ENABLE, r2 || movi r4, trap_handler",
            "    csrw TVEC, r4 || movi r56, 0x%04x" % LOG,
            "    movi r3, 1 || movi r5, 0x55",
            "    csrw STATUS, r3 || movi r40, 0",
            "    movi r60, common_cont || movi r20, 0",
            # The prefetches of the armed entries drain before the first ibpf
            "    loop lp0, %d, head_wait, head_wait" % (HEAD_WAIT if armed else 1),
            "    nop",
            "    nop",
            "head_wait:",
            "    nop",
        ]

    def tail(self):
        return [
            "finish:",
            "    csrw IRQ_ENABLE, r0",
            "    stw.pm r40, [r56], 4",
            "    halt",
        ]

    def shared(self):
        lines = []
        for line in range(LINES):
            lines.append(".org 0x%03x" % (IVEC + 4 * line))
            if line in CLAIM_LINES:
                lines.append("    jr r61")
            elif line == LATE_LINE:
                lines.append("    br late_handler")
            else:
                lines.append("    br extra_handler")
        lines += [
            ".org 0x%03x" % SHARED,
            # Every trial ends here, also through the trap handler
            "common_cont:",
            "    wait",
            "    csrr r21, BCQ_COUNT",
            "    cmpi.ne p2, r21, 0 || csrr r23, STATUS",
            "    (p2) csrr r22, BCQ_DATA || cmpi.geu p3, r21, 2",
            "    (p3) csrr r22, BCQ_DATA",
            "    csrr r24, TRIG_LATE || stw.pm r21, [r56], 4",
            "    csrr r25, ESTATUS || stw.pm r23, [r56], 4",
            "    csrr r26, ESEQ || stw.pm r24, [r56], 4",
            "    csrw TRIG_LATE, r24 || stw.pm r25, [r56], 4",
            "    movi r3, 1 || stw.pm r26, [r56], 4",
            "    csrw STATUS, r3 || stw.pm r20, [r56], 4",
            "    nop",
            "    nop",
            "    nop",
            "    nop",
            "    jr r62",
            "",
            "extra_handler:",
            "    csrr r30, ESEQ || addi r40, r40, 1",
            "    csrr r31, ESTATUS || stw.pm r30, [r56], 4",
            "    csrr r32, CAUSE || stw.pm r31, [r56], 4",
            "    csrr r33, STATUS || stw.pm r32, [r56], 4",
            "    stw.pm r33, [r56], 4",
            "    rti",
            "",
            "late_handler:",
            "    csrr r34, TRIG_LATE || addi r40, r40, 1",
            "    csrw TRIG_LATE, r34 || stw.pm r34, [r56], 4",
            "    rti",
            "",
            # A trap returns loose with the ESEQ valid bit clear, which drops a
            # suspended kernel, so that the next trial starts from an idle
            # sequencer
            "trap_handler:",
            "    csrr r35, ESTATUS",
            "    csrr r36, STATUS || stw.pm r35, [r56], 4",
            "    csrr r37, CAUSE || stw.pm r36, [r56], 4",
            "    csrr r38, TRIG_LATE || stw.pm r37, [r56], 4",
            "    csrr r39, EPC || stw.pm r38, [r56], 4",
            "    movi r35, %d || stw.pm r39, [r56], 4" % ESTATUS_LOOSE,
            "    csrw EPC, r60",
            "    csrw ESTATUS, r35",
            "    csrw ESEQ, r0",
            "    nop",
            "    nop",
            "    nop",
            "    nop",
            "    rti",
        ]
        return lines

    def text(self):
        self.main = []
        for position, trial in enumerate(self.trials):
            following = (self.trials[position + 1].name() if position + 1 < len(self.trials)
                         else "finish")
            if trial.claim == "handler":
                self.handler_trial(trial, following)
            else:
                self.top_level(trial, following)
        lines = self.head() + self.main + self.tail() + self.shared()
        for trial in self.trials:
            lines += self.kernel_text(trial)
        lines.append(".check 0x%05x %d" % (0x10000 + LOG, LOG_BYTES))
        lines.append(vmem_map.check_line(VMEM_BASE, SLOT_BYTES * len(self.trials), self.lanes))
        return "\n".join(lines) + "\n"


# =============================================================================
# Model runs
# =============================================================================

class Run:
    def __init__(self, log, stores, trace, symbols, status, messages):
        self.log = log
        self.stores = stores
        self.trace = trace
        self.symbols = symbols
        self.status = status
        self.messages = messages

    def issues(self, stream, label):
        pc = self.symbols[label]
        return [cycle for cycle, kind, where in self.log if kind == stream and where == pc]

    def first(self, stream, label, after=0):
        cycles = [cycle for cycle in self.issues(stream, label) if cycle >= after]
        return cycles[0] if cycles else None


def symbols_of(text):
    """Packet address of every label, counted as the assembler counts."""
    symbols = {}
    pc = 0
    for raw in text.splitlines():
        line = raw.split(";")[0].strip()
        if not line:
            continue
        while True:
            match = re.match(r"([A-Za-z_][A-Za-z0-9_]*):\s*(.*)$", line)
            if not match:
                break
            symbols[match.group(1)] = pc
            line = match.group(2).strip()
        if not line:
            continue
        if line.startswith(".org"):
            pc = int(line.split()[1], 0)
        elif line.startswith(".kernel"):
            symbols[line.split()[1]] = pc
        elif not line.startswith("."):
            pc += 1
    return symbols


def run_model(model, text, stims, lanes):
    with tempfile.TemporaryDirectory() as work:
        source = os.path.join(work, "rti.s")
        prefix = os.path.join(work, "rti")
        with open(source, "w") as out:
            out.write(text)
        assembled = subprocess.run([sys.executable, ASSEMBLER, source, "-o", prefix],
                                   stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                   universal_newlines=True)
        if assembled.returncode != 0:
            raise RuntimeError("assembler failed:\n" + assembled.stdout)
        with open(prefix + ".stim", "w") as out:
            for cycle, event in sorted(stims):
                out.write("%d %s\n" % (cycle, event))
        result = subprocess.run([model, "--lanes", str(lanes), "--load", prefix + ".load",
                                 "--check", prefix + ".check", "--apb", prefix + ".apb",
                                 "--stim", prefix + ".stim", "--log", prefix + ".log",
                                 "--image", prefix + ".img", "--trace-log", prefix + ".trace",
                                 "--max-cycles", "100000"],
                                stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                universal_newlines=True)
        log = []
        stores = []
        with open(prefix + ".log") as source:
            for line in source:
                fields = line.split()
                if len(fields) == 4 and fields[1] == "I":
                    log.append((int(fields[0]), int(fields[2]), int(fields[3], 16)))
                elif len(fields) == 5 and fields[1] == "D":
                    stores.append(int(fields[2], 16))
        trace = []
        if os.path.exists(prefix + ".trace"):
            with open(prefix + ".trace") as source:
                trace = [line.split() for line in source if line.strip()]
    log.sort()
    return Run(log, stores, trace, symbols_of(text), result.returncode, result.stdout)


# =============================================================================
# Placement
# =============================================================================

class Placer:
    def __init__(self, trials, lanes, model):
        self.trials = trials
        self.lanes = lanes
        self.model = model
        self.stims = []

    def run(self, probe=None):
        return run_model(self.model, Builder(self.trials, self.lanes, probe).text(),
                         self.stims, self.lanes)

    def need(self, cycle, what, trial):
        if cycle is None:
            raise RuntimeError("trial %d: %s not found in the model's log" % (trial.index, what))
        return cycle

    def irq(self, cycle, line):
        self.stims.append((cycle, "irq %d 1" % line))
        self.stims.append((cycle + 1, "irq %d 0" % line))

    def rti(self, run, trial, label="_rti"):
        start = self.need(run.first(0, trial.name()), "trial start", trial)
        return self.need(run.first(0, trial.name(label), start), label[1:], trial)

    def place(self):
        for trial in self.trials:
            if trial.claim == "handler":
                self.place_handler(trial)
            elif trial.claim == "trigger":
                self.place_trigger(trial)
            elif trial.claim == "resume":
                self.place_resume(trial)
            elif trial.extra == "irq":
                self.irq(self.rti(self.run(), trial) + trial.extra_at, trial.extra_line)

    def place_handler(self, trial):
        run = self.run()
        spin = self.need(run.first(0, trial.name("_spin")), "spin loop", trial)
        settle = trial.length + trial.eseq_length + 8
        self.irq(spin + settle + trial.spin_delay, trial.line)
        if trial.extra == "irq":
            rti = self.rti(self.run(), trial, "_hr")
            self.irq(rti + trial.extra_at, trial.extra_line)

    # The first packet is due 4 cycles after the port time reaches the armed
    # value, and the testbench's time counts cycles from 0 in steps of 1
    def place_trigger(self, trial):
        rti = self.rti(self.run(), trial)
        trial.reach = rti - trial.offset - 4
        if trial.extra == "irq":
            self.irq(rti + trial.extra_at, trial.extra_line)

    # A resumed kernel that must be copied again falls due 2 cycles after it
    # becomes resident, which a probe run with the second rti off shows. The
    # probe is repeated until the landing's length no longer moves it.
    def place_resume(self, trial):
        for _ in range(4):
            if trial.resident:
                trial.pads = trial.offset - len(trial.landing_writes())
            run = self.run(probe=trial)
            first = self.rti(run, trial)
            due = first + 3
            if not trial.resident:
                due = self.need(self.kernel_issue(run, trial, first), "resumed packet", trial)
            writes = len(trial.landing_writes())
            earliest = first + 3 + writes + (3 if writes else 0)
            if due + trial.offset < earliest and writes:
                trial.valid = True
                trial.eseq_write = False
                trial.ie = 0
                trial.mode = "loose"
                continue
            pads = due + trial.offset - first - 3 - writes
            if pads == trial.pads and (trial.resident or pads >= 0):
                trial.due = due
                if trial.extra == "trap":
                    trial.extra_at = max(trial.extra_at, -(writes + pads))
                if trial.extra == "irq":
                    self.irq(due + trial.offset + trial.extra_at, trial.extra_line)
                return
            trial.pads = max(pads, 0)
        raise RuntimeError("trial %d: resume timing does not settle" % trial.index)

    def kernel_issue(self, run, trial, after):
        pc = trial.kernel_at + trial.position
        for cycle, stream, where in run.log:
            if cycle > after and stream == 1 and where == pc:
                return cycle
        return None

    # -------------------------------------------------------------------------
    # Final check of the placed offsets
    # -------------------------------------------------------------------------

    def verify(self):
        run = self.run()
        if run.status != 0:
            raise RuntimeError("model exit %d on the placed program:\n%s"
                               % (run.status, run.messages[-2000:]))
        if max(run.stores) + 4 > LOG + LOG_BYTES:
            raise RuntimeError("the records run past the checked region")
        claims = {}
        for fields in run.trace:
            if len(fields) >= 5 and fields[1] == "K":
                claims.setdefault(int(fields[3], 16), []).append(
                    (int(fields[0]), fields[2] == "1"))
        for trial in self.trials:
            realized = self.realized(run, trial, claims)
            if realized != trial.offset:
                raise RuntimeError("trial %d (%s): offset %+d placed as %s"
                                   % (trial.index, trial.describe(), trial.offset, realized))
        return run

    def realized(self, run, trial, claims):
        if trial.claim == "resume":
            return self.rti(run, trial, "_r2") - trial.due
        start = run.first(0, trial.name())
        kernel = [cycle for cycle, trigger in claims.get(trial.kernel_at, [])
                  if cycle >= start and trigger == (trial.claim == "trigger")]
        # A trap boundary before the claim refuses a trigger start
        if not kernel and trial.claim == "trigger" and trial.extra == "trap" and trial.extra_at < 0:
            return trial.offset
        if not kernel:
            return "no claim"
        return self.rti(run, trial, "_hr" if trial.claim == "handler" else "_rti") - kernel[0] - 2


# =============================================================================
# Main
# =============================================================================

def draw(seed, count):
    rng = random.Random(seed)
    trials = []
    triggers = 0
    address = KERNELS
    for index in range(count):
        trial = draw_trial(rng, index, triggers)
        triggers += trial.claim == "trigger"
        trial.kernel_at = address
        address += trial.length + trial.eseq_length
        trials.append(trial)
    if address > IMEM_END:
        raise RuntimeError("kernels end at 0x%x, beyond the IMEM" % address)
    return trials


def coverage(trials):
    seen = {}
    for trial in trials:
        for name, value in trial.draws().items():
            seen.setdefault(name, set()).add(value)
    missing = []
    for name, values in (("claim", CLAIMS), ("mode", MODES), ("eseq", ["valid", "clear"]),
                         ("packet", KINDS), ("length", LENGTHS), ("extra", EXTRAS),
                         ("offset", [str(value) for value in range(-2, 5)])):
        missing += ["%s=%s" % (name, value) for value in values if value not in seen[name]]
    return "missing " + " ".join(missing) if missing else "every draw"


def main():
    parser = argparse.ArgumentParser(description="rti timing trials")
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("-o", "--output", help="program to write, or none for the summary only")
    parser.add_argument("--lanes", type=int, default=16, choices=[4, 16])
    parser.add_argument("--trials", type=int, default=TRIALS)
    parser.add_argument("--model", default=os.environ.get(
        "MVD_MODEL", os.path.join(ROOT, "build", "model", "mvd_model")))
    args = parser.parse_args()
    if not os.path.exists(args.model):
        sys.stderr.write("rand_rti.py: reference model %s not built\n" % args.model)
        return 1

    try:
        trials = draw(args.seed, args.trials)
        placer = Placer(trials, args.lanes, args.model)
        placer.place()
        run = placer.verify()
    except RuntimeError as error:
        sys.stderr.write("rand_rti.py: %s\n" % error)
        return 1
    text = Builder(trials, args.lanes).text()
    end = run.symbols["finish"] + 4
    if end > CODE_END:
        sys.stderr.write("rand_rti.py: program code ends at 0x%x, beyond 0x%x\n"
                         % (end, CODE_END))
        return 1
    print("rand_rti_%d: %d trials in %d cycles, code to 0x%03x, %s"
          % (args.seed, len(trials), run.log[-1][0], end, coverage(trials)))
    if not args.output:
        return 0

    with open(args.output, "w") as out:
        out.write(text)
        for trial in trials:
            out.write("; trial %d: %s\n" % (trial.index, trial.describe()))
        for cycle, event in sorted(placer.stims):
            out.write(".stim %d %s\n" % (cycle, event))
    return 0


if __name__ == "__main__":
    sys.exit(main())
