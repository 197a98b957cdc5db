#!/usr/bin/env python3
# Build and run RTL mutants

import argparse
import os
import re
import shlex
import shutil
import subprocess
import sys
import time

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), ".."))
TABLE = os.path.join(ROOT, os.environ.get("MUTANT_TABLE", "dv/tests/cases/mutants.tsv"))
UNIT_DIR = os.environ.get("MUTANT_UNIT_DIR", "rtl")
WORK = os.path.join(ROOT, os.environ.get("MUTANT_DIR", "build/mutants"))
RUNTIME_OBJECTS = ["verilated.o", "verilated_dpi.o", "verilated_timing.o", "verilated_threads.o"]
KILL_PATTERN = re.compile(r"TEST FAILED|Assertion failed|%Error: \S+\.sv:\d+")

BUILD_TIMEOUT = int(os.environ.get("MUTANT_BUILD_TIMEOUT", "900"))
TEST_TIMEOUT = int(os.environ.get("MUTANT_TIMEOUT", "300"))
PROOF_TIMEOUT = int(os.environ.get("MUTANT_PROOF_TIMEOUT", "300"))
PROOFS = os.path.join(ROOT, "dv/mutants")


def log(message):
    print(f"[mutants] {message}", flush=True)


def read_rows():
    columns = None
    rows = []
    with open(TABLE) as handle:
        for raw in handle:
            line = raw.rstrip("\n")
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.split("\t")
            if columns is None:
                columns = fields
                continue
            if len(fields) != len(columns):
                sys.exit(f"{os.path.basename(TABLE)}: cannot parse row: {line}")
            rows.append(dict(zip(columns, fields)))
    if columns is None:
        sys.exit(f"{os.path.basename(TABLE)}: no header row")
    return rows


def row_by_id(ident):
    for row in read_rows():
        if row["id"] == ident:
            return row
    sys.exit(f"no mutant {ident} in the table")


def testbench_args(testbench):
    """Verilator arguments of a testbench, exported by dv/mutants.mk."""
    value = os.environ.get("MUTANT_TB_" + testbench)
    if not value:
        sys.exit(f"testbench {testbench} is not defined in dv/mutants.mk")
    args = shlex.split(value)

    # Verilate only, so that make runs with one compile unit and reuses the runtime
    out = []
    skip = False
    for a in args:
        if skip:
            skip = False
            continue
        if a == "--build-jobs":
            skip = True
            continue
        if a == "--binary":
            out += ["--main", "--exe", "--timing"]
            continue
        out.append(a)

    # Warnings do not stop a mutant build, because lint is not the test here
    return out + ["-Wno-fatal"]


def binary_name(testbench):
    return "Vtb_top" if testbench.startswith("top_") else "Vtb"


def test_command(testbench, binary, test, seed):
    if testbench.startswith("top_"):
        return [binary, f"+test={test}", f"+seed={seed}"]
    return [binary, f"+TEST={test}", f"+SEED={seed}"]


def populate(folder, rtl_source):
    """Give a build folder its own copy of rtl/ and a link to dv/."""
    if os.path.exists(folder):
        shutil.rmtree(folder)
    os.makedirs(folder)
    shutil.copytree(rtl_source, os.path.join(folder, "rtl"))
    os.symlink(os.path.join(ROOT, "dv"), os.path.join(folder, "dv"))


def build(folder, testbench, reuse_from=None):
    """Verilate and compile a testbench in folder; return (ok, seconds)."""
    start = time.time()
    binary = binary_name(testbench)
    obj = os.path.join(folder, "obj")
    build_log = os.path.join(folder, "build.log")
    with open(build_log, "w") as out:
        cmd = ["verilator"] + testbench_args(testbench) + ["--Mdir", "obj", "-o", binary]
        out.write(" ".join(cmd) + "\n")
        out.flush()
        try:
            done = subprocess.run(cmd, cwd=folder, stdout=out, stderr=subprocess.STDOUT,
                                  timeout=BUILD_TIMEOUT)
        except subprocess.TimeoutExpired:
            return "timeout", time.time() - start
        if done.returncode != 0:
            return "error", time.time() - start

        # Take the runtime objects of the baseline, which no mutant changes
        makefile = [f for f in os.listdir(obj) if f.startswith("V") and f.endswith(".mk") and
                    not f.endswith("_classes.mk")]
        if len(makefile) != 1:
            return "error", time.time() - start
        make = ["make", "-C", "obj", "-f", makefile[0], "VM_PARALLEL_BUILDS=0"]
        if reuse_from:
            for name in RUNTIME_OBJECTS:
                source = os.path.join(reuse_from, "obj", name)
                if os.path.exists(source):
                    shutil.copy2(source, os.path.join(obj, name))
                    make += ["-o", name]
        try:
            done = subprocess.run(make, cwd=folder, stdout=out, stderr=subprocess.STDOUT,
                                  timeout=BUILD_TIMEOUT)
        except subprocess.TimeoutExpired:
            return "timeout", time.time() - start
    return ("ok" if done.returncode == 0 else "error"), time.time() - start


