#!/usr/bin/env python3
"""Merge Verilator coverage data and check line, branch and cover-point figures"""

import argparse
import collections
import pathlib
import re
import subprocess
import sys

UNITS = ["regfile", "session_ctrl", "pattern_gen", "chain_if", "capture_seq", "compactor",
         "misr"]
COVER_LABEL = re.compile(r"^\s*(c_\w+)\s*:\s*$")
COVER_INSTANCE = re.compile(r"^u_\w+_cover$")


def read_expected(path):
    return [name for name in pathlib.Path(path).read_text().split() if name]


def find_lines(lines, text):
    """Return every line number where the lines of text, joined by \\n, start in a row"""
    wanted = text.split("\\n")
    return [index + 1 for index in range(len(lines) - len(wanted) + 1)
            if all(lines[index + n].strip() == part.strip() for n, part in enumerate(wanted))]


def read_exclusions(path):
    """Return {file: {line number or (line, arm): entry}} from the committed list"""
    excluded = collections.defaultdict(dict)
    errors = []
    for number, text in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        fields = text.split("\t")
        if len(fields) != 4 or not fields[3].strip():
            errors.append(f"{path}:{number}: needs file, kind, line text and reason")
            continue
        source, kind, line_text = (field.strip() for field in fields[:3])
        lines = pathlib.Path(source).read_text().splitlines()
        matches = find_lines(lines, line_text)
        if len(matches) != 1:
            errors.append(f"{path}:{number}: '{line_text}' found {len(matches)} times in {source}")
            continue
        first = matches[0]
        if kind == "lines":
            span = range(first, first + len(line_text.split("\\n")))
        elif kind == "function":
            last = next((n for n in range(first, len(lines) + 1)
                         if lines[n - 1].strip().startswith("endfunction")), first)
            span = range(first, last + 1)
        elif kind.startswith("arm:"):
            excluded[source][(first, kind[4:])] = f"{path}:{number}"
            continue
        else:
            errors.append(f"{path}:{number}: unknown kind {kind}")
            continue
        for line in span:
            excluded[source][line] = f"{path}:{number}"
    return excluded, errors


def read_info(path):
    """Return {file: (line hits, branch hits)} from lcov data"""
    files = {}
    current = None
    for text in pathlib.Path(path).read_text().splitlines():
        if text.startswith("SF:"):
            current = files.setdefault(text[3:], (collections.Counter(), collections.Counter()))
        elif text.startswith("DA:") and current:
            line, count = text[3:].split(",")[:2]
            current[0][int(line)] += int(count)
        elif text.startswith("BRDA:") and current:
            line, block, arm, count = text[5:].split(",")
            hits = 0 if count == "-" else int(count)
            current[1][(int(line), block, arm)] += hits
    return files


def read_user_points(path):
    """Return {cover point: hits} summed over every instance and build"""
    points = collections.Counter()
    for text in pathlib.Path(path).read_text(errors="replace").splitlines():
        if not text.startswith("C '"):
            continue
        body, count = text[3:].rsplit("' ", 1)
        fields = dict(item.split("\x02", 1) for item in body.split("\x01") if "\x02" in item)
        if fields.get("t") != "user":
            continue
        module = re.sub(r"__.*$", "", fields.get("page", "").split("/")[-1])
        parts = fields.get("h", "").split(".")
        tail = parts
        for index, part in enumerate(parts):
            if COVER_INSTANCE.match(part):
                tail = parts[index + 1:]
        points[f"{module}.{'.'.join(tail)}"] += int(count)
    return points


def declared_points(cover_files):
    labels = []
    for path in cover_files:
        module = pathlib.Path(path).stem
        for text in pathlib.Path(path).read_text().splitlines():
            match = COVER_LABEL.match(text)
            if match:
                labels.append((module, match.group(1)))
    return labels


