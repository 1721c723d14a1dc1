#!/usr/bin/env python3
"""Draw mutant lines from RTL units and add them to the mutant table."""

import argparse
import hashlib
import os
import re
import subprocess
import sys
import tempfile

HEADER = [
    "# Deliberate test bugs. Each row is a one-line fault that run.py applies to a",
    "# copy of the tree under build/mutants/, never to the product. Rows are only",
    "# added by later draws; a row leaves only if it does not build or its line is gone.",
]
COLUMNS = ["id", "file", "line", "old", "new", "test", "status"]

SKIP_LINE = re.compile(
    r"^\s*(//|`|import\b|module\b|endmodule\b|package\b|endpackage\b|"
    r"input\b|output\b|inout\b|parameter\b|localparam\b|typedef\b|function\b|"
    r"endfunction\b|genvar\b|for\b|\)|#\()"
)
RESET_TEST = re.compile(r"\bif\s*\(\s*!\s*rst_n")
ASSERTION = re.compile(r"\b(assert|assume|cover|property)\b|\$(error|fatal|display|warning)|CSW_")
BLOCK_START = re.compile(r"\balways_(ff|comb)\b")
CONTROL = re.compile(r"\b(if|case|casez|unique|priority)\b|==|!=|\bstate")
RESET_VALUE = re.compile(r"<=\s*(?:'0|'1|1'b0|1'b1)\s*;")


def outside_brackets(text, index):
    depth = 0
    for char in text[:index]:
        if char == "[":
            depth += 1
        elif char == "]":
            depth -= 1
    return depth == 0


def paren_depth(text, index):
    return text[:index].count("(") - text[:index].count(")")


def replace_at(text, index, old, new):
    return text[:index] + new + text[index + len(old):]


def operator_sites(code, pattern, old, new, need_parens=False):
    """Yield (index, mutated code) for each place where pattern matches."""
    for match in re.finditer(pattern, code):
        index = match.start()
        if not outside_brackets(code, index):
            continue
        if need_parens and paren_depth(code, index) <= 0:
            continue
        yield replace_at(code, index, old, new)


def mutations(code, in_always_ff):
    """Every fault that the fixed operator list gives for one line, in list order."""
    found = []

    # Comparisons
    found += [("== to !=", m) for m in operator_sites(code, r"(?<![=!<>])==(?!=)", "==", "!=")]
    found += [("!= to ==", m) for m in operator_sites(code, r"!=(?!=)", "!=", "==")]
    found += [("< to <=", m) for m in operator_sites(code, r"(?<![<\-])<(?![<=])", "<", "<=")]
    found += [("<= to <", m)
              for m in operator_sites(code, r"(?<![<>=!])<=", "<=", "<", need_parens=True)]
    found += [("> to >=", m) for m in operator_sites(code, r"(?<![\->=|])>(?![>=])", ">", ">=")]
    found += [(">= to >", m) for m in operator_sites(code, r"(?<![>])>=", ">=", ">")]

    # Logic
    found += [("&& to ||", m) for m in operator_sites(code, r"&&", "&&", "||")]
    found += [("|| to &&", m) for m in operator_sites(code, r"\|\|", "||", "&&")]
    found += [("& to |", m) for m in operator_sites(code, r"(?<![&~])&(?!&)", "&", "|")]
    found += [("| to &", m) for m in operator_sites(code, r"(?<![|~])\|(?![|\-=])", "|", "&")]

    # Arithmetic
    found += [("+ to -", m) for m in operator_sites(code, r"(?<![+])\+(?![+:])", "+", "-")]
    found += [("- to +", m) for m in operator_sites(code, r"(?<![\-'])-(?![\->:])", "-", "+")]

    # Constant off by one
    for match in re.finditer(r"\b(\d+)'d(\d+)\b|(?<!['\w])(\d+)(?![\w'.])", code):
        if not outside_brackets(code, match.start()):
            continue
        if match.group(1):
            text = f"{match.group(1)}'d{int(match.group(2)) + 1}"
        else:
            text = str(int(match.group(3)) + 1)
        found.append(("constant off by one", code[:match.start()] + text + code[match.end():]))

    # Condition negated
    match = re.search(r"\bif\s*\(", code)
    if match:
        start = match.end()
        depth = 1
        for index in range(start, len(code)):
            depth += {"(": 1, ")": -1}.get(code[index], 0)
            if depth == 0:
                condition = code[start:index]
                found.append(("condition negated",
                              code[:start] + "!(" + condition + ")" + code[index:]))
                break

    # Reset value flipped
    if in_always_ff:
        flip = {"'0": "'1", "'1": "'0", "1'b0": "1'b1", "1'b1": "1'b0"}
        match = RESET_VALUE.search(code)
        if match:
            value = re.search(r"'0|'1|1'b0|1'b1", code[match.start():]).group(0)
            index = code.index(value, match.start())
            found.append(("reset value flipped", replace_at(code, index, value, flip[value])))

    return found


