#!/usr/bin/env python3
"""Layout summary: one line per block, or the reST table of all lines."""

import argparse
import pathlib
import sys

SLACK_KEYS = [f"{check} {corner}" for corner in ("WC", "BC")
              for check in ("setup", "hold", "recovery", "removal")]
# Ports without a minimum or maximum delay, and endpoints that no check times
GAP_KEYS = ["inputs without delay", "outputs without delay", "unconstrained endpoints"]
COUNT_KEYS = ["unrouted", "drc"] + GAP_KEYS
HEADINGS = ["Module", "Parameters", "Cells", "Unrouted", "DRC"] + \
    [key[0].upper() + key[1:] for key in GAP_KEYS + SLACK_KEYS] + ["Equivalence", "Verdict", "RTL"]
FIELDS = 3 + len(COUNT_KEYS) + len(SLACK_KEYS) + 3


def read_words(path, problems):
    values = {}
    if path.is_file():
        for line in path.read_text().splitlines():
            words = line.split()
            if len(words) >= 2:
                values[" ".join(words[:-1])] = words[-1]
            elif words:
                problems.append(f"unparsed {path.name} line")
    return values


def slack(routed, key):
    try:
        return float(routed[key])
    except (KeyError, ValueError):
        return None


def block_line(args):
    problems = []
    synth = read_words(args.synth, problems)
    routed = read_words(args.routed, problems)

    # A missing figure is a failure, never a pass
    if args.flow_status != 0:
        problems.append(f"flow exit {args.flow_status}")
    if "cells" not in synth:
        problems.append("no cells")
    for key in COUNT_KEYS + SLACK_KEYS:
        if key not in routed:
            problems.append(f"no {key}")
    for key in COUNT_KEYS:
        if key not in routed:
            continue
        if not routed[key].isdigit():
            problems.append(f"unparsed {key}")
        elif routed[key] != "0":
            problems.append({"unrouted": "unrouted nets", "drc": "DRC markers"}.get(key, key))
    # A block with no register that has a clear or set pin has no recovery
    # or removal check, and its report says none
    for key in SLACK_KEYS:
        if key not in routed:
            continue
        if routed[key] == "none" and key.split()[0] in ("recovery", "removal"):
            continue
        if slack(routed, key) is None:
            problems.append(f"unparsed {key}")
        elif slack(routed, key) < 0:
            problems.append(f"{key} slack")
    if args.equiv != "equal":
        problems.append(f"equivalence {args.equiv}")

    fields = [
        args.block,
        args.params.replace(" ", ",") or "-",
        synth.get("cells", "?"),
    ]
    fields += [routed.get(key, "?") for key in COUNT_KEYS]
    fields += [routed.get(key, "?") for key in SLACK_KEYS]
    fields.append(args.equiv.replace(" ", "_"))
    fields.append(args.rtl_commit)
    if problems:
        fields.append("(" + "; ".join(problems).replace(" ", "_") + ")")
    fields.append("fail" if problems else "pass")
    print(" ".join(fields))


def number(text, unit=""):
    if text == "none":
        return "none"
    try:
        value = float(text)
    except ValueError:
        return "not reached"
    if unit:
        return f"{value:+,.0f} {unit}"
    return f"{value:,.0f}"


# Lines of the summary as a list-table for doc/flow.rst
def table(args):
    rows = []
    for line in args.summary.read_text().splitlines():
        words = line.split()
        if len(words) not in (FIELDS, FIELDS + 1):
            sys.exit(f"error: unparsed summary line: {line}")
        block, params, cells = words[:3]
        counts = words[3:3 + len(COUNT_KEYS)]
        slacks = words[3 + len(COUNT_KEYS):3 + len(COUNT_KEYS) + len(SLACK_KEYS)]
        equiv = words[3 + len(COUNT_KEYS) + len(SLACK_KEYS)]
        commit, verdict = words[4 + len(COUNT_KEYS) + len(SLACK_KEYS)], words[-1]
        rows.append([
            f"``{block}``",
            "coherent" if params == "-" else params.replace(",", ", "),
            number(cells),
            *[number(count) for count in counts],
            *[number(slack, "ps") for slack in slacks],
            {"equal": "proved", "not_run": "not run"}.get(equiv, equiv.replace("_", " ")),
            verdict,
            commit,
        ])
    print(".. list-table:: ``make pnr-<module>``, 2.5 ns, WC and BC corners")
    print("   :header-rows: 1")
    print()
    for row in [HEADINGS] + rows:
        print(f"   * - {row[0]}")
        for cell in row[1:]:
            print(f"     - {cell}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", type=pathlib.Path, dest="summary",
                        help="print the summary file as a reST table")
    parser.add_argument("--block")
    parser.add_argument("--params", default="")
    parser.add_argument("--synth", type=pathlib.Path)
    parser.add_argument("--routed", type=pathlib.Path)
    parser.add_argument("--flow-status", type=int)
    parser.add_argument("--equiv")
    parser.add_argument("--rtl-commit", default="-")
    args = parser.parse_args()

    if args.summary:
        table(args)
        return
    for name in ["block", "synth", "routed", "flow_status", "equiv"]:
        if getattr(args, name) is None:
            parser.error(f"--{name.replace('_', '-')} is needed for a block line")
    block_line(args)


if __name__ == "__main__":
    main()
