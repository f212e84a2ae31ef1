#!/usr/bin/env python3
# ============================================================================
# draw.py : draw mutant lines from the shipped RTL
# ============================================================================

import argparse
import hashlib
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
REMOVED = os.path.join(ROOT, "dv", "mutants", "removed.tsv")
WORK = os.path.join(ROOT, "build", "mutants", "draw")

SEED = "comfrey-scl mutants"
PER_CLASS = 15
UNIT_CAP = 5
UNIT_CLASS_CAP = 3

COLUMNS = ["id", "file", "line", "class", "operator", "old", "new", "test", "result", "waiver"]
REMOVABLE = {"no-build", "line-gone"}
HEADER = [
    "# Deliberate test bugs: one-line RTL faults, applied by run.py to copies",
    "# under build/mutants/<id>/ and never to the RTL itself. Drawn by draw.py.",
    "# result: killed, survived, no-build, timeout, line-gone (empty until run).",
    "# waiver: empty, or the reason a survivor is accepted (two at most).",
]

# ----------------------------------------------------------------------------
# Units and their tests
# ----------------------------------------------------------------------------

SOURCES = ["rtl/core/*.sv", "rtl/shell/*.sv", "rtl/common/*.sv"]

# Not drawn from: the top level, and the reset synchronizer, which no unit
# testbench instantiates.
EXCLUDED = {
    "rtl/shell/cfy_top.sv": "top level",
    "rtl/common/cfy_rst_sync.sv": "no unit test",
}

UNIT_OF = {
    "cfy_fifo": ("common", "unit_fifo_w8_d4"),
    "cfy_skid": ("common", "unit_skid_w8"),
    "cfy_rr_arb": ("common", "unit_rr_arb_n4"),
    "cfy_ram_1p": ("common", "unit_ram_1p"),
    "cfy_ram_1r1w": ("common", "unit_ram_1r1w"),
    "cfy_lane_ram": ("common", "unit_lane_ram_reg"),
    "cfy_regs": ("regs", "unit_regs"),
    "cfy_axi_rd": ("jobq", "unit_jobq"),
    "cfy_axi_wr": ("jobq", "unit_jobq"),
    "cfy_jobq": ("jobq", "unit_jobq"),
    "cfy_jobq_comb": ("jobq", "unit_jobq"),
    "cfy_jobq_desc": ("jobq", "unit_jobq"),
    "cfy_jobq_done": ("jobq", "unit_jobq"),
    "cfy_jobq_enc": ("jobq", "unit_jobq"),
    "cfy_jobq_res": ("jobq", "unit_jobq"),
    "cfy_jobq_tab": ("jobq", "unit_jobq"),
    "cfy_jobq_tcache": ("jobq", "unit_jobq"),
    "cfy_jobq_fload": ("jobq", "unit_jobq"),
    "cfy_llrin": ("llrin", "unit_llrin"),
    "cfy_llrin_bank": ("llrin", "unit_llrin"),
    "cfy_llrin_comb": ("llrin", "unit_llrin"),
    "cfy_llrin_frame": ("llrin", "unit_llrin"),
    "cfy_llrin_route": ("llrin", "unit_llrin"),
    "cfy_pcms": ("llrin", "unit_llrin"),
    "cfy_enc": ("enc", "unit_enc"),
    "cfy_enc_match": ("enc", "unit_enc"),
    "cfy_enc_transform": ("enc", "unit_enc"),
    "cfy_cmp_swap": ("lpn", "unit_lpn"),
    "cfy_lpn": ("lpn", "unit_lpn"),
    "cfy_lpn_merge": ("lpn", "unit_lpn"),
    "cfy_lpn_norm": ("lpn", "unit_lpn"),
    "cfy_lpn_rank": ("lpn", "unit_lpn"),
    # Counted with the lpn unit, whose screening it feeds, but run with the
    # core bench, the only unit bench that decodes fast nodes through its
    # node look-up.
    "cfy_mask": ("lpn", "unit_core_smoke"),
    "cfy_node": ("node", "unit_node"),
    "cfy_node_sum": ("node", "unit_node"),
    "cfy_node_search": ("node", "unit_node"),
    "cfy_node_stage": ("node", "unit_node"),
    "cfy_pu": ("core", "unit_core_smoke"),
    "cfy_mpu": ("core", "unit_core_smoke"),
    "cfy_l1_store": ("core", "unit_core_smoke"),
    "cfy_lmem": ("core", "unit_core_smoke"),
    "cfy_seq": ("core", "unit_core_smoke"),
    "cfy_seq_sched": ("core", "unit_core_smoke"),
    "cfy_ptr": ("path", "unit_ptr"),
    "cfy_psum": ("path", "unit_path"),
    "cfy_trace": ("path", "unit_path"),
    "cfy_path": ("path", "unit_path"),
    "cfy_crc": ("path", "unit_path"),
}