def scan(path):
    """Candidate lines of one file: (line number, text, control, in always_ff)."""
    rows = []
    depth = 0
    in_block = False
    block_ff = False
    skip_parens = 0
    in_type = False
    in_property = False
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, start=1):
            code = text.split("//")[0].rstrip()

            # Assertions and type declarations that span several lines
            if in_property or re.match(r"\s*(property|sequence)\b", code):
                in_property = not re.match(r"\s*end(property|sequence)\b", code)
                continue
            if skip_parens > 0 or ASSERTION.search(code):
                skip_parens = max(0, skip_parens + code.count("(") - code.count(")"))
                continue
            if in_type or re.match(r"\s*typedef\b", code):
                in_type = "}" not in code and (in_type or "{" in code)
                continue
            starts = BLOCK_START.search(code)
            if starts and not in_block:
                in_block = True
                block_ff = starts.group(1) == "ff"
                depth = 0
            words = re.findall(r"\b(begin|end|case|casez|endcase)\b", code)
            if in_block:
                depth += sum(1 for word in words if word in ("begin", "case", "casez"))
                depth -= sum(1 for word in words if word in ("end", "endcase"))
            # A test outside a process is a generate condition on parameters
            generate = not in_block and re.search(r"\b(if|case)\b", code)
            if (code.strip() and not SKIP_LINE.match(code) and not RESET_TEST.search(code)
                    and not generate):
                control = in_block and bool(CONTROL.search(code) or
                                            (block_ff and RESET_VALUE.search(code)))
                if mutations(code, in_block and block_ff):
                    rows.append((number, code.strip(), control, in_block and block_ff))
            if in_block and depth <= 0 and not starts:
                in_block = False
            elif in_block and starts and depth <= 0 and code.rstrip().endswith(";"):
                in_block = False
    return rows


def random_source(seed, directory):
    """A fixed stream of bytes for shuf, made from the seed."""
    path = os.path.join(directory, "random-source")
    with open(path, "wb") as handle:
        for counter in range(1 << 12):
            handle.write(hashlib.sha256(f"{seed}:{counter}".encode()).digest())
    return path


def shuffle(items, source):
    """Order items with shuf and the fixed random source."""
    if not items:
        return []
    text = "\n".join(str(index) for index in range(len(items))) + "\n"
    result = subprocess.run(["shuf", f"--random-source={source}"], input=text,
                            capture_output=True, text=True, check=True)
    return [items[int(line)] for line in result.stdout.split()]


def unit_test_name(path, unit_dir):
    """The unit testbench folder that covers this file, if any."""
    stem = os.path.splitext(os.path.basename(path))[0]
    stem = stem[len("csw_"):] if stem.startswith("csw_") else stem
    if not os.path.isdir(unit_dir):
        return None
    names = sorted((name for name in os.listdir(unit_dir)
                    if os.path.isdir(os.path.join(unit_dir, name))), key=len, reverse=True)
    for name in names:
        if stem == name or stem.startswith(name + "_"):
            return name
    return None


def read_table(path):
    rows = []
    if os.path.exists(path):
        with open(path, encoding="utf-8") as handle:
            for text in handle:
                if text.startswith("#") or not text.strip():
                    continue
                fields = text.rstrip("\n").split("\t")
                if fields[0] != "id":
                    rows.append(fields)
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("files", nargs="+", help="RTL files of the units to draw from")
    parser.add_argument("--count", type=int, default=30, help="rows to add")
    parser.add_argument("--seed", default="cochineal", help="seed of the random source")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--unit-dir", default="dv/unit")
    parser.add_argument("--unit-test", default="make unit-test UNIT={unit}",
                        help="command of a unit test; {unit} is the testbench folder")
    parser.add_argument("--top-test", required=True,
                        help="command of the top-level test for units without a testbench")
    args = parser.parse_args()

    existing = read_table(args.table)
    taken = {(row[1], row[2]) for row in existing}
    next_id = 1 + max((int(row[0][1:]) for row in existing), default=0)

    control = []
    other = []
    for path in args.files:
        for number, code, is_control, in_ff in scan(path):
            if (path, str(number)) in taken:
                continue
            (control if is_control else other).append((path, number, code, in_ff))

    with tempfile.TemporaryDirectory() as directory:
        source = random_source(args.seed, directory)
        control = shuffle(control, source)
        other = shuffle(other, source)

    half = args.count // 2
    drawn = control[:half] + other[:args.count - half]
    if len(drawn) < args.count:
        drawn += (control[half:] + other[args.count - half:])[:args.count - len(drawn)]
    if len(drawn) < args.count:
        sys.exit(f"draw.py: only {len(drawn)} candidate lines for {args.count} rows")

    new_rows = []
    for path, number, code, in_ff in drawn:
        faults = mutations(code, in_ff)
        digest = hashlib.sha256(f"{args.seed}:{path}:{number}".encode()).digest()
        _, new_code = faults[digest[0] % len(faults)]
        unit = unit_test_name(path, args.unit_dir)
        test = args.unit_test.format(unit=unit) if unit else args.top_test
        new_rows.append([f"M{next_id:02d}", path, str(number), code, new_code, test, "not run"])
        next_id += 1

    with open(args.table, "w", encoding="utf-8") as handle:
        handle.write("\n".join(HEADER) + "\n")
        handle.write("\t".join(COLUMNS) + "\n")
        for row in existing + new_rows:
            handle.write("\t".join(row) + "\n")
    print(f"draw.py: added {len(new_rows)} rows to {args.table}")


if __name__ == "__main__":
    main()
