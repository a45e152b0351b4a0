#!/usr/bin/env python3
import argparse
import struct
import sys

# Registers that random code may read and write. x1 holds the return
# address, x2 the stack, x8 the buffer base and x9 the loop counter.
INT_REGS = [3, 4, 5, 6, 7] + list(range(10, 32))
BASE_REG = 8
COUNT_REG = 9
FP_REGS = list(range(32))

BUFFER_BYTES = 256

R_OPS = """add sub sll slt sltu xor srl sra or and addw subw sllw srlw sraw
mul mulh mulhsu mulhu mulw div divu rem remu divw divuw remw remuw""".split()
I_OPS = "addi slti sltiu xori ori andi".split()
SHIFT_OPS = {"slli": 63, "srli": 63, "srai": 63, "slliw": 31, "srliw": 31, "sraiw": 31}
FP_BINARY = "fadd.d fsub.d fmul.d fdiv.d fsgnj.d fsgnjn.d fsgnjx.d fmin.d fmax.d".split()
FP_FUSED = "fmadd.d fmsub.d fnmadd.d fnmsub.d".split()
FP_COMPARE = "feq.d flt.d fle.d".split()
FP_TO_INT = "fcvt.l.d fcvt.lu.d fcvt.w.d fcvt.wu.d".split()
INT_TO_FP = "fcvt.d.l fcvt.d.lu fcvt.d.w fcvt.d.wu".split()
ROUNDING = "rne rtz rdn rup rmm".split()
LOADS = {"lb": 1, "lh": 2, "lw": 4, "ld": 8, "lbu": 1, "lhu": 2, "lwu": 4}
STORES = {"sb": 1, "sh": 2, "sw": 4, "sd": 8}
BRANCHES = "beq bne blt bge bltu bgeu".split()


# A generator of our own, so a seed gives the same program on every Python.
class SplitMix64:
    def __init__(self, seed):
        self.state = seed & 0xFFFFFFFFFFFFFFFF

    def next(self):
        self.state = (self.state + 0x9E3779B97F4A7C15) & 0xFFFFFFFFFFFFFFFF
        z = self.state
        z = ((z ^ (z >> 30)) * 0xBF58476D1CE4E5B9) & 0xFFFFFFFFFFFFFFFF
        z = ((z ^ (z >> 27)) * 0x94D049BB133111EB) & 0xFFFFFFFFFFFFFFFF
        return z ^ (z >> 31)

    def below(self, n):
        return self.next() % n

    def between(self, low, high):
        return low + self.below(high - low + 1)

    def choice(self, items):
        return items[self.below(len(items))]

    def chance(self, percent):
        return self.below(100) < percent