def unit_name(source, units):
    stem = pathlib.Path(source).stem.removeprefix("rlb_")
    return stem if stem in units else f"{stem} (support)"


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", required=True)
    parser.add_argument("--expected", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--minimum", type=float, default=90.0)
    parser.add_argument("--covers", default="rtl/checkers")
    parser.add_argument("--rtl", default="rtl", help="folder of the block's units")
    parser.add_argument("--units", default=",".join(UNITS),
                        help="units that must have data, without the rlb_ prefix")
    args = parser.parse_args()
    units = [unit for unit in re.split(r"[,\s]+", args.units) if unit]
    rtl = args.rtl.rstrip("/")
    out = pathlib.Path(args.out)
    failures = []

    # Check that every expected run left its data
    data = pathlib.Path(args.data)
    expected = read_expected(args.expected)
    missing = [name for name in expected if not (data / f"{name}.dat").is_file()]
    present = sorted(data.glob("*.dat"))
    print(f"data files: {len(present)} present, {len(expected)} expected, {len(missing)} missing")
    for name in missing:
        print(f"  missing: {name}.dat")
    if missing or not present:
        failures.append("coverage data missing (a failed test, or binaries built with COVERAGE=0)")
        print("FAIL: " + "; ".join(failures))
        return 1

    # Merge with verilator_coverage and write lcov data
    merged = out / "merged.dat"
    info = out / "merged.info"
    print(f"merging {len(present)} data files")
    subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(p) for p in present],
                   check=True, stdout=subprocess.DEVNULL)
    subprocess.run(["verilator_coverage", "--write-info", str(info), str(merged)], check=True,
                   stdout=subprocess.DEVNULL)

    excluded, errors = read_exclusions(args.exclusions)
    failures += errors
    for error in errors:
        print(error)

    # Total lines and branches per unit of the block's folder, without its checkers
    files = {name: hits for name, hits in read_info(info).items()
             if pathlib.Path(name).parent == pathlib.Path(rtl)}
    rows = []
    unhit = []
    used = set()
    totals = [0, 0, 0, 0]
    for source in sorted(files, key=lambda name: (unit_name(name, units).endswith(")"), name)):
        lines, branches = files[source]
        skip = excluded.get(source, {})
        text = pathlib.Path(source).read_text().splitlines()
        line_total = line_hit = branch_total = branch_hit = 0
        for line, count in sorted(lines.items()):
            if line in skip:
                used.add((source, line))
                continue
            line_total += 1
            line_hit += count > 0
            if count == 0:
                unhit.append(f"line    {source}:{line}: {text[line - 1].strip()}")
        for (line, block, arm), count in sorted(branches.items()):
            if line in skip or (line, arm) in skip:
                used.add((source, line if line in skip else (line, arm)))
                continue
            branch_total += 1
            branch_hit += count > 0
            if count == 0:
                unhit.append(f"branch  {source}:{line} {arm}: {text[line - 1].strip()}")
        rows.append((unit_name(source, units), line_hit, line_total, branch_hit, branch_total))
        for index, value in enumerate((line_hit, line_total, branch_hit, branch_total)):
            totals[index] += value

    # Every unit must have data, and every exclusion must still remove a record
    for unit in units:
        if f"{rtl}/rlb_{unit}.sv" not in files:
            failures.append(f"no coverage data for {rtl}/rlb_{unit}.sv")
    entries = {entry for keys in excluded.values() for entry in keys.values()}
    for entry in sorted(entries - {excluded[source][key] for source, key in used}):
        failures.append(f"{entry}: the exclusion removes no coverage record")
    excluded_lines = sum(isinstance(key, int) for source, key in used)
    excluded_arms = len(used) - excluded_lines

    # Hit counts of the cover points
    points = read_user_points(merged)
    cover_files = sorted(pathlib.Path(args.covers).glob("rlb_*_cover.sv"))
    for module, label in declared_points(cover_files):
        if not any(key.startswith(f"{module}.") and key.split(".")[-1] == label for key in points):
            points[f"{module}.{label} (not built)"] += 0

    # Report
    report = [f"{'unit':<28} {'lines':>16} {'branches':>16}"]
    for name, line_hit, line_total, branch_hit, branch_total in rows:
        report.append(f"{name:<28} {line_hit:>5}/{line_total:<5} {percent(line_hit, line_total):5.1f}%"
                      f" {branch_hit:>5}/{branch_total:<5} {percent(branch_hit, branch_total):5.1f}%")
    line_percent = percent(totals[0], totals[1])
    branch_percent = percent(totals[2], totals[3])
    report.append(f"{'total':<28} {totals[0]:>5}/{totals[1]:<5} {line_percent:5.1f}%"
                  f" {totals[2]:>5}/{totals[3]:<5} {branch_percent:5.1f}%")
    report.append(f"excluded: {excluded_lines} lines and {excluded_arms} branch arms"
                  f" ({args.exclusions})")
    report.append("")
    report.append(f"{'cover point':<60} {'hits':>10}")
    for key in sorted(points):
        report.append(f"{key:<60} {points[key]:>10}")
    never = sorted(key for key, count in points.items() if count == 0)
    report.append(f"cover points: {len(points)}, never hit: {len(never)}")
    report.append("")
    report.append(f"unhit lines and branches: {len(unhit)} (listed in {out / 'unhit.txt'})")
    (out / "unhit.txt").write_text("\n".join(unhit) + "\n")
    (out / "report.txt").write_text("\n".join(report) + "\n")
    print("\n".join(report))

    if line_percent < args.minimum:
        failures.append(f"line coverage {line_percent:.1f}% below {args.minimum:.0f}%")
    if branch_percent < args.minimum:
        failures.append(f"branch coverage {branch_percent:.1f}% below {args.minimum:.0f}%")
    if never:
        failures.append(f"{len(never)} cover point(s) never hit")
    if failures:
        print("FAIL: " + "; ".join(failures))
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
