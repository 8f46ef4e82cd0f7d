#!/usr/bin/env python3
"""Self-test of the assembler: tables against the shared header, round trips."""

import os
import random
import re
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import ceu_asm  # noqa: E402

ROOT = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..")
HEADER = os.path.join(ROOT, "rtl", "include", "ceu_defs.vh")
CASES = os.path.join(ROOT, "dv", "tests", "cases")

# Header names that differ from the mnemonic
HEADER_NAMES = {"CONT": "CONTINUE"}


def header_defines():
    defines = {}
    with open(HEADER, encoding="utf-8") as handle:
        for line in handle:
            match = re.match(r"`define\s+(\w+)\s+(.+?)\s*(//.*)?$", line)
            if match:
                defines[match.group(1)] = match.group(2)
    return defines


def verilog_number(text):
    match = re.fullmatch(r"(\d+)'([hdb])([0-9A-Fa-f_]+)", text)
    base = {"h": 16, "d": 10, "b": 2}[match.group(2)]
    return int(match.group(3).replace("_", ""), base)


def main():
    passed = 0
    failed = 0

    def check(ok, text):
        nonlocal passed, failed
        if ok:
            passed += 1
        else:
            failed += 1
            print(f"FAIL: {text}")

    # Opcodes and field positions against the header
    defines = header_defines()
    opcodes = {k[len("CEU_OP_"):]: verilog_number(v) for k, v in defines.items()
               if k.startswith("CEU_OP_")}
    for name, value in opcodes.items():
        name = HEADER_NAMES.get(name, name)
        check(ceu_asm.OPCODES.get(name) == value, f"opcode {name}: header {value:#x}")
    field_names = {"OP": "op", "DST": "dst", "SRC0": "src0", "SRC1": "src1", "SRC2": "src2",
                   "GPRED": "gpred", "GEN": "gen", "GNEG": "gneg", "PREG": "preg",
                   "PNEG": "pneg", "IMMEN": "imm_en", "NEG": "neg", "ABS": "abs",
                   "RSVD0": "rsvd", "SIZE": "size", "SPACE": "space", "FUNC": "func",
                   "IMM": "imm", "TARGET": "target"}
    for short, field in field_names.items():
        bits = defines[f"CEU_I_{short}"]
        high, _, low = bits.partition(":")
        low = int(low or high)
        width = int(high) - low + 1
        check(ceu_asm.FIELDS[field] == (low, width), f"field {field}: header {bits}")
    print(f"asm-selftest: {len(opcodes)} opcodes and {len(field_names)} fields against the header")

    # Hand-written cases: assemble, disassemble, assemble again
    cases = sorted(f for f in os.listdir(CASES) if f.endswith(".s"))
    for name in cases:
        with open(os.path.join(CASES, name), encoding="utf-8") as handle:
            source = handle.read()
        first_line = source.splitlines()[0] if source else ""
        check(first_line.startswith("//"), f"{name}: first line is not a comment")
        words, _ = ceu_asm.assemble(source, 0x10000)
        text = "\n".join(ceu_asm.disassemble(word) for word in words)
        again, _ = ceu_asm.assemble(text, 0x10000)
        check(words == again, f"{name}: round trip changed the program")
    print(f"asm-selftest: {len(cases)} case files round-tripped")

    # Random words, and random instructions with legal fields
    rng = random.Random("asm-selftest")
    for _ in range(20000):
        word = rng.getrandbits(128)
        if rng.random() < 0.7:
            fields = ceu_asm.unpack(word)
            fields["op"] = rng.choice(list(ceu_asm.OPCODES.values()))
            fields["rsvd"] = 0
            word = ceu_asm.pack(fields)
        text = ceu_asm.disassemble(word)
        again, _ = ceu_asm.assemble(text)
        check(again == [word], f"{word:032x} -> '{text}' -> {again[0]:032x}")
    print("asm-selftest: 20000 random words round-tripped")

    # Errors are reported, not assembled
    for bad in ("FADD r1, r2", "IADD r1, r2, r300", "FOO r1", "IF missing_label", "SEL r1, r2, r3"):
        try:
            ceu_asm.assemble(bad)
            check(False, f"'{bad}' assembled")
        except ceu_asm.AsmError:
            check(True, "")

    print(f"asm-selftest: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
