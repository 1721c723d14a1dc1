#!/usr/bin/env python3
"""Apply each mutant row to a copy of the tree and run its catching test there."""

import argparse
import concurrent.futures
import os
import shutil
import signal
import subprocess
import sys
import time

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
PROOFS = os.path.join(ROOT, "dv", "mutants", "eqy")
# Rows of the whole table that may stand waived
MAX_WAIVED = 2


def read_rows(path):
    rows = []
    with open(path, encoding="utf-8") as handle:
        for text in handle:
            if text.startswith("#") or not text.strip():
                continue
            fields = text.rstrip("\n").split("\t")
            if fields[0] == "id":
                continue
            if len(fields) != 7:
                sys.exit(f"run.py: row '{fields[0]}' of {path} has {len(fields)} columns, not 7")
            rows.append(dict(zip(["id", "file", "line", "old", "new", "test", "status"], fields)))
    return rows


def in_units(row, units):
    stem = os.path.splitext(os.path.basename(row["file"]))[0]
    short = stem[len("csw_"):] if stem.startswith("csw_") else stem
    for unit in units:
        unit = unit[len("csw_"):] if unit.startswith("csw_") else unit
        if short == unit or short.startswith(unit + "_"):
            return True
    return False


def copy_tree(target):
    if os.path.exists(target):
        shutil.rmtree(target)
    shutil.copytree(ROOT, target, symlinks=True,
                    ignore=shutil.ignore_patterns(".git", "build"))


def apply_row(row, tree):
    """Write the new text over the old one; False if the line is gone."""
    path = os.path.join(tree, row["file"])
    if not os.path.isfile(path):
        return False
    with open(path, encoding="utf-8") as handle:
        lines = handle.readlines()
    index = int(row["line"]) - 1
    if index >= len(lines):
        return False
    text = lines[index]
    code, marker, comment = text.rstrip("\n").partition("//")
    if code.strip() != row["old"]:
        return False
    indent = code[:len(code) - len(code.lstrip())]
    lines[index] = indent + row["new"] + (" " + marker + comment if marker else "") + "\n"
    with open(path, "w", encoding="utf-8") as handle:
        handle.writelines(lines)
    return True


def run(command, tree, log, timeout, env=None):
    """Exit status (None past the timeout) and CPU seconds of one command."""
    with open(log, "w", encoding="utf-8") as handle:
        process = subprocess.Popen(["bash", "-c", command], cwd=tree, stdout=handle,
                                   stderr=subprocess.STDOUT, start_new_session=True,
                                   env=dict(os.environ, **(env or {})))
        # Reaped here rather than by Popen, so that the CPU time of the
        # command and of every child it waited for comes back with it
        deadline = time.monotonic() + timeout
        timed_out = False
        while True:
            pid, status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                break
            if not timed_out and time.monotonic() > deadline:
                os.killpg(process.pid, signal.SIGKILL)
                timed_out = True
            time.sleep(0.2)
        process.returncode = os.waitstatus_to_exitcode(status)
        cpu = usage.ru_utime + usage.ru_stime
        return (None if timed_out else process.returncode), cpu


def passed_before(test, logs):
    """True when every unit test of a unit-test command passed in logs."""
    if not logs or not test.startswith("make unit-test"):
        return False
    listing = subprocess.run(["bash", "-c", "make -s " + test[len("make "):]], cwd=ROOT,
                             env=dict(os.environ, UNIT_LIST_ONLY="1"), capture_output=True,
                             text=True, check=False)
    labels = listing.stdout.split()
    if listing.returncode != 0 or not labels:
        return False
    for label in labels:
        try:
            with open(os.path.join(logs, label + ".rc"), encoding="utf-8") as handle:
                if handle.read().strip() != "0":
                    return False
            with open(os.path.join(logs, label + ".log"), encoding="utf-8",
                      errors="replace") as handle:
                if f"TEST PASSED {label}\n" not in handle.read():
                    return False
        except OSError:
            return False
    return True


def baseline(test, name, work, timeout, logs=None):
    """True when the test passes on an unmutated copy, and its CPU seconds."""
    if passed_before(test, logs):
        print(f"run.py: '{test}' passed on this tree in {logs}, so its baseline is not run again")
        return True, 0.0
    tree = os.path.join(work, name)
    copy_tree(tree)
    status, cpu = run(test, tree, os.path.join(tree, "test.log"), timeout)
    print(f"run.py: baseline '{test}' took {cpu:.0f} CPU seconds")
    return status == 0, cpu


def judge(row, work, timeout):
    """The row's result and the CPU seconds of its compile check and test run."""
    tree = os.path.join(work, row["id"])
    copy_tree(tree)
    if not apply_row(row, tree):
        return "line gone", 0.0, 0.0

    # A mutant that does not compile is no kill. MIN8 elaborates every unit
    # but the multistage fabric, which the pooling build adds. The pooling
    # compile stays for rows outside the fabric too, because it elaborates the
    # branches for 32 ports and two VCs per class that MIN8 leaves out.
    status, compile_cpu = run("make -s compile-min8 compile-pooling", tree,
                              os.path.join(tree, "compile.log"), timeout)
    if status != 0:
        return ("no build" if status is not None else "time-out"), compile_cpu, 0.0

    # A wall-clock time-out is no kill, the testbench's own watchdog is one.
    # A unit test stops after the first of its builds with a failing test.
    status, test_cpu = run(row["test"], tree, os.path.join(tree, "test.log"), timeout,
                           {"UNIT_FAIL_FAST": "1"})
    if status is None:
        return "time-out", compile_cpu, test_cpu
    return ("survived" if status == 0 else "killed"), compile_cpu, test_cpu