# A line inside one of these generate blocks needs the test built with it.
TEST_OF_BLOCK = {
    ("cfy_lane_ram", "g_comb"): "unit_lane_ram_comb",
}

# ----------------------------------------------------------------------------
# Line classes
# ----------------------------------------------------------------------------

# Word parts of signal names (split at '_'). A data word wins over a control
# word, so pop_data_o is data and pop_q is control.
CONTROL_WORDS = set("""
state st valid vld ready rdy req ack gnt grant accept busy done start stop last first
count cnt ptr en enable full empty push pop take load fire stall flush abort pending
active issue beat phase step stage seq tag slot fetch index idx addr waddr raddr we re
mode kill hold retire commit clear clr init cycle cycles wait run skip hit level go ok
end err error job bank row leaf outstanding settle credit sched id wr rd head tail wrap
free alloc release irq ring mask sel lock next fill emit reached narrow
rvalid wvalid bvalid arvalid awvalid rready wready bready arready awready rlast wlast
psel penable pready pslverr access mapped
""".split())
DATA_WORDS = set("""
data rdata wdata llr llrs pm sum sums diff metric sign word value val payload psum hyp
cost key keys offset mag abs alpha beta bit bits crc reg poly parity frozen
codeword u x y f g min max least best
""".split())

# ----------------------------------------------------------------------------
# Tokenizer
# ----------------------------------------------------------------------------

TOKEN_RE = re.compile(r"""
    (?P<space>\s+)
  | (?P<comment>//.*)
  | (?P<string>"(?:[^"\\]|\\.)*")
  | (?P<cast>(?:[A-Za-z_][A-Za-z0-9_]*|\d+)'\()
  | (?P<sized>\d+\s*'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ_?]+)
  | (?P<fill>'[01xXzZ])
  | (?P<number>\d[\d_]*)
  | (?P<ident>[$A-Za-z_][A-Za-z0-9_$]*(?:::[A-Za-z_][A-Za-z0-9_]*)?)
  | (?P<op>\|->|\|=>|<<<|>>>|===|!==|==\?|!=\?|==|!=|<=|>=|&&|\|\||<<|>>|->|~&|~\||~\^|\^~|\+:|-:|::|\*\*|\+\+|--|[-+*/%&|^~!<>?:=(){}\[\],.;'#@])
""", re.VERBOSE)


class Token:
    def __init__(self, kind, text, start, depth):
        self.kind = kind
        self.text = text
        self.start = start
        self.end = start + len(text)
        self.depth = depth  # bracket nesting, [ ] only


def tokenize(text, offset=0):
    tokens = []
    pos = 0
    depth = 0
    while pos < len(text):
        m = TOKEN_RE.match(text, pos)
        if not m:
            return None
        kind = m.lastgroup
        if kind not in ("space", "comment"):
            if kind == "op" and m.group() == "]":
                depth -= 1
            tokens.append(Token(kind, m.group(), offset + pos, depth))
            if kind == "op" and m.group() == "[":
                depth += 1
        pos = m.end()
    return tokens


