#!/usr/bin/env python3
"""Draw the RTL lines for mutation testing and pick each one's fault.

The lines are drawn once with shuf from a fixed random source, half from
control logic and half from datapath logic, across every unit listed below.
Each drawn line gets the first operator of the fixed list, starting at a
position given by its draw order, that changes the line. New draws only add
rows: rows already in the table keep their ID and text.

A later draw for units added after the first names them with --units, so
that their rows are drawn from their own lines only. A draw for a feature
that changed existing units adds --since REV, which keeps only the lines
that are new or changed since that revision.

usage: draw.py COUNT [--seed NAME] [--table FILE] [--units UNIT,...] [--since REV]
"""

import argparse
import os
import re
import subprocess
import sys

UNITS = {
    "compact": "rtl/compact",
    "fpu": "rtl/fpu",
    "ipu": "rtl/ipu",
    "dispatch": "rtl/dispatch",
    "ctrl": "rtl/ctrl",
    "ifetch": "rtl/ifetch",
    "decode": "rtl/decode",
    "scoreboard": "rtl/scoreboard",
    "arbiter": "rtl/arbiter",
    "simt": "rtl/simt",
    "issue": "rtl/issue",
    "opcoll": "rtl/opcoll",
    "regfile": "rtl/regfile",
    "wb": "rtl/wb",
    "lsu": "rtl/lsu",
    "msg": "rtl/msg",
    "ctxsave": "rtl/ctxsave",
}

# Units of the first draw, which a draw without --units takes
FIRST_DRAW = [
    "compact", "fpu", "ipu", "dispatch", "ctrl", "ifetch", "decode",
    "scoreboard", "arbiter", "simt", "issue", "opcoll", "regfile", "wb",
]

CONTROL_WORDS = re.compile(
    r"valid|ready|state|grant|req|busy|free|count|pending|stall|done|"
    r"enable|fault|drain|credit|ptr|full|empty|hit|miss|age|deficit|"
    r"launch|pop|push|stack|depth|idle|last|first",
    re.IGNORECASE,
)

# Fixed operator list: (name, pattern, replacement)
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"(?<![&])&&(?![&])", "||"),
    ("or-to-and", r"(?<![|])\|\|(?![|])", "&&"),
    ("bitand-to-bitor", r"(?<![&~])&(?![&])", "|"),
    ("bitor-to-bitand", r"(?<![|~])\|(?![|])", "&"),
    ("plus-to-minus", r"(?<![+])\+(?![+:])", "-"),
    ("minus-to-plus", r"(?<![-])-(?![-:>])", "+"),
    ("lt-to-le", r"(?<![<])<(?![<=])", "<="),
    ("ge-to-gt", r">=", ">"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?!=)", ""),
    ("drop-invert", r"~(?![&|^])", ""),
]

SKIP = re.compile(
    r"^\s*(//|/\*|\*|`|module\b|endmodule|input\b|output\b|inout\b|wire\b|"
    r"reg\b|integer\b|localparam\b|parameter\b|genvar\b|begin\b|end\b|"
    r"endcase|endgenerate|generate\b|else\s*begin\s*$|\)|\.\w+\s*\(|for\s*\()"
)


def changed_lines(root, rel, since):
    """Return the line numbers of a file that are new or changed since a revision."""
    diff = subprocess.run(
        ["git", "diff", "-U0", since, "--", rel],
        cwd=root, capture_output=True, text=True, check=True,
    ).stdout
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.MULTILINE):
        start = int(match.group(1))
        length = 1 if match.group(2) is None else int(match.group(2))
        numbers.update(range(start, start + length))
    return numbers


