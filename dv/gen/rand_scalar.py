#!/usr/bin/env python3
# =============================================================================
# rand_scalar.py : random legal scalar programs from a seed
# =============================================================================

import argparse
import random

DATA_REGS = list(range(1, 32))
BASE_REG = 40
INDEX_REGS = [41, 42, 43, 44]
WALK_REG = 45
DATA_BASE = 0x800
DATA_BYTES = 512
AXI_DMEM_BASE = 0x10000

ALU_BINARY = ["add", "sub", "and", "or", "xor", "sll", "srl", "sra", "slt", "sltu",
              "min", "max", "minu", "maxu"]
ALU_UNARY = ["clz", "abs"]
IMM_OPS = ["addi", "andi", "ori", "xori"]
SHIFT_IMM_OPS = ["slli", "srli", "srai"]
CONDS = ["eq", "ne", "lt", "ge", "ltu", "geu"]
PLOG = ["pand", "por", "pxor", "pandn"]
MAC = ["mul", "mac", "msu", "mulh", "mulhu"]
LOADS = [("ldb", 1), ("ldbu", 1), ("ldh", 2), ("ldhu", 2), ("ldw", 4)]
STORES = [("stb", 1), ("sth", 2), ("stw", 4)]
INDEX_SIZES = {1: ["b", "bu"], 2: ["h", "hu"], 4: ["w"]}

LATENCY_ALU = 1
LATENCY_LONG = 3

# Corner values that the ALU functions treat specially
CORNERS = [0, 1, -1, 0x7FFFFFFF, -0x80000000, 31, 32, 0x80, 0xFFFF]