def is_operand_end(tok):
    if tok is None:
        return False
    if tok.kind in ("ident", "number", "sized", "fill"):
        return True
    return tok.kind == "op" and tok.text in (")", "]", "}")


# ----------------------------------------------------------------------------
# Operators, tried in this order; the first that applies is used
# ----------------------------------------------------------------------------

def op_swap(pairs):
    def apply(tokens, line):
        for i, tok in enumerate(tokens):
            if tok.kind == "op" and tok.text in pairs:
                if tok.text in ("+", "-", "&", "|"):
                    if tok.depth > 0 or not is_operand_end(tokens[i - 1] if i else None):
                        continue
                return tok.start, tok.end, pairs[tok.text]
        return None
    return apply


def op_bit_constant(tokens, line):
    for tok in tokens:
        if tok.kind == "sized" and re.fullmatch(r"1'b[01]", tok.text):
            return tok.start, tok.end, "1'b0" if tok.text.endswith("1") else "1'b1"
    return None


def op_constant_step(tokens, line):
    bases = {"b": 2, "o": 8, "d": 10, "h": 16}
    for i, tok in enumerate(tokens):
        if tok.depth > 0:
            continue
        if tok.kind == "sized":
            m = re.fullmatch(r"(\d+)\s*'([sS]?)([bBoOdDhH])([0-9a-fA-F_]+)", tok.text)
            if not m:
                continue
            width = int(m.group(1))
            base = m.group(3).lower()
            value = int(m.group(4).replace("_", ""), bases[base])
            new = value + 1 if value + 1 < (1 << width) else value - 1
            digits = {"b": "{:b}", "o": "{:o}", "d": "{:d}", "h": "{:x}"}[base].format(new)
            digits = digits.zfill(len(m.group(4).replace("_", "")))
            return tok.start, tok.end, f"{width}'{m.group(2)}{m.group(3)}{digits}"
        if tok.kind == "number":
            nxt = tokens[i + 1] if i + 1 < len(tokens) else None
            if nxt is not None and nxt.kind == "op" and nxt.text == "'":
                continue
            return tok.start, tok.end, str(int(tok.text.replace("_", "")) + 1)
    return None


def op_drop_tilde(tokens, line):
    for tok in tokens:
        if tok.kind == "op" and tok.text == "~":
            return tok.start, tok.end, ""
    return None


def op_invert(region_kind):
    def apply(tokens, line):
        if region_kind == "cond" and tokens:
            first, last = tokens[0], tokens[-1]
            return first.start, last.end, "!(" + line[first.start:last.end] + ")"
        # ternary select: the parenthesised group or single name before '?'
        for i, tok in enumerate(tokens):
            if tok.kind == "op" and tok.text == "?" and i > 0:
                prev = tokens[i - 1]
                k = i - 1
                while prev.kind == "op" and prev.text == "]":
                    level = 0
                    for j in range(k, -1, -1):
                        if tokens[j].text == "]":
                            level += 1
                        elif tokens[j].text == "[":
                            level -= 1
                            if level == 0:
                                break
                    if j == 0:
                        return None
                    k = j - 1
                    prev = tokens[k]
                if prev.kind == "ident":
                    return prev.start, prev.end, "!" + prev.text
                if prev.kind == "op" and prev.text == ")":
                    level = 0
                    for j in range(i - 1, -1, -1):
                        if tokens[j].text == ")":
                            level += 1
                        elif tokens[j].text == "(":
                            level -= 1
                            if level == 0:
                                if j > 0 and tokens[j - 1].kind in ("ident", "cast"):
                                    break  # a call or a cast, not a group
                                return tokens[j].start, tokens[j].start, "!"
                return None
        return None
    return apply


