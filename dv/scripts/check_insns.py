#!/usr/bin/env python3
import argparse
import re
import subprocess
import sys

RV64I = """
lui auipc jal jalr beq bne blt bge bltu bgeu
lb lh lw ld lbu lhu lwu sb sh sw sd
addi slti sltiu xori ori andi slli srli srai
add sub sll slt sltu xor srl sra or and
addiw slliw srliw sraiw addw subw sllw srlw sraw
"""

RV64M = """
mul mulh mulhsu mulhu div divu rem remu mulw divw divuw remw remuw
"""

D_SUBSET = """
fld fsd fadd.d fsub.d fmul.d fdiv.d fsqrt.d
fmadd.d fmsub.d fnmadd.d fnmsub.d fsgnj.d fsgnjn.d fsgnjx.d fmin.d fmax.d
fcvt.d.l fcvt.d.lu fcvt.d.w fcvt.d.wu fcvt.l.d fcvt.lu.d fcvt.w.d fcvt.wu.d
fmv.x.d fmv.d.x feq.d flt.d fle.d
"""

ALLOWED = set((RV64I + RV64M + D_SUBSET).split())

# The start-up code may set mstatus bits once, and nothing else touches a CSR.
STARTUP_SYMBOL = "_start"
STARTUP_CSR = re.compile(r"^csrrs\s+(x0|zero),(mstatus|0x300),")

SYMBOL_LINE = re.compile(r"^[0-9a-f]+ <(?P<name>[^>]+)>:$")
INSN_LINE = re.compile(r"^\s*(?P<addr>[0-9a-f]+):\s+(?P<word>[0-9a-f]+)\s+(?P<text>.*)$")


def check(lines):
    errors = []
    symbol = None
    startup_csrs = 0
    for line in lines:
        line = line.rstrip()
        match = SYMBOL_LINE.match(line)
        if match:
            symbol = match.group("name")
            continue
        match = INSN_LINE.match(line)
        if not match:
            continue
        addr = match.group("addr")
        word = match.group("word")
        text = match.group("text").split("#")[0].strip()
        if len(word) != 8:
            errors.append(f"{addr} <{symbol}>: {word} is not a 32-bit instruction ({text})")
            continue
        mnemonic = text.split()[0] if text else ""
        if mnemonic in ALLOWED:
            continue
        if symbol == STARTUP_SYMBOL and STARTUP_CSR.match(text) and startup_csrs == 0:
            startup_csrs += 1
            continue
        errors.append(f"{addr} <{symbol}>: {text or word} is outside the executed subset")
    return errors


def main():
    parser = argparse.ArgumentParser(
        description="Refuse a test program that holds an instruction the harness cannot execute."
    )
    parser.add_argument("elf")
    parser.add_argument("--objdump", default="riscv64-unknown-elf-objdump")
    args = parser.parse_args()

    try:
        dump = subprocess.run(
            [args.objdump, "-d", "-M", "no-aliases,numeric", args.elf],
            check=True,
            capture_output=True,
            text=True,
        ).stdout
    except (OSError, subprocess.CalledProcessError) as error:
        print(f"check_insns: cannot disassemble {args.elf}: {error}", file=sys.stderr)
        return 1

    lines = dump.splitlines()
    if not any(INSN_LINE.match(line) for line in lines):
        print(f"check_insns: no instructions found in {args.elf}", file=sys.stderr)
        return 1

    errors = check(lines)
    for error in errors:
        print(f"{args.elf}: {error}", file=sys.stderr)
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
