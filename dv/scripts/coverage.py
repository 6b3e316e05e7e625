#!/usr/bin/env python3
# ============================================================================
# coverage.py : merge test coverage data and check the targets
# ============================================================================

import argparse
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
LINE_TARGET = 90.0
BRANCH_TARGET = 90.0
HEADER = "# SystemC::Coverage-3"
POINT = re.compile(r"^C '(.*)' (\d+)$")


# ----------------------------------------------------------------------------
# Expected data files
# ----------------------------------------------------------------------------
def listed(path):
    if not path.is_file():
        return []
    words = []
    for line in path.read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            words.append(line.split())
    return words


def expected_files():
    files = set()
    for directory in sorted((ROOT / "dv/unit").iterdir()):
        if not directory.is_dir():
            continue
        seeds = [s for w in listed(directory / "seeds.txt") for s in w] or ["baseline"]
        variants = [""] + [w[0] for w in listed(directory / "variants.txt")]
        for variant in variants:
            build = directory.name + (f"_{variant}" if variant else "")
            for seed in seeds:
                files.add(ROOT / "build/unit" / build / "coverage" / f"{seed}.dat")
    for words in listed(ROOT / "dv/tests/top_cases.txt"):
        name = words[0].replace(":", ".").replace("/", "_")
        build = words[1] if len(words) > 1 else "small"
        seed = words[2] if len(words) > 2 else "baseline"
        files.add(ROOT / f"build/top_{build}/coverage/cases_{name}.{seed}.dat")
    # Any other run (the performance run) leaves a marker before it starts
    for marker in list(ROOT.glob("build/unit/*/coverage/*.run")) + \
            list(ROOT.glob("build/top_*/coverage/*.run")):
        files.add(marker.with_suffix(".dat"))
    return sorted(files)


# ----------------------------------------------------------------------------
# Data files
# ----------------------------------------------------------------------------
def parse_key(key):
    fields = {}
    for item in key.split("\x01"):
        if item:
            name, _, value = item.partition("\x02")
            fields[name] = value
    return fields


def read_points(path):
    text = path.read_text(errors="strict")
    lines = text.splitlines()
    if not lines or lines[0] != HEADER:
        raise ValueError("no coverage header")
    points = []
    for number, line in enumerate(lines[1:], start=2):
        match = POINT.match(line)
        if not match:
            raise ValueError(f"line {number} not parsed")
        points.append((parse_key(match.group(1)), int(match.group(2))))
    if not points:
        raise ValueError("no coverage points")
    return points


