#!/usr/bin/env python3
"""Draw one-line RTL faults for the mutant table."""
import argparse
import os
import re
import subprocess
import sys

# Fixed list of operators: (name, pattern, replacement)
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("lt-to-le", r"(?<![<=!])<(?![<=])", "<="),
    ("gt-to-ge", r"(?<![>=-])>(?![>=])", ">="),
    ("inc-to-dec", r"\+ 1(?![0-9'])", "- 1"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?!=)", ""),
    ("drop-invert", r"~(?!\^)", ""),
    ("bitand-to-bitor", r"(?<![&])&(?![&=])", "|"),
    ("bitor-to-bitand", r"(?<![|])\|(?![|=])", "&"),
]

CONTROL_WORDS = re.compile(
    r"valid|ready|state|credit|grant|gnt|req|count|full|empty|head|tail|busy|"
    r"pending|hold|drain|idle|alloc|free|last|first|enable|stall|select|sel\b")
SKIP = re.compile(
    r"^\s*(//|assert|assume|cover|\$|`|localparam|parameter|typedef|import|module|input|output|"
    r"logic|for\s*\(|end|begin|case|default|function|return)|\bassert\b|property|\$error|rst_")


def candidates(path):
    rows = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            code = text.split("//")[0]
            if not code.strip() or SKIP.search(text) or "<=" not in code and "=" not in code \
                    and "if" not in code:
                continue
            ops = [op for op in OPERATORS if re.search(op[1], code)]
            if ops:
                rows.append((path, number, text.rstrip("\n"), ops,
                             bool(CONTROL_WORDS.search(code))))
    return rows


def shuf(items, seed):
    """Order items with coreutils shuf on a fixed random source."""
    source = f"/tmp/cld_mutant_seed_{seed}"
    with open(source, "wb") as handle:
        handle.write((str(seed) * 4096).encode())
    result = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(items),
                            capture_output=True, text=True, check=True)
    os.remove(source)
    return result.stdout.splitlines()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=2026)
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--first", type=int, default=1, help="number of the first new row")
    parser.add_argument("--tests", required=True, help="file: unit folder prefix, tab, test")
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()

    tests = [line.rstrip("\n").split("\t") for line in open(args.tests) if line.strip()
             and not line.startswith("#")]
    pool = [row for path in args.files for row in candidates(path)]
    keyed = {f"{row[0]}:{row[1]}": row for row in pool}
    order = shuf(sorted(keyed), args.seed)
    control = [keyed[key] for key in order if keyed[key][4]]
    data = [keyed[key] for key in order if not keyed[key][4]]
    picked = control[:args.count // 2] + data[:args.count - args.count // 2]

    print("id\tunit_file\tline\toperator\told\tnew\ttest\tkind")
    for index, (path, number, text, ops, is_control) in enumerate(picked, args.first):
        name, pattern, replacement = ops[int(shuf([str(i) for i in range(len(ops))],
                                                   args.seed + index)[0])]
        new = re.sub(pattern, replacement, text, count=1)
        test = next((t for prefix, t in tests if path.startswith(prefix)), "none")
        kind = "control" if is_control else "data"
        print(f"M{index:02d}\t{path}\t{number}\t{name}\t{text.strip()}\t{new.strip()}\t{test}\t{kind}")


if __name__ == "__main__":
    sys.exit(main())
