#!/usr/bin/env python3
# ============================================================================
# draw.py : draw mutant lines and pick their faults
# ============================================================================
"""Draw one-line RTL faults for the mutation run.

Candidate lines of the named units are listed, shuffled with shuf from a
fixed random source, and the first lines of each kind (control or data)
are taken. Each line's fault is the first operator of OPERATORS that
applies to it. New rows are appended to mutants.csv; existing rows are
never rewritten.
"""

import csv
import hashlib
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).with_name("mutants.csv")
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "waiver"]

# Fixed operator list: (pattern, replacement), tried in order
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r">=", ">"),
    (r"(?<![<>=!])>(?![>=])", ">="),
    (r"(?<![<=])<(?![<=])", "<="),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<=[\w\)\]]) \+ ", " - "),
    (r"(?<=[\w\)\]]) - ", " + "),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r" \^ ", " ^ ~"),
    (r"~", ""),
    (r"!(?!=)", ""),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case|state|valid|ready|busy|done|req|start|stall|last|first|"
    r"pending|hold|take|release|abort|error|en)\w*", re.IGNORECASE)


def candidates(path):
    """Yield (line number, text, kind, new text) for mutable lines."""
    in_comment = False
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        stripped = text.strip()
        if in_comment:
            in_comment = "*/" not in stripped
            continue
        if stripped.startswith("/*"):
            in_comment = "*/" not in stripped
            continue
        code = stripped.split("//")[0]
        # Reset polarity and loop or generate bounds give only trivial faults
        if "rst_n" in code or code.startswith("for ") or ": g_" in code:
            continue
        if not code or code.startswith(("`", "localparam", "parameter",
                                        "input", "output", "wire", "reg",
                                        "integer", "module", "genvar",
                                        "function", "end", ".", "(")):
            continue
        for pattern, replacement in OPERATORS:
            if re.search(pattern, code):
                new = re.sub(pattern, replacement, text, count=1)
                kind = "control" if CONTROL_WORDS.search(code) else "data"
                yield number, text, kind, new
                break


def shuffled(lines, source):
    """Shuffle with shuf and a fixed random source, so the draw repeats."""
    result = subprocess.run(
        ["shuf", "--random-source=" + str(source)],
        input="\n".join(lines) + "\n", capture_output=True, text=True,
        check=True)
    return [line for line in result.stdout.splitlines() if line]


def random_source(seed_name):
    """Expand a readable seed name into the byte stream that shuf reads."""
    path = ROOT / "build" / "mutants_draw" / f"{seed_name}.bin"
    path.parent.mkdir(parents=True, exist_ok=True)
    blocks = (hashlib.sha256(f"{seed_name}:{i}".encode()).digest()
              for i in range(4096))
    path.write_bytes(b"".join(blocks))
    return path


def main():
    # Usage: draw.py SEED_NAME UNIT=TEST:COUNT ...
    source = random_source(sys.argv[1])
    rows = []
    if TABLE.exists():
        with TABLE.open() as handle:
            rows = list(csv.DictReader(handle))
    taken = {(row["file"], row["line"]) for row in rows}
    # Rows whose lines are gone leave the table, so numbering goes on from
    # the highest id ever used
    next_id = max([int(row["id"][1:]) for row in rows] + [0]) + 1
    for spec in sys.argv[2:]:
        unit, rest = spec.split("=")
        test, count = rest.split(":")
        files = sorted(ROOT.glob(f"rtl/core/{unit}*.v"))
        pool = []
        for path in files:
            relative = str(path.relative_to(ROOT))
            for number, text, kind, new in candidates(path):
                if (relative, str(number)) not in taken:
                    pool.append(f"{relative}\t{number}\t{kind}")
        order = shuffled(pool, source)
        wanted = {"control": (int(count) + 1) // 2, "data": int(count) // 2}
        kinds = {entry.split("\t")[2] for entry in order}
        # A unit with lines of one kind only gives all its share from it
        if kinds == {"data"}:
            wanted = {"control": 0, "data": int(count)}
        elif kinds == {"control"}:
            wanted = {"control": int(count), "data": 0}
        for entry in order:
            relative, number, kind = entry.split("\t")
            if wanted[kind] == 0:
                continue
            text = (ROOT / relative).read_text().splitlines()[int(number) - 1]
            new = next(n for ln, t, k, n in candidates(ROOT / relative)
                       if ln == int(number))
            rows.append({"id": f"M{next_id:02d}", "unit": unit,
                         "file": relative, "line": number, "kind": kind,
                         "old": text.strip(), "new": new.strip(),
                         "test": test, "waiver": ""})
            next_id += 1
            wanted[kind] -= 1
    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS)
        writer.writeheader()
        writer.writerows(rows)


if __name__ == "__main__":
    main()