OPERATORS = [
    ("eq", op_swap({"==": "!=", "!=": "=="})),
    ("logic", op_swap({"&&": "||", "||": "&&"})),
    ("lt", op_swap({"<": "<=", "<=": "<"})),
    ("gt", op_swap({">": ">=", ">=": ">"})),
    ("add", op_swap({"+": "-", "-": "+"})),
    ("bit", op_swap({"&": "|", "|": "&"})),
    ("const-bit", op_bit_constant),
    ("const-step", op_constant_step),
    ("drop-not", op_drop_tilde),
    ("invert", None),
]

# ----------------------------------------------------------------------------
# Eligible lines
# ----------------------------------------------------------------------------

LHS = r"[A-Za-z_][A-Za-z0-9_]*(?:\s*\[[^\]]*\]|\s*\.[A-Za-z_][A-Za-z0-9_]*)*"
ASSIGN_RE = re.compile(r"^\s*assign\s+(?P<lhs>" + LHS + r")\s*=\s*(?P<rhs>.*);\s*(?://.*)?$")
PROC_RE = re.compile(r"^\s*(?:[A-Za-z0-9_']+\s*(?:,\s*[A-Za-z0-9_']+\s*)*:\s*)?"
                     r"(?P<lhs>" + LHS + r")\s*(?:<=|=)\s*(?P<rhs>.*);\s*(?://.*)?$")
IF_RE = re.compile(r"^\s*(?:end\s+)?(?:else\s+)?if\s*\(")
DECL_WORDS = re.compile(r"^\s*(logic|wire|reg|bit|int|integer|localparam|parameter|typedef|"
                        r"input|output|inout|genvar|for|foreach|return|case|unique|priority|"
                        r"module|function|task|import|always\w*|initial|default\s*:)\b")


def balanced_group(line, start):
    """End index (exclusive) of the parenthesised group opening at start."""
    level = 0
    for i in range(start, len(line)):
        if line[i] == "(":
            level += 1
        elif line[i] == ")":
            level -= 1
            if level == 0:
                return i + 1
    return None


def regions_of(line):
    """(kind, start, end, target) regions of a mutable statement, or None."""
    code = line.split("//", 1)[0]
    if IF_RE.match(code):
        # generate conditions and the reset branch are structure, not logic
        if re.search(r"begin\s*:\s*g_\w*\s*$", code) or re.search(r"\(\s*!\s*rst_ni\s*\)", code):
            return None
        open_at = code.index("(", code.index("if"))
        close = balanced_group(code, open_at)
        if close is None:
            return None
        regions = [("cond", open_at + 1, close - 1, None)]
        rest = code[close:].strip()
        if rest in ("", "begin") or re.fullmatch(r"begin\s*:\s*\w+", rest):
            return regions
        m = re.fullmatch(r"(?P<lhs>" + LHS + r")\s*(?:<=|=)\s*(?P<rhs>.*);", rest)
        if not m:
            return None
        base = code.index(rest, close)
        regions.append(("rhs", base + m.start("rhs"), base + m.end("rhs"), m.group("lhs")))
        return regions
    if DECL_WORDS.match(code) or code.lstrip().startswith(("`", ".", "$")):
        return None
    for regex in (ASSIGN_RE, PROC_RE):
        m = regex.match(line)
        if m:
            return [("rhs", m.start("rhs"), m.end("rhs"), m.group("lhs"))]
    return None


SUFFIXES = {"q", "d", "o", "i", "ni", "n"}


def name_words(text):
    """Word parts of each name in text, last word first, suffixes dropped."""
    names = []
    for name in re.findall(r"[A-Za-z_][A-Za-z0-9_]*", text):
        parts = [p.lower() for p in name.split("_") if p and p.lower() not in SUFFIXES]
        names.append(parts[::-1])
    return names


def word_in(word, group):
    return word in group or any(len(w) >= 4 and word.startswith(w) for w in group)