def prove(row, work, timeout):
    """Run the row's equivalence proof; a missing or undecided proof fails."""
    if not any(os.path.isfile(os.path.join(PROOFS, row["id"] + ext)) for ext in (".sby", ".eqy")):
        return "no proof", 0.0
    log = os.path.join(work, row["id"] + ".proof.log")
    status, cpu = run(f"bash {PROOFS}/prove.sh {row['id']}", ROOT, log, timeout)
    if status is None:
        return "proof time-out", cpu
    return ("proved" if status == 0 else "not proved"), cpu


def verdict(row, result, proof):
    """The row's standing: killed, proved, waived, or a reason it is not accepted."""
    claimed = row["status"]
    if claimed.startswith("equivalent"):
        if result == "killed":
            return "killed, against its equivalence proof"
        return "proved" if proof == "proved" and result == "survived" else f"{result}, {proof}"
    if result == "killed":
        return "killed"
    if claimed.startswith("waived") and result == "survived":
        return "waived"
    return result


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--units", default="", help="units whose rows run, blank for all")
    parser.add_argument("--ids", default="", help="row ids to run, blank for all")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=900, help="seconds a step may take")
    parser.add_argument("--work", default="build/mutants")
    parser.add_argument("--unit-logs", default="",
                        help="logs of a unit-test run on this same tree, whose passes stand "
                             "for the baselines of unit-test commands")
    args = parser.parse_args()

    table = read_rows(args.table)
    rows = table
    units = args.units.split()
    ids = args.ids.replace(",", " ").split()
    if units:
        rows = [row for row in rows if in_units(row, units)]
    if ids:
        rows = [row for row in rows if row["id"] in ids]
    if not rows:
        sys.exit("run.py: no row of the table matches the units or ids given")

    work = os.path.abspath(args.work)
    os.makedirs(work, exist_ok=True)

    # Every catching test must pass on the tree as it is, or its rows say nothing
    tests = sorted({row["test"] for row in rows})
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        baselines = list(pool.map(lambda pair: baseline(pair[1], f"baseline{pair[0]}", work,
                                                        args.timeout, args.unit_logs),
                                  enumerate(tests)))
    failing = [test for test, (ok, _) in zip(tests, baselines) if not ok]
    for test in failing:
        print(f"run.py: '{test}' does not pass on the unmutated tree")
    if failing:
        sys.exit(1)

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        judged = list(pool.map(lambda row: judge(row, work, args.timeout), rows))
        proved = list(pool.map(lambda row: prove(row, work, args.timeout)
                               if row["status"].startswith("equivalent") else ("", 0.0), rows))
    results = [result for result, _, _ in judged]
    proofs = [proof for proof, _ in proved]

    verdicts = [verdict(row, result, proof) for row, result, proof in zip(rows, results, proofs)]
    accepted = ("killed", "proved", "waived")
    print("row\tresult\tline\ttest\tCPU seconds of compile check, test, proof")
    with open(os.path.join(work, "results.tsv"), "w", encoding="utf-8") as handle:
        for row, (result, compile_cpu, test_cpu), (proof, proof_cpu), standing in zip(
                rows, judged, proved, verdicts):
            note = "" if standing in accepted else "  (not accepted)"
            shown = result + (f", {proof}" if proof else "")
            print(f"{row['id']}\t{shown}\t{row['file']}:{row['line']}\t{row['test']}\t"
                  f"{compile_cpu:.0f} {test_cpu:.0f} {proof_cpu:.0f}{note}")
            handle.write(f"{row['id']}\t{standing}\n")
    totals = [sum(cpu for _, cpu in baselines), sum(cpu for _, cpu, _ in judged),
              sum(cpu for _, _, cpu in judged), sum(cpu for _, cpu in proved)]
    print(f"mutants: {sum(totals):.0f} CPU seconds in steps: baselines {totals[0]:.0f}, "
          f"compile checks {totals[1]:.0f}, mutant runs {totals[2]:.0f}, proofs {totals[3]:.0f}")

    # The waiver limit holds for the whole table, whichever rows ran
    waived_rows = [row["id"] for row in table if row["status"].startswith("waived")]
    groups = {name: [row["id"] for row, standing in zip(rows, verdicts) if standing == name]
              for name in accepted}
    others = [row["id"] for row, standing in zip(rows, verdicts) if standing not in accepted]
    print(f"mutants: {len(rows)} of {len(table)} rows of the table run: "
          f"{len(groups['killed'])} killed, "
          f"{len(groups['proved'])} proved equivalent ({' '.join(groups['proved']) or 'none'}), "
          f"{len(groups['waived'])} waived ({' '.join(groups['waived']) or 'none'}), "
          f"{len(others)} not accepted ({' '.join(others) or 'none'})")
    failed = bool(others)
    if len(waived_rows) > MAX_WAIVED:
        print(f"mutants: the table waives {len(waived_rows)} rows ({' '.join(waived_rows)}), "
              f"more than the {MAX_WAIVED} allowed")
        failed = True
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
