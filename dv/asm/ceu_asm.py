#!/usr/bin/env python3
"""Assembler and disassembler for the Canterbury-EU instruction set.

Assembles a text program into one 128-bit instruction per line, written as 32
hexadecimal digits for $readmemh. With --disasm it reads such a file back.

Syntax, one instruction per line, ``;`` or ``//`` starts a comment::

    loop:                       label, the byte address of the next instruction
    @p1 FFMA r4, -r1, |r2|, r3  guard @pN or @!pN, source modifiers - and |..|
    IADD r1, r2, #16            immediate in src1 (decimal, 0x hex or 1.5f)
    FCMP.LT p2, r1, r2          compare into a predicate
    ICMP.GE.U p0, r1, r2        unsigned integer form
    SEL r1, r2, r3, !p1         predicate operand, negated
    S2R r1, CHANNEL             CHANNEL, SLOT or CONTEXT
    H2F.HI r1, r2               high half of the source
    LD.B32.SLM r1, [r2 + 0x40]  memory, size and space suffixes
    ATOM.CAS r1, [r2], r3, r4
    IF else_part                control with its target label
    .word 0x...                 raw 128-bit instruction
"""

import argparse
import re
import struct
import sys

OPCODES = {
    "FADD": 0x00, "FMUL": 0x01, "FFMA": 0x02, "FMIN": 0x03, "FMAX": 0x04, "FCMP": 0x05,
    "HADD2": 0x08, "HMUL2": 0x09, "HFMA2": 0x0A, "HMIN2": 0x0B, "HMAX2": 0x0C,
    "I2F": 0x10, "U2F": 0x11, "F2I": 0x12, "F2U": 0x13, "F2H2": 0x14, "H2F": 0x15,
    "DFMA": 0x18, "DADD": 0x19, "DMUL": 0x1A, "F2D": 0x1C, "D2F": 0x1D,
    "IADD": 0x20, "ISUB": 0x21, "IMUL": 0x22, "IMULHI": 0x23, "IMAD": 0x24,
    "AND": 0x25, "OR": 0x26, "XOR": 0x27, "SHL": 0x28, "SHR": 0x29, "SAR": 0x2A,
    "IMIN": 0x2B, "IMAX": 0x2C, "ICMP": 0x2D, "SEL": 0x2E, "MOV": 0x2F, "S2R": 0x30,
    "RCP": 0x38, "RSQ": 0x39, "LG2": 0x3A, "EX2": 0x3B, "SIN": 0x3C, "COS": 0x3D,
    "LD": 0x40, "ST": 0x41, "ATOM": 0x42,
    "IF": 0x60, "ELSE": 0x61, "ENDIF": 0x62, "LOOP": 0x63, "BREAK": 0x64,
    "CONTINUE": 0x65, "ENDLOOP": 0x66, "JMP": 0x67, "EXIT": 0x68, "BAR": 0x69,
    "FENCE": 0x6A, "NOP": 0x6B,
    "SAMPLE": 0x80, "RTWRITE": 0x81,
}
NAMES = {value: name for name, value in OPCODES.items()}

# Operand shapes: d destination, s source, p predicate destination
SHAPES = {
    "FADD": "dss", "FMUL": "dss", "FFMA": "dsss", "FMIN": "dss", "FMAX": "dss",
    "FCMP": "pss", "HADD2": "dss", "HMUL2": "dss", "HFMA2": "dsss", "HMIN2": "dss",
    "HMAX2": "dss", "I2F": "ds", "U2F": "ds", "F2I": "ds", "F2U": "ds", "F2H2": "dss",
    "H2F": "ds", "DFMA": "dsss", "DADD": "dss", "DMUL": "dss", "F2D": "ds", "D2F": "ds",
    "IADD": "dss", "ISUB": "dss", "IMUL": "dss", "IMULHI": "dss", "IMAD": "dsss",
    "AND": "dss", "OR": "dss", "XOR": "dss", "SHL": "dss", "SHR": "dss", "SAR": "dss",
    "IMIN": "dss", "IMAX": "dss", "ICMP": "pss", "SEL": "dss", "MOV": "ds",
    "RCP": "ds", "RSQ": "ds", "LG2": "ds", "EX2": "ds", "SIN": "ds", "COS": "ds",
    "SAMPLE": "dss", "RTWRITE": "s",
}
CONTROL_WITH_TARGET = {"IF", "ELSE", "LOOP", "BREAK", "CONTINUE", "ENDLOOP", "JMP", "EXIT"}
CONDITIONS = {"EQ": 0, "NE": 1, "LT": 2, "LE": 3, "GT": 4, "GE": 5}
SIZES = {"U8": 0, "S8": 1, "U16": 2, "S16": 3, "B32": 4, "B64": 5}
ATOMICS = {
    "ADD": 0, "MIN": 1, "MAX": 2, "MINU": 3, "MAXU": 4, "AND": 5, "OR": 6, "XOR": 7,
    "XCHG": 8, "CAS": 9, "FADD": 10, "FMIN": 11, "FMAX": 12,
}
S2R_SOURCES = {"CHANNEL": 0, "SLOT": 1, "CONTEXT": 2}

