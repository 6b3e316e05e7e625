#!/usr/bin/env python3
# ============================================================================
# apply.py : prepare mutant copies and report the mutation run
# ============================================================================

import csv
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).with_name("mutants.csv")
MAX_WAIVED = 2


def rows():
    with TABLE.open() as handle:
        return list(csv.DictReader(handle))


def locate(lines, row):
    """Return the index of the mutant's line, or None if it is gone."""
    index = int(row["line"]) - 1
    if index < len(lines) and lines[index].strip() == row["old"]:
        return index
    matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
    return matches[0] if len(matches) == 1 else None


def prepare(out):
    gone = []
    for row in rows():
        source = ROOT / row["file"]
        lines = source.read_text().splitlines(keepends=True)
        index = locate(lines, row)
        if index is None:
            gone.append(row["id"])
            continue
        copy = out / row["id"]
        for part in ("rtl", "dv"):
            shutil.copytree(ROOT / part, copy / part)
        indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
        lines[index] = indent + row["new"] + "\n"
        (copy / row["file"]).write_text("".join(lines))
        (copy / ".mutant_test").write_text(row["test"] + "\n")
    (out / "gone.txt").write_text("".join(g + "\n" for g in gone))
    return 0


EQUIV_SCRIPT = """
read_verilog -Irtl/include -Irtl/include/small {gold}
hierarchy -top {module}
rename {module} gold
design -stash gold
read_verilog -Irtl/include -Irtl/include/small {gate}
hierarchy -top {module}
rename {module} gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
proc; opt_clean; memory -nomap; async2sync
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct
equiv_status -assert
"""


def prove_equivalent(out, row):
    """Prove a surviving mutant's module equal to the original in Yosys."""
    module = Path(row["file"]).stem
    script = out / f"{row['id']}_equiv.ys"
    script.write_text(EQUIV_SCRIPT.format(
        gold=row["file"], gate=out / row["id"] / row["file"], module=module))
    result = subprocess.run(["yosys", "-q", "-l", str(out / f"{row['id']}_equiv.log"),
                             "-s", str(script)], cwd=ROOT, capture_output=True)
    return result.returncode == 0


def report(out):
    status = {}
    for line in (out / "status.txt").read_text().splitlines():
        ident, result = line.split()
        status[ident] = result
    gone = set((out / "gone.txt").read_text().split())
    failures = 0
    waived = 0
    print(f"{'id':5} {'unit':16} {'kind':8} {'result':12} test")
    for row in rows():
        result = "line_gone" if row["id"] in gone else status.get(row["id"], "not_run")
        print(f"{row['id']:5} {row['unit']:16} {row['kind']:8} {result:12} {row['test']}")
        if result == "killed":
            continue
        if result == "survived" and row.get("waiver", "").startswith("Proved equivalent"):
            result = "equivalent" if prove_equivalent(out, row) else "proof_failed"
            print(f"{'':5} {'':16} {'':8} {result}")
            if result == "equivalent":
                continue
        elif result == "survived" and row.get("waiver"):
            waived += 1
            continue
        if result != "line_gone":
            failures += 1
    killed = sum(1 for r in status.values() if r == "killed")
    print(f"killed {killed}, waived {waived}, line gone {len(gone)}, "
          f"not killed {failures}")
    if waived > MAX_WAIVED:
        print(f"more than {MAX_WAIVED} waived survivors")
        failures += 1
    print(f"{killed} passed, {failures} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    action, folder = sys.argv[1], Path(sys.argv[2])
    sys.exit(prepare(folder) if action == "prepare" else report(folder))