def classify(line, regions):
    """Conditions are control when they test a control signal. Assignments
    follow the head (last) word of the target name that is known."""
    kind, start, end, target = regions[0]
    if kind == "cond":
        for parts in name_words(line[start:end]):
            if any(word_in(w, CONTROL_WORDS) for w in parts):
                return "control"
        return "data"
    for parts in name_words(re.sub(r"\[[^\]]*\]", "", target))[-1:]:
        for w in parts:
            if word_in(w, DATA_WORDS):
                return "data"
            if word_in(w, CONTROL_WORDS):
                return "control"
    return "data"


def mutate(line, regions):
    for name, apply in OPERATORS:
        for kind, start, end, _ in regions:
            tokens = tokenize(line[start:end], start)
            if tokens is None:
                return None
            fn = op_invert(kind) if name == "invert" else apply
            hit = fn(tokens, line)
            if hit:
                a, b, text = hit
                new = line[:a] + text + line[b:]
                if new != line:
                    return name, new
    return None


# ----------------------------------------------------------------------------
# Scan
# ----------------------------------------------------------------------------

ACTIVE_DEFINES = {"CFY_ASSERT_ON", "CFY_ASSERT_ENABLED"}


def scan(path):
    """Yield (line number, text, block) for lines built by the unit tests
    outside assertion code, port lists and parameter lists."""
    stack = []  # (macro, branch taken)
    blocks = []  # named generate/begin blocks
    in_header = False
    with open(os.path.join(ROOT, path)) as f:
        lines = f.read().split("\n")
    for num, text in enumerate(lines, 1):
        code = text.split("//", 1)[0]
        m = re.match(r"\s*`(ifdef|ifndef|else|elsif|endif)\b\s*(\w*)", code)
        if m:
            word, macro = m.groups()
            if word in ("ifdef", "ifndef"):
                stack.append([macro, (macro in ACTIVE_DEFINES) == (word == "ifdef")])
            elif word == "else":
                stack[-1][1] = not stack[-1][1]
            elif word == "elsif":
                stack[-1] = [macro, macro in ACTIVE_DEFINES]
            else:
                stack.pop()
            continue
        if re.match(r"\s*module\b", code):
            in_header = True
        for tok in re.findall(r"\bbegin\s*:\s*\w+|\bbegin\b|\bend\b", code):
            if tok.startswith("begin"):
                label = tok.split(":")[1].strip() if ":" in tok else None
                blocks.append(label)
            elif blocks:
                blocks.pop()
        if in_header:
            if re.search(r"\)\s*;", code):
                in_header = False
            continue
        active = all(taken and not macro.startswith("CFY_ASSERT") and macro != "SYNTHESIS"
                     for macro, taken in stack)
        if active:
            yield num, text, [b for b in blocks if b]


def changed_lines(since):
    """{file: set of line numbers} added or changed in rtl/ since a commit."""
    diff = subprocess.run(["git", "-C", ROOT, "diff", "-U0", "--no-color", since, "--", "rtl"],
                          check=True, capture_output=True, text=True).stdout
    lines = {}
    path = None
    for raw in diff.split("\n"):
        if raw.startswith("+++ "):
            path = raw[6:] if raw.startswith("+++ b/") else None
        elif raw.startswith("@@") and path:
            m = re.match(r"@@ -\S+ \+(\d+)(?:,(\d+))? @@", raw)
            first, count = int(m.group(1)), int(m.group(2) or 1)
            lines.setdefault(path, set()).update(range(first, first + count))
    return lines