def run_test(folder, testbench, test, seed, name):
    """Run one test; return killed, passed, timeout or error with the log path."""
    binary = os.path.join("obj", binary_name(testbench))
    run_log = os.path.join(folder, f"{name}.log")
    with open(run_log, "w") as out:
        try:
            done = subprocess.run(test_command(testbench, binary, test, seed), cwd=folder,
                                  stdout=out, stderr=subprocess.STDOUT, timeout=TEST_TIMEOUT)
        except subprocess.TimeoutExpired:
            return "timeout", run_log
    with open(run_log, errors="replace") as handle:
        text = handle.read()
    if done.returncode == 0 and "TEST PASSED" in text:
        return "passed", run_log
    if done.returncode != 0 and KILL_PATTERN.search(text):
        return "killed", run_log
    return "error", run_log


def baseline_folder(testbench):
    return os.path.join(WORK, "base", testbench)


def cmd_testbenches(_args):
    """Testbenches that active rows name, one per line."""
    names = sorted({r["testbench"] for r in read_rows() if r["status"] != "removed"})
    print("\n".join(names))


def cmd_ids(_args):
    print("\n".join(r["id"] for r in read_rows() if r["status"] != "removed"))


def cmd_baseline(args):
    """Build a testbench on the unchanged RTL and pass every test the table runs on it."""
    testbench = args.name
    folder = baseline_folder(testbench)
    log(f"baseline {testbench}: build")
    populate(folder, os.path.join(ROOT, "rtl"))
    status, seconds = build(folder, testbench)
    log(f"baseline {testbench}: build {status} in {seconds:.0f} s")
    if status != "ok":
        sys.exit(1)
    failed = 0
    tests = sorted({(r["test"], r["seed"]) for r in read_rows()
                    if r["testbench"] == testbench and r["status"] != "removed"})
    for test, seed in tests:
        result, run_log = run_test(folder, testbench, test, seed, f"{test}-{seed}")
        log(f"baseline {testbench} {test} {seed}: {result}")
        if result == "passed":
            open(os.path.join(folder, f"{test}-{seed}.ok"), "w").close()
        else:
            failed += 1
    sys.exit(1 if failed else 0)