def line_set(text):
    lines = set()
    for part in filter(None, text.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


# ----------------------------------------------------------------------------
# Exclusions
# ----------------------------------------------------------------------------
def read_exclusions(path):
    exclusions = []
    waivers = {}
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        if not line.strip() or line.startswith("#"):
            continue
        words = line.split(None, 2)
        if words[0] == "cover":
            if len(words) < 3:
                raise ValueError(f"{path.name} line {number}: want cover POINT REASON")
            waivers[words[1]] = words[2]
            continue
        if len(words) < 3 or not re.fullmatch(r"\d+(-\d+)?", words[1]):
            raise ValueError(f"{path.name} line {number}: want FILE LINES REASON")
        first, _, last = words[1].partition("-")
        exclusions.append([words[0], int(first), int(last or first), words[2], 0])
    return exclusions, waivers


def excluded(exclusions, file, line):
    for entry in exclusions:
        if entry[0] == file and entry[1] <= line <= entry[2]:
            entry[4] += 1
            return True
    return False


# ----------------------------------------------------------------------------
# Figures
# ----------------------------------------------------------------------------
def in_scope(file):
    return file.startswith("rtl/") and not file.startswith("rtl/common/macro_models/")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="build/coverage")
    args = parser.parse_args()
    out = ROOT / args.out
    out.mkdir(parents=True, exist_ok=True)
    errors = []

    files = expected_files()
    for path in files:
        if not path.is_file():
            errors.append(f"missing coverage data: {path.relative_to(ROOT)}")
            continue
        try:
            read_points(path)
        except (OSError, UnicodeDecodeError, ValueError) as error:
            errors.append(f"unreadable coverage data: {path.relative_to(ROOT)} ({error})")
    if errors:
        for error in errors:
            print(error)
        print(f"coverage FAILED: {len(errors)} of {len(files)} data files missing or unreadable")
        return 1

    merged = out / "merged.dat"
    merged.unlink(missing_ok=True)
    result = subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(f) for f in files],
                            capture_output=True, text=True)
    if result.returncode != 0 or not merged.is_file():
        print(result.stdout + result.stderr)
        print("coverage FAILED: verilator_coverage did not merge the data")
        return 1
    points = read_points(merged)

    # Sum every point over instances
    code = defaultdict(int)
    user = defaultdict(int)
    for fields, count in points:
        page = fields.get("page", "").split("/")[0]
        file = fields.get("f", "")
        if page in ("v_user", "v_covergroup"):
            # Verilator names a module copy with other parameters <module>__C<n>
            module = re.sub(r"__C\w*$", "", fields.get("page", "").split("/", 1)[-1])
            name = fields.get("h", "") if page == "v_covergroup" else f"{module}.{fields.get('o', '')}"
            user[(file, name)] += count
        elif page in ("v_line", "v_branch") and in_scope(file):
            key = (file, int(fields["l"]), fields.get("n", ""), page, fields.get("o", ""),
                   fields.get("S", ""))
            code[key] += count

    try:
        exclusions, waivers = read_exclusions(ROOT / "dv/coverage/exclusions.txt")
    except (OSError, ValueError) as error:
        print(f"coverage FAILED: exclusions not read ({error})")
        return 1
    lines = defaultdict(dict)
    branches = defaultdict(lambda: [0, 0])
    missed = []
    for (file, line, _, page, kind, statements), count in sorted(code.items()):
        for number in line_set(statements):
            if not excluded(exclusions, file, number):
                lines[file][number] = lines[file].get(number, False) or count > 0
        if page == "v_branch" or kind != "block":
            if not excluded(exclusions, file, line):
                branches[file][0] += 1
                branches[file][1] += count > 0
                if count == 0:
                    missed.append(f"{file}:{line} branch {kind}")
    for file in sorted(lines):
        missed.extend(f"{file}:{number} line" for number, hit in sorted(lines[file].items()) if not hit)
    (out / "missed.txt").write_text("\n".join(sorted(missed)) + "\n")
    for entry in exclusions:
        if entry[4] == 0:
            errors.append(f"exclusion matches no coverage point: {entry[0]} {entry[1]}-{entry[2]}")

    # Report
    report = []
    total = [0, 0, 0, 0]
    report.append(f"{'File':44} {'Lines':>13} {'%':>6} {'Branches':>13} {'%':>6}")
    for file in sorted(set(lines) | set(branches)):
        hit = sum(lines[file].values())
        count = len(lines[file])
        taken, arms = branches[file][1], branches[file][0]
        total = [total[0] + hit, total[1] + count, total[2] + taken, total[3] + arms]
        report.append(f"{file:44} {hit:>6}/{count:<6} {100.0 * hit / max(count, 1):6.1f} "
                      f"{taken:>6}/{arms:<6} {100.0 * taken / max(arms, 1):6.1f}")
    line_pct = 100.0 * total[0] / max(total[1], 1)
    branch_pct = 100.0 * total[2] / max(total[3], 1)
    report.append(f"{'rtl/ (macro models excluded)':44} {total[0]:>6}/{total[1]:<6} {line_pct:6.1f} "
                  f"{total[2]:>6}/{total[3]:<6} {branch_pct:6.1f}")
    report.append("")
    report.append(f"{'Cover point':60} {'Count':>10}")
    for (file, name), count in sorted(user.items(), key=lambda item: item[0][1]):
        if name in waivers:
            report.append(f"{name:60} {count:>10}  waived: {waivers[name]}")
            if count != 0:
                errors.append(f"waived cover point was hit: {name}")
        else:
            report.append(f"{name:60} {count:>10}")
            if count == 0:
                errors.append(f"cover point never hit: {name} ({file})")
    for name in sorted(set(waivers) - {name for _, name in user}):
        errors.append(f"waived cover point not in the data: {name}")
    report.append("")
    report.append(f"{len(files)} data files merged, {len(exclusions)} line exclusions, "
                  f"{len(waivers)} cover point waivers")
    if total[1] == 0 or total[3] == 0:
        errors.append("no RTL line or branch points in the data")
    if not user:
        errors.append("no cover points in the data")
    if line_pct < LINE_TARGET:
        errors.append(f"line coverage {line_pct:.1f}% below {LINE_TARGET:.0f}%")
    if branch_pct < BRANCH_TARGET:
        errors.append(f"branch coverage {branch_pct:.1f}% below {BRANCH_TARGET:.0f}%")

    text = "\n".join(report + errors) + "\n"
    (out / "report.txt").write_text(text)
    print(text, end="")
    if errors:
        print(f"coverage FAILED: {len(errors)} problems, report {out.relative_to(ROOT)}/report.txt")
        return 1
    print(f"coverage passed, report {out.relative_to(ROOT)}/report.txt")
    return 0


if __name__ == "__main__":
    sys.exit(main())