FIELDS = {
    "op": (0, 8), "dst": (8, 8), "src0": (16, 8), "src1": (24, 8), "src2": (32, 8),
    "gpred": (40, 2), "gen": (42, 1), "gneg": (43, 1), "preg": (44, 2), "pneg": (46, 1),
    "imm_en": (47, 1), "neg": (48, 3), "abs": (51, 3), "rsvd": (54, 2), "size": (56, 3),
    "space": (59, 1), "func": (60, 4), "imm": (64, 32), "target": (96, 32),
}


class AsmError(Exception):
    pass


def pack(fields):
    word = 0
    for name, value in fields.items():
        low, width = FIELDS[name]
        if value < 0 or value >= (1 << width):
            raise AsmError(f"field {name} value {value} out of range")
        word |= value << low
    return word


def unpack(word):
    return {name: (word >> low) & ((1 << width) - 1) for name, (low, width) in FIELDS.items()}


def parse_number(text):
    text = text.strip()
    if text.lower().endswith("f") and not text.lower().startswith("0x"):
        return struct.unpack("<I", struct.pack("<f", float(text[:-1])))[0]
    value = int(text, 0)
    return value & 0xFFFFFFFF


def parse_register(text):
    match = re.fullmatch(r"r(\d+)", text.strip())
    if not match or int(match.group(1)) > 255:
        raise AsmError(f"bad register '{text}'")
    return int(match.group(1))


def parse_predicate(text):
    match = re.fullmatch(r"(!?)p([0-3])", text.strip())
    if not match:
        raise AsmError(f"bad predicate '{text}'")
    return int(match.group(2)), int(match.group(1) == "!")


def parse_source(text):
    """Returns (register or None, immediate or None, abs, neg)."""
    text = text.strip()
    negate = 0
    absolute = 0
    if text.startswith("-") and not re.fullmatch(r"#?-[\d.]+f?", text):
        negate = 1
        text = text[1:].strip()
    if text.startswith("|") and text.endswith("|"):
        absolute = 1
        text = text[1:-1].strip()
    if text.startswith("#"):
        return None, parse_number(text[1:]), absolute, negate
    return parse_register(text), None, absolute, negate


def split_operands(text):
    operands = []
    depth = 0
    current = ""
    for char in text:
        if char == "[":
            depth += 1
        elif char == "]":
            depth -= 1
        if char == "," and depth == 0:
            operands.append(current.strip())
            current = ""
        else:
            current += char
    if current.strip():
        operands.append(current.strip())
    return operands


def parse_address(text):
    match = re.fullmatch(r"\[\s*(r\d+)\s*(?:\+\s*([^\]]+))?\]", text.strip())
    if not match:
        raise AsmError(f"bad address '{text}'")
    offset = parse_number(match.group(2)) if match.group(2) else 0
    return parse_register(match.group(1)), offset