class Program:
    def __init__(self, rng):
        self.rng = rng
        self.lines = []
        self.labels = 0
        self.pending = []  # [items left, label] of forward branches
        self.in_loop = False
        self.last_move = None  # destination of the last integer move
        self.last_zero = None  # destination of the last zero idiom
        self.last_fp_move = None

    # NAMES
    def x(self, allow_zero=True):
        if allow_zero and self.rng.chance(6):
            return "x0"
        return f"x{self.rng.choice(INT_REGS)}"

    def f(self):
        return f"f{self.rng.choice(FP_REGS)}"

    def label(self):
        self.labels += 1
        return f".Lr{self.labels}"

    def emit(self, text):
        self.lines.append(f"  {text}")

    # FORWARD TARGETS
    def place_due_labels(self):
        still = []
        for left, name in self.pending:
            if left <= 0:
                self.lines.append(f"{name}:")
            else:
                still.append([left, name])
        self.pending = still

    def flush_labels(self):
        for _, name in self.pending:
            self.lines.append(f"{name}:")
        self.pending = []

    def count_item(self):
        for entry in self.pending:
            entry[0] -= 1
        self.place_due_labels()

    def forward_target(self):
        name = self.label()
        self.pending.append([self.rng.between(1, 6), name])
        return name

    # ITEMS
    def int_op(self):
        rng = self.rng
        kind = rng.below(100)
        if kind < 55:
            self.emit(f"{rng.choice(R_OPS)} {self.x()}, {self.x()}, {self.x()}")
        elif kind < 75:
            self.emit(f"{rng.choice(I_OPS)} {self.x()}, {self.x()}, {rng.between(-2048, 2047)}")
        elif kind < 90:
            op = rng.choice(list(SHIFT_OPS))
            self.emit(f"{op} {self.x()}, {self.x()}, {rng.between(0, SHIFT_OPS[op])}")
        elif kind < 95:
            self.emit(f"lui {self.x()}, {rng.between(0, 0xFFFFF)}")
        else:
            self.emit(f"auipc {self.x()}, {rng.between(0, 0xFFFFF)}")

    # Moves often read the last move's destination, which makes chains, or
    # the last zero idiom's, which is mapped to int p0.
    def move_source(self):
        roll = self.rng.below(100)
        if roll < 35 and self.last_move:
            return self.last_move
        if roll < 55 and self.last_zero:
            return self.last_zero
        return self.x(allow_zero=False)

    def move(self):
        rng = self.rng
        for _ in range(rng.between(1, 4) if rng.chance(30) else 1):
            form = rng.below(6)
            if form == 5:
                source = self.last_fp_move if self.last_fp_move and rng.chance(40) else self.f()
                self.last_fp_move = self.f()
                self.emit(f"fsgnj.d {self.last_fp_move}, {source}, {source}")
                continue
            rd = self.x(allow_zero=False)
            rs = self.move_source()
            if form == 0:
                self.emit(f"addi {rd}, {rs}, 0")
            elif form == 1:
                self.emit(f"add {rd}, {rs}, x0")
            elif form == 2:
                self.emit(f"or {rd}, x0, {rs}")
            elif form == 3:
                self.emit(f"add {rd}, x0, {rs}")
            else:
                self.emit(f"or {rd}, {rs}, x0")
            self.last_move = rd
            if self.last_zero == rd:
                self.last_zero = None

    def zero_idiom(self):
        rng = self.rng
        rd = self.x(allow_zero=False)
        rs = self.x(allow_zero=False)
        form = rng.below(5)
        if form == 0:
            self.emit(f"xor {rd}, {rs}, {rs}")
        elif form == 1:
            self.emit(f"sub {rd}, {rs}, {rs}")
        elif form == 2:
            self.emit(f"addi {rd}, x0, 0")
        elif form == 3:
            self.emit(f"andi {rd}, {rs}, 0")
        else:
            self.emit(f"lui {rd}, 0")
        self.last_zero = rd

    def fp_op(self):
        rng = self.rng
        kind = rng.below(100)
        if kind < 35:
            self.emit(f"{rng.choice(FP_BINARY)} {self.f()}, {self.f()}, {self.f()}")
        elif kind < 50:
            self.emit(f"{rng.choice(FP_FUSED)} {self.f()}, {self.f()}, {self.f()}, {self.f()}")
        elif kind < 55:
            self.emit(f"fsqrt.d {self.f()}, {self.f()}")
        elif kind < 67:
            self.emit(f"{rng.choice(FP_COMPARE)} {self.x()}, {self.f()}, {self.f()}")
        elif kind < 77:
            op = rng.choice(FP_TO_INT)
            self.emit(f"{op} {self.x()}, {self.f()}, {rng.choice(ROUNDING)}")
        elif kind < 89:
            op = rng.choice(INT_TO_FP)
            # Only conversions from 64 bits can round, and the harness rounds to nearest even.
            suffix = ", rne" if op in ("fcvt.d.l", "fcvt.d.lu") else ""
            self.emit(f"{op} {self.f()}, {self.x()}{suffix}")
        elif kind < 95:
            self.emit(f"fmv.x.d {self.x()}, {self.f()}")
        else:
            self.emit(f"fmv.d.x {self.f()}, {self.x()}")

    def memory(self):
        rng = self.rng
        base = f"x{BASE_REG}"
        if rng.chance(60):
            if rng.chance(20):
                offset = 8 * rng.below(BUFFER_BYTES // 8)
                self.emit(f"fld {self.f()}, {offset}({base})")
            else:
                op = rng.choice(list(LOADS))
                offset = LOADS[op] * rng.below(BUFFER_BYTES // LOADS[op])
                self.emit(f"{op} {self.x()}, {offset}({base})")
        else:
            if rng.chance(20):
                offset = 8 * rng.below(BUFFER_BYTES // 8)
                self.emit(f"fsd {self.f()}, {offset}({base})")
            else:
                op = rng.choice(list(STORES))
                offset = STORES[op] * rng.below(BUFFER_BYTES // STORES[op])
                self.emit(f"{op} {self.x()}, {offset}({base})")

    def jump(self):
        rng = self.rng
        kind = rng.below(100)
        target = self.forward_target()
        if kind < 80:
            self.emit(f"{rng.choice(BRANCHES)} {self.x()}, {self.x()}, {target}")
        elif kind < 90:
            self.emit(f"jal {self.x()}, {target}")
        else:
            anchor = self.label()
            scratch = self.x(allow_zero=False)
            self.lines.append(f"{anchor}:")
            self.emit(f"auipc {scratch}, %pcrel_hi({target})")
            self.emit(f"jalr {self.x()}, %pcrel_lo({anchor})({scratch})")

    def item(self):
        rng = self.rng
        kind = rng.below(100)
        if kind < 32:
            self.int_op()
        elif kind < 44:
            self.move()
        elif kind < 47:
            self.zero_idiom()
        elif kind < 67:
            self.fp_op()
        elif kind < 83:
            self.memory()
        elif kind < 92:
            self.jump()
        elif kind < 96 and not self.in_loop:
            self.loop()
            return
        else:
            self.int_op()
        self.count_item()

    def loop(self):
        # Branches never cross the loop's edges, so the counter is always set.
        rng = self.rng
        self.flush_labels()
        head = self.label()
        self.emit(f"addi x{COUNT_REG}, x0, {rng.between(2, 6)}")
        self.lines.append(f"{head}:")
        self.in_loop = True
        for _ in range(rng.between(3, 12)):
            self.item()
        self.flush_labels()
        self.in_loop = False
        self.emit(f"addi x{COUNT_REG}, x{COUNT_REG}, -1")
        self.emit(f"bne x{COUNT_REG}, x0, {head}")


def buffer_words(rng):
    words = []
    for index in range(BUFFER_BYTES // 8):
        if index % 2 == 0:
            value = rng.between(-4000, 4000) / 8.0
            words.append(struct.unpack("<Q", struct.pack("<d", value))[0])
        else:
            words.append(rng.next())
    return words


def generate(seed, items):
    rng = SplitMix64(seed)
    program = Program(rng)
    out = [f"# Random program, seed {seed}, written by dv/scripts/gen_random.py.", ""]
    out += ["  .option norvc", "  .text", "  .globl main", "main:"]

    program.emit(f"la x{BASE_REG}, buffer")
    for reg in FP_REGS:
        if reg % 2 == 0:
            program.emit(f"fld f{reg}, {8 * (reg % (BUFFER_BYTES // 8))}(x{BASE_REG})")
        else:
            program.emit(f"fcvt.d.l f{reg}, x0")
    for reg in INT_REGS:
        program.emit(f"ld x{reg}, {8 * (reg % (BUFFER_BYTES // 8))}(x{BASE_REG})")

    for _ in range(items):
        program.item()
    program.flush_labels()

    for index, reg in enumerate(INT_REGS[:8]):
        program.emit(f"sd x{reg}, {8 * index}(x{BASE_REG})")
    program.emit("jalr x0, 0(x1)")

    out += program.lines
    out += ["", "  .data", "  .balign 64", "buffer:"]
    out += [f"  .dword 0x{word:016x}" for word in buffer_words(rng)]
    return "\n".join(out) + "\n"


def main():
    parser = argparse.ArgumentParser(description="Write a random, terminating test program.")
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--items", type=int, default=1500)
    parser.add_argument("-o", "--output", required=True)
    args = parser.parse_args()

    text = generate(args.seed, args.items)
    with open(args.output, "w", encoding="ascii") as handle:
        handle.write(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