def apply_mutation(folder, row):
    """Replace the one line whose text is old_text; False if it is missing or repeated."""
    path = os.path.join(folder, UNIT_DIR, row["unit"] + ".sv")
    with open(path) as handle:
        lines = handle.read().split("\n")
    hits = [n for n, line in enumerate(lines) if line.strip() == row["old_text"]]
    if len(hits) != 1:
        return False
    n = hits[0]
    indent = lines[n][:len(lines[n]) - len(lines[n].lstrip())]
    lines[n] = indent + row["new_text"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return True


def accepted(row, result):
    """A row passes when its test kills the mutant, when it is waived and survives, or
    when its equivalence proof passes."""
    if result == "killed":
        return True
    if result == "survived":
        return row["status"] == "waived"
    return result == "equivalent" and row["status"] == "equivalent"


def prove_equivalent(row, gold, gate):
    """Run the row's eqy proof on an unchanged and a mutated copy; True only on a full proof."""
    ident = row["id"]
    config = os.path.join(PROOFS, f"{ident}.eqy")
    if not os.path.exists(config):
        return False, f"no proof {os.path.relpath(config, ROOT)}"

    # Give the proof its gold and gate links, which its read commands name
    proof = os.path.join(gate, "eqy")
    if os.path.exists(proof):
        shutil.rmtree(proof)
    os.makedirs(proof)
    os.symlink(os.path.abspath(gold), os.path.join(proof, "gold"))
    os.symlink(os.path.abspath(gate), os.path.join(proof, "gate"))
    shutil.copy2(config, proof)

    start = time.time()
    proof_log = os.path.join(proof, "eqy.log")
    with open(proof_log, "w") as out:
        try:
            done = subprocess.run(["eqy", "-f", f"{ident}.eqy", "-j", "1"], cwd=proof,
                                  stdout=out, stderr=subprocess.STDOUT, timeout=PROOF_TIMEOUT)
        except subprocess.TimeoutExpired:
            return False, f"eqy undecided after {PROOF_TIMEOUT} s"
        except FileNotFoundError:
            return False, "eqy not found"
    seconds = time.time() - start
    outcome = [f for f in ("PASS", "FAIL", "UNKNOWN", "ERROR", "TIMEOUT")
               if os.path.exists(os.path.join(proof, ident, f))]
    status = outcome[0] if len(outcome) == 1 else "no result"
    note = f"eqy {ident}.eqy {status} in {seconds:.0f} s"
    if status != "PASS":
        note += f", see {os.path.relpath(proof_log, ROOT)}"
    return done.returncode == 0 and status == "PASS", note


def cmd_run(args):
    """Apply one mutant to a copy of the RTL, build its test and run it."""
    row = row_by_id(args.name)
    ident = row["id"]
    folder = os.path.join(WORK, ident)
    result_file = os.path.join(WORK, f"{ident}.result")
    start = time.time()

    def finish(result, detail):
        seconds = time.time() - start
        with open(result_file, "w") as handle:
            handle.write(f"{ident}\t{result}\t{seconds:.0f}\t{detail}\n")
        log(f"{ident} {row['unit']} {row['operator']}: {result} in {seconds:.0f} s ({detail})")
        sys.exit(0 if accepted(row, result) else 1)

    if row["status"] == "removed":
        finish("removed", row["reason"])
    if os.path.exists(result_file):
        os.remove(result_file)

    testbench = row["testbench"]
    base = baseline_folder(testbench)
    if not os.path.exists(os.path.join(base, f"{row['test']}-{row['seed']}.ok")):
        finish("error", f"the test does not pass on the unchanged RTL ({testbench})")

    populate(folder, os.path.join(ROOT, "rtl"))
    if not apply_mutation(folder, row):
        finish("line gone", f"old text not found once in {row['unit']}.sv")
    status, seconds = build(folder, testbench, reuse_from=base)
    if status == "timeout":
        finish("timeout", f"build over {BUILD_TIMEOUT} s")
    if status != "ok":
        finish("no build", os.path.relpath(os.path.join(folder, "build.log"), ROOT))

    result, run_log = run_test(folder, testbench, row["test"], row["seed"], "test")
    detail = f"{testbench} {row['test']} {row['seed']}, build {seconds:.0f} s"
    if result == "passed" and row["status"] == "equivalent":
        log(f"{ident}: survived its test, proving equivalence")
        proved, note = prove_equivalent(row, base, folder)
        finish("equivalent" if proved else "unproved", f"{detail}, {note}")
    if result == "passed":
        finish("survived", detail)
    if result == "killed":
        with open(run_log, errors="replace") as handle:
            first = next((l.strip() for l in handle if KILL_PATTERN.search(l)), "")
        finish("killed", f"{detail}: {first[:160]}")
    finish(result, f"{detail}, see {os.path.relpath(run_log, ROOT)}")


def cmd_prove(args):
    """Run the equivalence proof of one row without its test."""
    row = row_by_id(args.name)
    ident = row["id"]
    folder = os.path.join(WORK, "proof", ident)
    gold = os.path.join(folder, "gold")
    gate = os.path.join(folder, "gate")
    log(f"{ident}: proving {row['unit']} with '{row['new_text']}'")
    populate(gold, os.path.join(ROOT, "rtl"))
    populate(gate, os.path.join(ROOT, "rtl"))
    if not apply_mutation(gate, row):
        log(f"{ident}: old text not found once in {row['unit']}.sv")
        sys.exit(1)
    proved, note = prove_equivalent(row, gold, gate)
    log(f"{ident}: {'equivalent' if proved else 'unproved'} ({note})")
    sys.exit(0 if proved else 1)


MAX_WAIVED = 2


def cmd_summary(_args):
    """Gather the results of every row and report the totals and the run time."""
    rows = read_rows()
    lines = []
    counts = {}
    bad = 0
    for row in rows:
        if row["status"] == "removed":
            continue
        path = os.path.join(WORK, f"{row['id']}.result")
        if os.path.exists(path):
            with open(path) as handle:
                fields = handle.read().rstrip("\n").split("\t")
        else:
            fields = [row["id"], "not run", "0", "no result file"]
        result = fields[1]
        counts[result] = counts.get(result, 0) + 1
        if not accepted(row, result):
            bad += 1
        note = f" ({row['status']}: {row['reason']})" if row["status"] != "active" else ""
        lines.append("\t".join(fields) + note)
    with open(os.path.join(WORK, "results.tsv"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    for line in lines:
        print("  " + line)
    # Time the run from its start to the last result
    start_file = os.path.join(WORK, "start")
    finished = [os.path.getmtime(os.path.join(WORK, f"{r['id']}.result")) for r in rows
                if os.path.exists(os.path.join(WORK, f"{r['id']}.result"))]
    elapsed = ""
    if os.path.exists(start_file) and finished:
        with open(start_file) as handle:
            elapsed = f", {max(finished) - float(handle.read().strip()):.0f} s in all"
    totals = ", ".join(f"{n} {k}" for k, n in sorted(counts.items()))
    log(f"{len(lines)} mutants: {totals}{elapsed}")

    # At most two survivors may rest on a waiver
    waived = [r["id"] for r in rows if r["status"] == "waived"]
    if len(waived) > MAX_WAIVED:
        log(f"{len(waived)} rows waived ({', '.join(waived)}), at most {MAX_WAIVED} allowed")
        bad += 1
    sys.exit(1 if bad else 0)


def main():
    parser = argparse.ArgumentParser(description="Build and run the RTL mutants of the table")
    parser.add_argument("command",
                        choices=["testbenches", "ids", "baseline", "run", "prove", "summary"])
    parser.add_argument("name", nargs="?",
                        help="testbench for baseline, mutant id for run and prove")
    args = parser.parse_args()
    {
        "testbenches": cmd_testbenches,
        "ids": cmd_ids,
        "baseline": cmd_baseline,
        "run": cmd_run,
        "prove": cmd_prove,
        "summary": cmd_summary,
    }[args.command](args)


if __name__ == "__main__":
    main()