def assemble_line(text, labels):
    fields = {}
    guard = re.match(r"@(!?)p([0-3])\s+", text)
    if guard:
        fields.update(gen=1, gneg=int(guard.group(1) == "!"), gpred=int(guard.group(2)))
        text = text[guard.end():]
    parts = text.split(None, 1)
    mnemonic = parts[0].upper().split(".")
    name = mnemonic[0]
    suffixes = mnemonic[1:]
    operands = split_operands(parts[1]) if len(parts) > 1 else []
    if name not in OPCODES:
        raise AsmError(f"unknown opcode '{name}'")
    fields["op"] = OPCODES[name]
    func = 0
    for suffix in suffixes:
        if suffix in CONDITIONS and name in ("FCMP", "ICMP"):
            func |= CONDITIONS[suffix]
        elif suffix == "U":
            func |= 8
        elif suffix == "HI" and name == "H2F":
            func |= 1
        elif suffix in SIZES and name in ("LD", "ST", "ATOM"):
            fields["size"] = SIZES[suffix]
        elif suffix == "SLM" and name in ("LD", "ST", "ATOM"):
            fields["space"] = 1
        elif suffix in ATOMICS and name == "ATOM":
            func |= ATOMICS[suffix]
        else:
            raise AsmError(f"bad suffix '.{suffix}' on {name}")

    if name in CONTROL_WITH_TARGET:
        if len(operands) != 1:
            raise AsmError(f"{name} takes one target")
        target = operands[0]
        fields["target"] = labels[target] if target in labels else parse_number(target)
    elif name in ("ENDIF", "BAR", "FENCE", "NOP"):
        if operands:
            raise AsmError(f"{name} takes no operand")
    elif name == "S2R":
        if len(operands) != 2 or operands[1].upper() not in S2R_SOURCES:
            raise AsmError("S2R takes a register and CHANNEL, SLOT or CONTEXT")
        fields["dst"] = parse_register(operands[0])
        func = S2R_SOURCES[operands[1].upper()]
    elif name == "LD":
        fields["dst"] = parse_register(operands[0])
        fields["src0"], fields["imm"] = parse_address(operands[1])
    elif name == "ST":
        fields["src0"], fields["imm"] = parse_address(operands[0])
        fields["src1"] = parse_register(operands[1])
    elif name == "ATOM":
        fields["dst"] = parse_register(operands[0])
        fields["src0"], fields["imm"] = parse_address(operands[1])
        fields["src1"] = parse_register(operands[2])
        if len(operands) > 3:
            fields["src2"] = parse_register(operands[3])
        fields.setdefault("size", SIZES["B32"])
    else:
        shape = SHAPES[name]
        if name == "SEL":
            if len(operands) != 4:
                raise AsmError("SEL takes dst, src0, src1, predicate")
            fields["preg"], fields["pneg"] = parse_predicate(operands[3])
            operands = operands[:3]
        if len(operands) != len(shape):
            raise AsmError(f"{name} takes {len(shape)} operands")
        source_index = 0
        neg = 0
        absolute = 0
        for kind, operand in zip(shape, operands):
            if kind == "d":
                fields["dst"] = parse_register(operand)
            elif kind == "p":
                fields["preg"], negated = parse_predicate(operand)
                if negated:
                    raise AsmError("a predicate destination cannot be negated")
            else:
                register, immediate, abs_bit, neg_bit = parse_source(operand)
                if immediate is not None:
                    if source_index != 1 and not (name == "MOV" and source_index == 0):
                        raise AsmError("only src1 can be an immediate")
                    fields["imm_en"] = 1
                    fields["imm"] = immediate
                elif name == "MOV":
                    fields["src0"] = register
                else:
                    fields[f"src{source_index}"] = register
                neg |= neg_bit << source_index
                absolute |= abs_bit << source_index
                source_index += 1
        fields["neg"] = neg
        fields["abs"] = absolute
    fields["func"] = func
    return pack(fields)


def strip_comment(line):
    for marker in ("//", ";"):
        index = line.find(marker)
        if index >= 0:
            line = line[:index]
    return line.strip()


def assemble(text, base=0):
    """Two passes: collect labels, then encode."""
    statements = []
    labels = {}
    for number, raw in enumerate(text.splitlines(), 1):
        line = strip_comment(raw)
        while True:
            match = re.match(r"([A-Za-z_][\w]*)\s*:", line)
            if not match:
                break
            if match.group(1) in labels:
                raise AsmError(f"line {number}: label '{match.group(1)}' defined twice")
            labels[match.group(1)] = base + 16 * len(statements)
            line = line[match.end():].strip()
        if line:
            statements.append((number, line))
    words = []
    for number, line in statements:
        try:
            if line.startswith(".word"):
                words.append(int(line.split(None, 1)[1], 0))
            else:
                words.append(assemble_line(line, labels))
        except (AsmError, KeyError, ValueError, IndexError) as error:
            raise AsmError(f"line {number}: {error}: '{line}'") from None
    return words, labels


