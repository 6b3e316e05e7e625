#!/usr/bin/env python3
# ============================================================================
# apply.py : prepare mutant copies and report the mutation run
# ============================================================================

import csv
import os
import shutil
import signal
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).with_name("mutants.csv")
MAX_WAIVED = 2
EQY_PREFIX = "Proved equivalent by eqy"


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


EQY_TIMEOUT = 900

# Gold is the module as committed and gate its mutated copy, both read with
# the include folders of the row's unit test. One partition keeps eqy to a
# single Yosys run, in place of one for each matched net.
EQY_CONFIG = """
[gold]
read_verilog {includes} {gold}
prep -top {module}

[gate]
read_verilog {includes} {gate}
prep -top {module}

[partition *]
merge *

[strategy sat]
use sat
depth 10
"""


def prove_equivalent(out, row):
    """Return eqy's verdict on the row's module against its mutated copy."""
    module = Path(row["file"]).stem
    file_list = ROOT / "dv" / "unit" / row["test"] / "files.f"
    includes = " ".join("-I" + str(ROOT / line.strip()[len("+incdir+"):])
                        for line in file_list.read_text().splitlines()
                        if line.strip().startswith("+incdir+"))
    out = out.resolve()
    config = out / f"{row['id']}.eqy"
    config.write_text(EQY_CONFIG.format(
        includes=includes, module=module, gold=ROOT / row["file"],
        gate=out / row["id"] / row["file"]))
    workdir = out / f"{row['id']}_eqy"
    # eqy runs its Yosys jobs through make, so a time-out ends the whole group
    try:
        process = subprocess.Popen(["eqy", "-f", "-d", str(workdir), str(config)],
                                   cwd=out, stdout=subprocess.PIPE,
                                   stderr=subprocess.STDOUT, text=True,
                                   start_new_session=True)
    except FileNotFoundError:
        return "eqy_missing"
    try:
        output, _ = process.communicate(timeout=EQY_TIMEOUT)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.communicate()
        return "eqy_timeout"
    (out / f"{row['id']}_eqy.log").write_text(output)
    if (process.returncode == 0 and (workdir / "PASS").is_file()
            and "DONE (PASS, rc=0)" in output):
        return "equivalent"
    for status in ("FAIL", "UNKNOWN", "TIMEOUT", "ERROR"):
        if (workdir / status).is_file():
            return "eqy_" + status.lower()
    return "eqy_error"


def report(out):
    status = {}
    for line in (out / "status.txt").read_text().splitlines():
        ident, result = line.split()
        status[ident] = result
    gone = set((out / "gone.txt").read_text().split())
    table = rows()
    counts = dict.fromkeys(("killed", "equivalent", "waived", "survived",
                            "build_error", "not_proved", "line_gone"), 0)
    print(f"{'id':5} {'unit':16} {'kind':8} {'result':12} test")
    for row in table:
        result = "line_gone" if row["id"] in gone else status.get(row["id"], "not_run")
        print(f"{row['id']:5} {row['unit']:16} {row['kind']:8} {result:12} {row['test']}")
        waiver = row.get("waiver", "")
        if result == "survived" and waiver.startswith(EQY_PREFIX):
            result = prove_equivalent(out, row)
            print(f"{'':5} {'':16} {'':8} {result}")
            if result != "equivalent":
                result = "not_proved"
        elif result == "survived" and waiver:
            result = "waived"
        counts[result] = counts.get(result, 0) + 1
    print(", ".join(f"{name.replace('_', ' ')} {count}" for name, count in counts.items()))
    failures = sum(count for name, count in counts.items()
                   if name not in ("killed", "equivalent", "waived", "line_gone"))
    waivers = sum(1 for row in table
                  if row.get("waiver") and not row["waiver"].startswith(EQY_PREFIX))
    if waivers > MAX_WAIVED:
        print(f"{waivers} rows waived, more than {MAX_WAIVED}")
        failures += 1
    print(f"{counts['killed'] + counts['equivalent']} passed, {failures} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    action, folder = sys.argv[1], Path(sys.argv[2])
    sys.exit(prepare(folder) if action == "prepare" else report(folder))
