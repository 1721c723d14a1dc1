#!/usr/bin/env python3
"""One line of the layout summary for a block, ending in pass or fail."""

import argparse
import pathlib


def read_words(path):
    values = {}
    if path.is_file():
        for line in path.read_text().splitlines():
            words = line.split()
            if len(words) >= 2:
                values[" ".join(words[:-1])] = words[-1]
    return values


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--block", required=True)
    parser.add_argument("--params", default="")
    parser.add_argument("--synth", type=pathlib.Path, required=True)
    parser.add_argument("--routed", type=pathlib.Path, required=True)
    parser.add_argument("--flow-status", type=int, required=True)
    parser.add_argument("--equiv", required=True)
    parser.add_argument("--rtl-commit", default="-")
    args = parser.parse_args()

    synth = read_words(args.synth)
    routed = read_words(args.routed)
    slack_keys = ["setup WC", "hold WC", "setup BC", "hold BC"]
    problems = []

    # A missing figure is a failure, never a pass
    if args.flow_status != 0:
        problems.append(f"flow exit {args.flow_status}")
    for key in ["unrouted", "drc"] + slack_keys:
        if key not in routed:
            problems.append(f"no {key}")
    if routed.get("unrouted", "0") != "0":
        problems.append("unrouted nets")
    if routed.get("drc", "0") != "0":
        problems.append("DRC markers")
    for key in slack_keys:
        if key in routed and float(routed[key]) < 0:
            problems.append(f"{key} slack")
    if args.equiv != "equal":
        problems.append(f"equivalence {args.equiv}")

    fields = [
        args.block,
        args.params.replace(" ", ",") or "-",
        synth.get("cells", "?"),
        routed.get("unrouted", "?"),
        routed.get("drc", "?"),
    ]
    fields += [routed.get(key, "?") for key in slack_keys]
    fields.append(args.equiv.replace(" ", "_"))
    fields.append(args.rtl_commit)
    if problems:
        fields.append("(" + "; ".join(problems) + ")")
    fields.append("fail" if problems else "pass")
    print(" ".join(fields))


if __name__ == "__main__":
    main()