def eligible_lines(changed=None):
    pool = {"control": [], "data": []}
    files = []
    for pattern in SOURCES:
        folder, glob = os.path.split(pattern)
        for name in sorted(os.listdir(os.path.join(ROOT, folder))):
            if name.endswith(glob.lstrip("*")):
                files.append(f"{folder}/{name}")
    for path in files:
        if path in EXCLUDED:
            print(f"draw: not drawn from {path} ({EXCLUDED[path]})")
            continue
        module = os.path.basename(path)[:-3]
        if module not in UNIT_OF:
            sys.exit(f"draw: {path} has no unit test mapping")
        unit, test = UNIT_OF[module]
        for num, text, blocks in scan(path):
            if changed is not None and num not in changed.get(path, ()):
                continue
            regions = regions_of(text)
            if not regions:
                continue
            for label in blocks:
                test = TEST_OF_BLOCK.get((module, label), test)
            entry = {"file": path, "line": num, "old": text, "unit": unit, "test": test,
                     "class": classify(text, regions), "regions": regions}
            pool[entry["class"]].append(entry)
    return pool


# ----------------------------------------------------------------------------
# Draw
# ----------------------------------------------------------------------------

def random_source(seed=SEED):
    """Deterministic byte stream for shuf: SHA-256 of the seed and a counter."""
    os.makedirs(WORK, exist_ok=True)
    path = os.path.join(WORK, "random_source")
    with open(path, "wb") as f:
        for counter in range(1 << 15):
            f.write(hashlib.sha256(f"{seed}:{counter}".encode()).digest())
    return path


def shuffled(entries, source, cls):
    keys = [f"{e['file']}:{e['line']}" for e in entries]
    listing = os.path.join(WORK, f"pool_{cls}.txt")
    with open(listing, "w") as f:
        f.write("\n".join(keys) + "\n")
    out = subprocess.run(["shuf", f"--random-source={source}", listing],
                         check=True, capture_output=True, text=True).stdout.split()
    by_key = dict(zip(keys, entries))
    return [by_key[k] for k in out]


def read_table(path, columns=COLUMNS):
    rows = []
    if not os.path.exists(path):
        return rows
    with open(path) as f:
        for num, raw in enumerate(f, 1):
            raw = raw.rstrip("\n")
            if not raw or raw.startswith("#"):
                continue
            fields = raw.split("\t")
            if fields[0] == "id":
                if fields != columns:
                    sys.exit(f"draw: {path}:{num}: unexpected columns")
                continue
            if len(fields) != len(columns):
                sys.exit(f"draw: {path}:{num}: expected {len(columns)} fields, got {len(fields)}")
            rows.append(dict(zip(columns, fields)))
    return rows


def write_table(path, rows, header=HEADER, columns=COLUMNS):
    with open(path, "w") as f:
        f.write("\n".join(header) + "\n")
        f.write("\t".join(columns) + "\n")
        for row in rows:
            f.write("\t".join(str(row[c]) for c in columns) + "\n")


def locate(lines, row):
    """Index of the row's old text in lines, or None when it is gone. A line
    that moved is found by its text, and of several copies the one nearest
    the recorded line is taken."""
    index = int(row["line"]) - 1
    if index < len(lines) and lines[index] == row["old"]:
        return index
    hits = [i for i, text in enumerate(lines) if text == row["old"]]
    if not hits:
        return None
    return min(hits, key=lambda i: abs(i - index))


# Rows that left the table. Their lines are never drawn again.
REMOVED_HEADER = [
    "# Mutants taken out of mutants.tsv because they did not build or their line",
    "# is gone. Their lines are not drawn again.",
]


def remove_rows(table, ids):
    rows = read_table(table)
    removed = read_table(REMOVED)
    by_id = {r["id"]: r for r in rows}
    for ident in ids:
        row = by_id.get(ident)
        if row is None:
            sys.exit(f"draw: no row {ident}")
        if row["result"] not in REMOVABLE:
            sys.exit(f"draw: {ident} has result '{row['result']}', only "
                     f"{' or '.join(sorted(REMOVABLE))} rows can leave the table")
        removed.append(row)
        print(f"draw: {ident} removed ({row['result']})")
    write_table(table, [r for r in rows if r["id"] not in ids])
    write_table(REMOVED, removed, REMOVED_HEADER)