class Generator:
    def __init__(self, seed):
        self.random = random.Random(seed)
        self.lines = []
        self.packet = 0
        self.ready = {}
        self.pred_ready = {}
        self.byte_ready = {}
        self.labels = 0
        self.index_values = {}

    # Readiness is counted in packets of straight-line code. A taken branch
    # skips at most two packets, so its three bubbles keep every distance.
    def reg_ok(self, reg, at):
        return self.ready.get(reg, 0) <= at

    def pick_reg(self, at, exclude=()):
        choices = [reg for reg in DATA_REGS if self.reg_ok(reg, at) and reg not in exclude]
        return self.random.choice(choices) if choices else None

    def pick_pred(self, at, exclude=()):
        choices = [pred for pred in range(1, 8)
                   if self.pred_ready.get(pred, 0) <= at and pred not in exclude]
        return self.random.choice(choices) if choices else None

    def emit(self, ops):
        self.lines.append("    " + (" || ".join(ops) if ops else "nop"))
        self.packet += 1

    def label(self):
        self.labels += 1
        return "l%d" % self.labels

    # =========================================================================
    # Slot choices
    # =========================================================================

    def predicate_prefix(self, at):
        if self.random.random() < 0.8:
            return ""
        pred = self.random.choice([0] + [p for p in range(1, 8)
                                         if self.pred_ready.get(p, 0) <= at])
        return "(%sp%d) " % ("!" if self.random.random() < 0.5 else "", pred)

    def compute_op(self, at, written, preds_written, allow_mac, slot):
        kind = self.random.random()
        if slot == 0 and allow_mac and kind < 0.15:
            rd = self.pick_reg(at, written)
            rs1 = self.pick_reg(at)
            rs2 = self.pick_reg(at)
            if rd is None or rs1 is None or rs2 is None:
                return None
            written.add(rd)
            self.ready[rd] = at + LATENCY_LONG
            return self.predicate_prefix(at) + "%s r%d, r%d, r%d" % (
                self.random.choice(MAC), rd, rs1, rs2)

        if kind < 0.3:
            pred = self.pick_pred(at, preds_written)
            rs1 = self.pick_reg(at)
            if pred is None or rs1 is None:
                return None
            preds_written.add(pred)
            self.pred_ready[pred] = at + LATENCY_ALU
            if self.random.random() < 0.5:
                rs2 = self.pick_reg(at)
                if rs2 is None:
                    return None
                text = "cmp.%s p%d, r%d, r%d" % (self.random.choice(CONDS), pred, rs1, rs2)
            else:
                text = "cmpi.%s p%d, r%d, %d" % (self.random.choice(CONDS), pred, rs1,
                                                 self.random.randint(-512, 511))
            return self.predicate_prefix(at) + text

        if kind < 0.35:
            pred = self.pick_pred(at, preds_written)
            sources = [p for p in range(8) if self.pred_ready.get(p, 0) <= at]
            if pred is None:
                return None
            preds_written.add(pred)
            self.pred_ready[pred] = at + LATENCY_ALU
            return self.predicate_prefix(at) + "%s p%d, p%d, p%d" % (
                self.random.choice(PLOG), pred, self.random.choice(sources),
                self.random.choice(sources))

        rd = self.pick_reg(at, written)
        rs1 = self.pick_reg(at)
        rs2 = self.pick_reg(at)
        if rd is None or rs1 is None or rs2 is None:
            return None
        written.add(rd)
        self.ready[rd] = at + LATENCY_ALU
        choice = self.random.random()
        if choice < 0.45:
            text = "%s r%d, r%d, r%d" % (self.random.choice(ALU_BINARY), rd, rs1, rs2)
        elif choice < 0.55:
            text = "%s r%d, r%d" % (self.random.choice(ALU_UNARY), rd, rs1)
        elif choice < 0.75:
            text = "%s r%d, r%d, %d" % (self.random.choice(IMM_OPS), rd, rs1,
                                        self.random.randint(-512, 511))
        elif choice < 0.85:
            text = "%s r%d, r%d, %d" % (self.random.choice(SHIFT_IMM_OPS), rd, rs1,
                                        self.random.choice([0, 1, 31, self.random.randint(0, 31)]))
        elif choice < 0.93:
            text = "movi r%d, %d" % (rd, self.random.randint(-32768, 32767))
        else:
            text = "movhi r%d, 0x%x" % (rd, self.random.randint(0, 0xFFFF))
        return self.predicate_prefix(at) + text

    def memory_op(self, at, written, allow_load, used_addresses):
        is_load = allow_load and self.random.random() < 0.5
        name, size = self.random.choice(LOADS if is_load else STORES)
        index_reg = None
        if self.random.random() < 0.25:
            index_reg = self.random.choice(INDEX_REGS)
        for _ in range(8):
            if index_reg is not None:
                offset = self.index_values[index_reg]
            else:
                offset = self.random.randrange(0, DATA_BYTES, size)
            span = range(offset, offset + size)
            if any(self.byte_ready.get(b, 0) > at for b in span):
                continue
            if not is_load and any(b in used_addresses for b in span):
                continue
            break
        else:
            return None
        if is_load:
            rd = self.pick_reg(at, written)
            if rd is None:
                return None
            written.add(rd)
            self.ready[rd] = at + LATENCY_LONG
        else:
            rd = self.pick_reg(at)
            if rd is None:
                return None
            for b in span:
                self.byte_ready[b] = at + LATENCY_LONG
                used_addresses.add(b)
        if index_reg is not None:
            size_code = name[2:] if is_load else {1: "b", 2: "h", 4: "w"}[size]
            return self.predicate_prefix(at) + "%s.x.%s r%d, [r%d+r%d]" % (
                "ld" if is_load else "st", size_code, rd, BASE_REG, index_reg)
        return self.predicate_prefix(at) + "%s r%d, [r%d+%d]" % (name, rd, BASE_REG, offset)

    def post_modify(self):
        """Anchors the walking base, then steps it with a post-modify access."""
        load = self.random.random() < 0.5
        name, size = self.random.choice(LOADS if load else STORES)
        offset = self.random.randrange(0, DATA_BYTES, size)
        step = self.random.choice([-size, size, 4 * size, 0])
        self.emit(["movi r%d, %d" % (WALK_REG, DATA_BASE + offset)])
        at = self.packet
        span = range(offset, offset + size)
        while any(self.byte_ready.get(b, 0) > at for b in span):
            self.emit([])
            at = self.packet
        if load:
            rd = self.pick_reg(at)
            if rd is None:
                self.emit([])
                return
            self.ready[rd] = at + LATENCY_LONG
        else:
            rd = self.pick_reg(at)
            if rd is None:
                self.emit([])
                return
            for b in span:
                self.byte_ready[b] = at + LATENCY_LONG
        self.emit(["%s.pm r%d, [r%d], %d" % (name, rd, WALK_REG, step)])

    def packet_ops(self, allow_long, used_addresses):
        at = self.packet
        written = set()
        preds_written = set()
        ops = []
        for slot in (0, 1):
            if self.random.random() < 0.85:
                op = self.compute_op(at, written, preds_written, allow_long, slot)
                if op:
                    ops.append(op)
        if self.random.random() < 0.4:
            op = self.memory_op(at, written, allow_long, used_addresses)
            if op:
                ops.append(op)
        return ops

    # =========================================================================
    # Program shape
    # =========================================================================

    def straight(self, count):
        for _ in range(count):
            self.emit(self.packet_ops(True, set()))

    def forward_branch(self):
        pred = self.random.choice([p for p in range(8)
                                   if self.pred_ready.get(p, 0) <= self.packet])
        target = self.label()
        skipped = self.random.randint(0, 2)
        negate = "!" if self.random.random() < 0.5 else ""
        self.emit(["(%sp%d) br %s" % (negate, pred, target)] if pred
                  else ["br %s" % target])
        self.straight(skipped)
        self.lines.append("%s:" % target)

    def loop(self):
        start = self.label()
        end = self.label()
        length = self.random.randint(3, 5)
        count = self.random.randint(0, 4)
        lid = self.random.choice(["lp0", "lp1"])
        self.emit(["loop %s, %d, %s, %s" % (lid, count, start, end)])
        used = set()
        for index in range(length):
            if index == 0:
                self.lines.append("%s:" % start)
            if index == length - 1:
                self.lines.append("%s:" % end)
            self.emit(self.packet_ops(False, used))

    def build(self, length):
        self.lines.append("; random scalar program")
        self.emit(["movi r%d, %d" % (BASE_REG, DATA_BASE)])
        for index in range(0, len(DATA_REGS), 2):
            ops = []
            for reg in DATA_REGS[index:index + 2]:
                value = self.random.choice(CORNERS + [self.random.getrandbits(32)] * 3)
                value &= 0xFFFFFFFF
                low = value & 0xFFFF
                ops.append("movi r%d, 0x%x" % (reg, low))
            self.emit(ops)
            ops = ["movhi r%d, 0x%x" % (reg, self.random.getrandbits(16))
                   for reg in DATA_REGS[index:index + 2]]
            self.emit(ops)
        for reg in INDEX_REGS:
            self.index_values[reg] = self.random.randrange(0, DATA_BYTES, 4)
        self.emit(["movi r%d, %d" % (reg, self.index_values[reg]) for reg in INDEX_REGS[:2]])
        self.emit(["movi r%d, %d" % (reg, self.index_values[reg]) for reg in INDEX_REGS[2:]])
        for reg in DATA_REGS:
            self.ready[reg] = self.packet

        while self.packet < length:
            shape = self.random.random()
            if shape < 0.12:
                self.forward_branch()
            elif shape < 0.22:
                self.loop()
            elif shape < 0.30:
                self.post_modify()
            else:
                self.straight(self.random.randint(1, 6))

        # Let every MAC, load and store land before the halt
        for _ in range(LATENCY_LONG):
            self.emit([])
        self.emit(["halt"])

        self.lines.append(".data 0x%x" % (AXI_DMEM_BASE + DATA_BASE))
        for _ in range(DATA_BYTES // 4):
            self.lines.append(".word 0x%08x" % self.random.getrandbits(32))
        self.lines.append(".check 0x%x %d" % (AXI_DMEM_BASE + DATA_BASE, DATA_BYTES))
        return "\n".join(self.lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description="random scalar program generator")
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--length", type=int, default=120, help="packets before the halt")
    parser.add_argument("-o", "--output", required=True)
    parser.add_argument("--lanes", type=int, default=16, choices=[4, 16],
                        help="the program has no vector operation and does not change")
    args = parser.parse_args()
    with open(args.output, "w") as out:
        out.write(Generator(args.seed).build(args.length))


if __name__ == "__main__":
    main()