def register_text(number, abs_bit=0, neg_bit=0):
    text = f"r{number}"
    if abs_bit:
        text = f"|{text}|"
    if neg_bit:
        text = "-" + text
    return text


def disassemble(word):
    f = unpack(word)
    name = NAMES.get(f["op"])
    if name is None or f["rsvd"]:
        return f".word 0x{word:032x}"
    guard = ""
    if f["gen"]:
        guard = f"@{'!' if f['gneg'] else ''}p{f['gpred']} "
    suffix = ""
    operands = []
    if name in CONTROL_WITH_TARGET:
        operands = [f"0x{f['target']:x}"]
    elif name in ("ENDIF", "BAR", "FENCE", "NOP"):
        pass
    elif name == "S2R":
        source = {v: k for k, v in S2R_SOURCES.items()}.get(f["func"])
        if source is None:
            return f".word 0x{word:032x}"
        operands = [f"r{f['dst']}", source]
    elif name in ("LD", "ST", "ATOM"):
        size = {v: k for k, v in SIZES.items()}.get(f["size"])
        if size is None:
            return f".word 0x{word:032x}"
        if name == "ATOM":
            atomic = {v: k for k, v in ATOMICS.items()}.get(f["func"])
            if atomic is None:
                return f".word 0x{word:032x}"
            suffix += "." + atomic
        suffix += "." + size + (".SLM" if f["space"] else "")
        address = f"[r{f['src0']} + 0x{f['imm']:x}]"
        if name == "LD":
            operands = [f"r{f['dst']}", address]
        elif name == "ST":
            operands = [address, f"r{f['src1']}"]
        else:
            operands = [f"r{f['dst']}", address, f"r{f['src1']}", f"r{f['src2']}"]
    else:
        shape = SHAPES[name]
        if name in ("FCMP", "ICMP"):
            condition = {v: k for k, v in CONDITIONS.items()}.get(f["func"] & 7)
            if condition is None:
                return f".word 0x{word:032x}"
            suffix = "." + condition
        if f["func"] & 8 and name in ("ICMP", "IMIN", "IMAX", "IMULHI"):
            suffix += ".U"
        if f["func"] & 1 and name == "H2F":
            suffix += ".HI"
        source_index = 0
        for kind in shape:
            if kind == "d":
                operands.append(f"r{f['dst']}")
            elif kind == "p":
                operands.append(f"p{f['preg']}")
            else:
                abs_bit = (f["abs"] >> source_index) & 1
                neg_bit = (f["neg"] >> source_index) & 1
                if f["imm_en"] and (source_index == 1 or (name == "MOV")):
                    operands.append(f"#0x{f['imm']:x}")
                else:
                    register = f["src0"] if name == "MOV" else f[f"src{source_index}"]
                    operands.append(register_text(register, abs_bit, neg_bit))
                source_index += 1
        if name == "SEL":
            operands.append(f"{'!' if f['pneg'] else ''}p{f['preg']}")
    text = f"{guard}{name}{suffix}"
    if operands:
        text += " " + ", ".join(operands)
    # fields that the text form cannot carry go out raw
    try:
        if assemble_line(text, {}) != word:
            return f".word 0x{word:032x}"
    except AsmError:
        return f".word 0x{word:032x}"
    return text


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("input", help="source file, or a hex file with --disasm")
    parser.add_argument("-o", "--output", help="output file (default: standard output)")
    parser.add_argument("--base", type=lambda text: int(text, 0), default=0,
                        help="byte address of the first instruction (default 0)")
    parser.add_argument("--disasm", action="store_true", help="disassemble a hex file")
    args = parser.parse_args()
    with open(args.input, encoding="utf-8") as handle:
        text = handle.read()
    if args.disasm:
        lines = [disassemble(int(line.split()[0], 16)) for line in text.splitlines()
                 if line.strip() and not line.startswith("//")]
    else:
        try:
            words, _ = assemble(text, args.base)
        except AsmError as error:
            sys.exit(f"{args.input}: {error}")
        lines = [f"{word:032x}" for word in words]
    output = "\n".join(lines) + "\n"
    if args.output:
        with open(args.output, "w", encoding="utf-8") as handle:
            handle.write(output)
    else:
        sys.stdout.write(output)


if __name__ == "__main__":
    main()