def candidate_lines(root, units, since=None):
    """Yield (unit, path, line number, text) for every mutable logic line."""
    for unit, folder in UNITS.items():
        if unit not in units:
            continue
        path = os.path.join(root, folder)
        if not os.path.isdir(path):
            continue
        for name in sorted(os.listdir(path)):
            if not name.endswith(".v") or "_table" in name:
                continue
            rel = os.path.join(folder, name)
            keep = changed_lines(root, rel, since) if since else None
            with open(os.path.join(root, rel)) as handle:
                for number, text in enumerate(handle, start=1):
                    if keep is not None and number not in keep:
                        continue
                    body = text.split("//")[0]
                    if not body.strip() or SKIP.match(body):
                        continue
                    if not any(re.search(op[1], outside_selects(body)) for op in OPERATORS):
                        continue
                    yield unit, rel, number, text.rstrip("\n")


def outside_selects(body):
    """Mask the text inside bit and part selects, which no operator changes."""
    masked = []
    depth = 0
    for char in body:
        if char == "[":
            depth += 1
        masked.append(char if depth == 0 else "\0")
        if char == "]" and depth:
            depth -= 1
    return "".join(masked)


def mutate(text, start):
    """Apply the first operator from position start that changes the line."""
    body, sep, comment = text.partition("//")
    masked = outside_selects(body)
    for offset in range(len(OPERATORS)):
        name, pattern, replacement = OPERATORS[(start + offset) % len(OPERATORS)]
        match = re.search(pattern, masked)
        if match:
            new_body = body[: match.start()] + replacement + body[match.end() :]
            return name, new_body + sep + comment
    return None, None


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("count", type=int)
    parser.add_argument("--seed", default="canterbury-mutants")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--units", default=",".join(FIRST_DRAW))
    parser.add_argument("--since", help="draw only lines changed since this git revision")
    args = parser.parse_args()
    units = args.units.split(",")

    root = subprocess.run(
        ["git", "rev-parse", "--show-toplevel"], capture_output=True, text=True, check=True
    ).stdout.strip()
    table = os.path.join(root, args.table)

    rows = []
    notes = []
    if os.path.exists(table):
        with open(table) as handle:
            lines = [line.rstrip("\n") for line in handle]
        rows = [line.split("\t") for line in lines if line and not line.startswith("#")]
        notes = [line for line in lines[1:] if line.startswith("#")]
    taken = {(row[2], row[3]) for row in rows}

    pools = {"control": [], "datapath": []}
    for unit, rel, number, text in candidate_lines(root, units, args.since):
        if (rel, str(number)) in taken:
            continue
        kind = "control" if CONTROL_WORDS.search(text) else "datapath"
        pools[kind].append(f"{unit}\t{rel}\t{number}")

    # Draw each half with shuf from a fixed random source
    drawn = []
    for kind in ("control", "datapath"):
        want = args.count // 2 if kind == "control" else args.count - args.count // 2
        seed_file = os.path.join(root, "build", "mutants", f"seed-{kind}")
        os.makedirs(os.path.dirname(seed_file), exist_ok=True)
        with open(seed_file, "wb") as handle:
            handle.write((f"{args.seed}-{kind}\n" * 65536).encode())
        order = subprocess.run(
            ["shuf", f"--random-source={seed_file}"],
            input="\n".join(sorted(pools[kind])),
            capture_output=True,
            text=True,
            check=True,
        ).stdout.splitlines()
        drawn += [(kind, entry) for entry in order[:want]]

    next_id = 1 + max((int(row[0][1:]) for row in rows), default=0)
    for index, (kind, entry) in enumerate(drawn):
        unit, rel, number = entry.split("\t")
        with open(os.path.join(root, rel)) as handle:
            text = handle.read().splitlines()[int(number) - 1]
        operator, new_text = mutate(text, next_id + index)
        if operator is None:
            continue
        rows.append(
            [f"M{next_id:02d}", unit, rel, number, kind, operator, text.strip(), new_text.strip(), "-"]
        )
        next_id += 1

    with open(table, "w") as handle:
        handle.write("# id\tunit\tfile\tline\tclass\toperator\told text\tnew text\tcatching test\n")
        for note in notes:
            handle.write(note + "\n")
        for row in rows:
            handle.write("\t".join(row) + "\n")
    print(f"{len(rows)} rows in {args.table}")


if __name__ == "__main__":
    sys.exit(main())
