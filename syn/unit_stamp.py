#!/usr/bin/env python3
"""Stamps of the units of a bottom-up synthesis run.

A unit's stamp is a SHA-256 over the files it can read (the packages, the
include directory and every module file its own file reaches by name,
transitively) and the flow setup, so that an RTL change re-synthesizes only
the units whose hierarchy it touches. A file is taken as reaching a module
when the module's name occurs in its code (comments removed) as a word,
which can only add files.

Usage: unit_stamp.py RTL_DIR SETUP_FILE... -- UNIT...
Prints one line "unit NAME STAMP" per unit.
"""

import hashlib
import re
import sys
from pathlib import Path

MODULE = re.compile(r"^\s*module\s+(\w+)", re.MULTILINE)
WORD = re.compile(r"\b\w+\b")
COMMENT = re.compile(r"//[^\n]*|/\*.*?\*/", re.DOTALL)


def main(argv):
    if "--" not in argv or len(argv) < 4:
        sys.exit(__doc__.strip())
    split = argv.index("--")
    rtl = Path(argv[1])
    setup, units = argv[2:split], argv[split + 1:]

    files = sorted(p for p in rtl.rglob("*") if p.is_file())
    text = {p: p.read_text() for p in files}
    owner = {}
    for path in files:
        for name in MODULE.findall(text[path]):
            if name in owner:
                sys.exit(f"unit_stamp: module {name} in {owner[name]} and {path}")
            owner[name] = path
    always = [p for p in files if p.parent.name in ("pkg", "include")]
    reaches = {}
    for path in files:
        words = set(WORD.findall(COMMENT.sub(" ", text[path])))
        reaches[path] = {owner[word] for word in words if word in owner}

    common = hashlib.sha256()
    for item in setup:
        # A setup file by its content, anything else (the defines) as given
        common.update(Path(item).read_bytes() if Path(item).is_file() else item.encode())
        common.update(b"\0")

    for unit in units:
        if unit not in owner:
            sys.exit(f"unit_stamp: no file defines module {unit}")
        reached, todo = set(always), [owner[unit]]
        if owner[unit] in reached:
            sys.exit(f"unit_stamp: {unit} is in a package or include file")
        while todo:
            path = todo.pop()
            if path in reached:
                continue
            reached.add(path)
            todo.extend(reaches[path] - reached)
        digest = hashlib.sha256(common.digest())
        for path in sorted(reached):
            digest.update(str(path.relative_to(rtl)).encode() + b"\0")
            digest.update(hashlib.sha256(path.read_bytes()).digest())
        print(f"unit {unit} {digest.hexdigest()}")


if __name__ == "__main__":
    main(sys.argv)