def main():
    ap = argparse.ArgumentParser(description="Draw mutant lines into dv/mutants/mutants.tsv. "
                                 "Existing rows are kept; only missing rows are added.")
    ap.add_argument("--table", default=TABLE)
    ap.add_argument("--remove", nargs="+", metavar="ID",
                    help="move rows that did not build or whose line is gone to removed.tsv")
    ap.add_argument("--since", metavar="COMMIT",
                    help="draw only from lines added or changed since COMMIT, --count more "
                         "rows per class, with the unit limits counted within this draw")
    ap.add_argument("--count", type=int,
                    help=f"rows per class of a --since draw (default {PER_CLASS})")
    args = ap.parse_args()

    # A full draw fills the table up to PER_CLASS rows per class and has no
    # count of its own, so a count given to it would be dropped unseen.
    if args.count is not None and not args.since:
        ap.error("--count applies only to a --since draw")
    if args.count is not None and args.count < 1:
        ap.error("--count must be at least 1")
    if args.count is None:
        args.count = PER_CLASS

    if args.remove:
        remove_rows(args.table, args.remove)
        return 0

    rows = read_table(args.table)
    removed = read_table(REMOVED)
    taken = {(r["file"], int(r["line"])) for r in rows + removed}
    for r in rows:
        path = os.path.join(ROOT, r["file"])
        if os.path.exists(path):
            with open(path) as f:
                at = locate(f.read().split("\n"), r)
            if at is not None:
                taken.add((r["file"], at + 1))
    unit_of_file = {f"rtl/{d}/{m}.sv": u for m, (u, _) in UNIT_OF.items() for d in ("core", "shell", "common")}
    per_unit = {}
    per_unit_class = {}
    have = {"control": 0, "data": 0}
    for r in ([] if args.since else rows):
        unit = unit_of_file.get(r["file"], "?")
        per_unit[unit] = per_unit.get(unit, 0) + 1
        per_unit_class[(unit, r["class"])] = per_unit_class.get((unit, r["class"]), 0) + 1
        have[r["class"]] += 1
    next_id = 1 + max((int(r["id"][1:]) for r in rows + removed), default=0)

    if args.since:
        pool = eligible_lines(changed_lines(args.since))
        source = random_source(f"{SEED} since {args.since}")
    else:
        pool = eligible_lines()
        source = random_source()
    added = []
    quota = args.count if args.since else PER_CLASS
    for cls in ("control", "data"):
        print(f"draw: {len(pool[cls])} eligible {cls} lines")
        for entry in shuffled(pool[cls], source, cls):
            if have[cls] >= quota:
                break
            where = f"{entry['file']}:{entry['line']}"
            unit = entry["unit"]
            if (entry["file"], entry["line"]) in taken:
                continue
            if per_unit.get(unit, 0) >= UNIT_CAP or per_unit_class.get((unit, cls), 0) >= UNIT_CLASS_CAP:
                continue
            picked = mutate(entry["old"], entry["regions"])
            if not picked:
                print(f"draw: skip {where} (no operator applies)")
                continue
            operator, new = picked
            row = {"id": f"m{next_id:02d}", "file": entry["file"], "line": entry["line"],
                   "class": cls, "operator": operator, "old": entry["old"], "new": new,
                   "test": entry["test"], "result": "", "waiver": ""}
            next_id += 1
            rows.append(row)
            added.append(row)
            taken.add((entry["file"], entry["line"]))
            per_unit[unit] = per_unit.get(unit, 0) + 1
            per_unit_class[(unit, cls)] = per_unit_class.get((unit, cls), 0) + 1
            have[cls] += 1
            print(f"draw: {row['id']} {where} {cls} {operator}")
        if have[cls] < quota:
            sys.exit(f"draw: only {have[cls]} {cls} lines could be drawn")

    if added:
        write_table(args.table, rows)
    print(f"draw: {len(added)} rows added, {len(rows)} in the table")
    return 0


if __name__ == "__main__":
    sys.exit(main())
