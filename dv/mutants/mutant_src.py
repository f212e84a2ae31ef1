#!/usr/bin/env python3
# ============================================================================
# mutant_src.py : write a mutated module copy for an equivalence proof
# ============================================================================

import argparse
import re
import sys

import draw


def main():
    ap = argparse.ArgumentParser(description="Apply one row of the mutation table to a copy of "
                                 "its RTL file and rename the module to <name>_mutant.")
    ap.add_argument("table", help="mutation table (mutants.tsv)")
    ap.add_argument("id", help="mutant id")
    ap.add_argument("source", help="the row's RTL file")
    ap.add_argument("out", help="mutated copy to write")
    args = ap.parse_args()

    rows = [r for r in draw.read_table(args.table) if r["id"] == args.id]
    if not rows:
        sys.exit(f"mutant_src: FAIL no row {args.id} in {args.table}")
    row = rows[0]
    with open(args.source) as f:
        lines = f.read().split("\n")

    # The line is found as run.py finds it, by its old text
    index = draw.locate(lines, row)
    if index is None:
        sys.exit(f"mutant_src: FAIL the line of {args.id} is gone from {args.source}")
    lines[index] = row["new"]

    text = "\n".join(lines)
    text, count = re.subn(r"^(\s*module\s+)([A-Za-z_]\w*)", r"\1\2_mutant", text, count=1,
                          flags=re.MULTILINE)
    if count != 1:
        sys.exit(f"mutant_src: FAIL no module header in {args.source}")
    with open(args.out, "w") as f:
        f.write(text)
    print(f"mutant_src: {args.id} applied at line {index + 1} of {args.source}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
