#!/usr/bin/env python3
import argparse
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
TABLE = ROOT / "dv/mutants/table.tsv"
EXCLUDED = {"chv_top.v", "chv_osd_top.v", "chv_win_top.v", "chv_ram_1p.v", "chv_ram_2p.v"}

# the shared s_axil front end is drawn from with the register unit of each block
UNITS = (
    ("chv_axil_slave", "regs_q"),
    ("chv_bt", "bt"),
    ("chv_cnu", "cnu"),
    ("chv_code", "code"),
    ("chv_osc", "osc"),
    ("chv_regs_q", "regs_q"),
    ("chv_synd", "synd"),
    ("chv_vnu", "vnu"),
)

TESTS = {
    "cnu": "unit small tb_cnu 1",
    "vnu": "unit small tb_vnu 1",
    "osc": "unit small tb_osc 1",
    "bt": "top small random_plain 1",
    "code": "top small random_plain 1",
    "regs_q": "top small errors_basic 1",
    "synd": "top small random_plain 1",
}

OSD_UNITS = (
    ("chv_axil_slave", "osd_regs"),
    ("chv_osd_regs", "osd_regs"),
    ("chv_osd_table", "osd_table"),
    ("chv_osd_intake", "osd_intake"),
    ("chv_osd_select", "osd_select"),
    ("chv_osd_walk", "osd_walk"),
    ("chv_osd_elim", "osd_elim"),
    ("chv_osd_cs", "osd_cs"),
    ("chv_osd_out", "osd_out"),
)

OSD_TESTS = {
    "osd_regs": "osd small commit_faults 1 start=random",
    "osd_table": "osd small commit_faults 1 start=random",
    "osd_intake": "osd small traffic 1",
    "osd_select": "osd small random 1",
    "osd_walk": "osd small random 1",
    "osd_elim": "unit small tb_osd_elim 1",
    "osd_cs": "osd small random 1",
    "osd_out": "osd small random 1",
}

WIN_UNITS = (
    ("chv_win_regs", "win_regs"),
    ("chv_win_intake", "win_intake"),
    ("chv_win_seq", "win_seq"),
    ("chv_win_submit", "win_submit"),
    ("chv_win_build", "win_build"),
    ("chv_win_scatter", "win_scatter"),
    ("chv_win_commit", "win_commit"),
)

WIN_TESTS = {
    "win_regs": "win small start_refused 1",
    "win_intake": "win small bad_rounds 1",
    "win_seq": "win small random 1",
    "win_submit": "win small wm2 1",
    "win_build": "win small random 1",
    "win_scatter": "win small random 1",
    "win_commit": "win small random 1",
}

# every draw has its own seed and ids, and only the decoder draw may write a new table
DRAWS = {
    "decoder": {"seed": "chivilcoy-bp mutants draw 1", "per_class": 15, "first": 1,
                "units": UNITS, "tests": TESTS},
    "osd": {"seed": "chivilcoy-bp mutants draw osd", "per_class": 8, "first": 31,
            "units": OSD_UNITS, "tests": OSD_TESTS},
    "win": {"seed": "chivilcoy-bp mutants draw win", "per_class": 8, "first": 47,
            "units": WIN_UNITS, "tests": WIN_TESTS},
}

CONTROL_WORDS = {
    "abort", "active", "adv", "advance", "arready", "arvalid", "awready", "awvalid", "bready", "busy", "bvalid",
    "cnt", "commit", "count", "decide", "done", "drop", "empty", "en", "end", "finish", "fire", "full", "go", "head",
    "hold", "irq", "issue", "iter", "iters", "last", "load", "offer", "pending", "pop", "ptr", "push",
    "ready", "release", "rready", "run", "running", "rvalid", "stall", "start", "stop",
    "sweep", "sweeps", "tail", "take", "timeout", "tlast", "tready", "tvalid", "valid", "wait",
    "wready", "wvalid",
}

SKIPPED_STARTS = (
    "//", "`", "module", "endmodule", "input", "output", "inout", "wire", "reg", "integer", "genvar",
    "localparam", "parameter", "function", "endfunction", "for ", "for(", "case", "endcase",
    "generate", "endgenerate", "always", "initial", "begin", "end", "default", ")", ".",
)

IDENT = re.compile(r"`?[A-Za-z_][A-Za-z0-9_$]*")
STATE_NAME = re.compile(r"state_(reg|next)$|^`?(ST|CHV_CODE)_[A-Z_]+$")


def code_part(line):
    return line.split("//", 1)[0].rstrip()


def depth_map(text):
    depths, depth = [], 0
    for char in text:
        if char in "([{":
            depth += 1
        depths.append(depth)
        if char in ")]}":
            depth -= 1
    return depths


REPLICATION = re.compile(r"\{\s*(\([^{}]*\)|`?\w+)\s*(?=\{)")


def brackets(text):
    inside, depth = [], 0
    for char in text:
        if char == "[":
            depth += 1
        inside.append(depth > 0)
        if char == "]":
            depth -= 1
    return inside


def replications(text):
    counts = [False] * len(text)
    for match in REPLICATION.finditer(text):
        for index in range(match.start(1), match.end(1)):
            counts[index] = True
    return counts


def assignment_split(text):
    depths = depth_map(text)
    for index, char in enumerate(text):
        if depths[index] or char != "=":
            continue
        before = text[index - 1] if index else ""
        after = text[index + 1] if index + 1 < len(text) else ""
        if after == "=" or before in "=!>":
            continue
        start = index - 1 if before == "<" else index
        return start, index + 1
    return None


def if_condition(text):
    match = re.match(r"\s*(end\s+)?(else\s+)?if\s*\(", text)
    if not match:
        return None
    start = match.end()
    depth = 1
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return start, index
    return None


def statement(line):
    text = code_part(line)
    stripped = text.strip()
    if not stripped or stripped.startswith(SKIPPED_STARTS) and not re.match(r"end\s+else\s+if\b", stripped):
        return None
    condition = if_condition(text)
    if condition:
        start, end = condition
        if re.fullmatch(r"\s*!\s*rst_n\s*", text[start:end]) or re.search(r"begin\s*:", text[end:]):
            return None
        return "if", text[start:end], start, end
    label = re.match(r"\s*`?\w+\s*:\s*(?!:)", text)
    body_start = label.end() if label and "?" not in text[: label.end()] else 0
    split = assignment_split(text[body_start:])
    if not split:
        return None
    lhs = text[body_start: body_start + split[0]].strip()
    if lhs.startswith("assign "):
        lhs = lhs[len("assign "):]
    if not re.match(r"[A-Za-z_]", lhs):
        return None
    rhs_start = body_start + split[1]
    return lhs, text[rhs_start:], rhs_start, len(text)


def is_control(subject, region):
    if subject != "if" and re.match(r"\s*" + re.escape(subject) + r"\s*[-+]", region):
        return True
    for name in IDENT.findall(region):
        if STATE_NAME.search(name):
            return True
    for name in IDENT.findall(subject):
        if STATE_NAME.search(name) or set(name.lstrip("`").lower().split("_")) & CONTROL_WORDS:
            return True
    return False


def binary_position(region, index):
    before = region[:index].rstrip()
    return bool(before) and (before[-1].isalnum() or before[-1] in "_)]}'")


def find_operator(region, symbol, binary, skip_brackets):
    inside = brackets(region)
    counts = replications(region)
    index = region.find(symbol)
    while index >= 0:
        tail = region[index + len(symbol): index + len(symbol) + 1]
        head = region[index - 1: index] if index else ""
        clash = False
        if symbol in ("&", "|"):
            clash = tail == symbol or head == symbol or tail == "=" or head in "~!"
        elif symbol == "<":
            clash = tail in "<=" or head == "<"
        elif symbol == ">":
            clash = tail in ">=" or head in ">-="
        elif symbol in ("<=", ">="):
            clash = head in "<>"
        elif symbol in ("+", "-"):
            clash = tail == ":" or head in "+-"
        elif symbol == "^":
            clash = tail == "~" or head == "~"
        if not clash and binary and not binary_position(region, index):
            clash = True
        if not clash and (counts[index] or skip_brackets and inside[index]):
            clash = True
        if not clash:
            return index
        index = region.find(symbol, index + 1)
    return -1


def replace_symbol(old, new, binary=True, skip_brackets=False):
    def apply(region):
        index = find_operator(region, old, binary, skip_brackets)
        if index < 0:
            return None
        return region[:index] + new + region[index + len(old):]
    return apply


def drop_negation(region):
    match = re.search(r"[~!](?![=^&|])\s*(?=[A-Za-z_(`])", region)
    if not match:
        return None
    return region[: match.start()] + region[match.end():]


def change_constant(region):
    inside = brackets(region)
    counts = replications(region)
    for match in re.finditer(r"(\d+)'([bdh])([0-9a-fA-F_]+)|(?<![\w'$])(\d+)(?![\w'])", region):
        if inside[match.start()] or counts[match.start()]:
            continue
        if match.group(1):
            width, base, digits = int(match.group(1)), match.group(2), match.group(3).replace("_", "")
            value = int(digits, {"b": 2, "d": 10, "h": 16}[base])
            value = value - 1 if value else value + 1
            value &= (1 << width) - 1
            text = {"b": format(value, "0" + str(width) + "b"), "d": str(value), "h": format(value, "x")}[base]
            new = f"{width}'{base}{text}"
        else:
            value = int(match.group(4))
            new = str(value - 1 if value else value + 1)
        return region[: match.start()] + new + region[match.end():]
    return None


def change_index(region):
    for match in re.finditer(r"(?<=[\w\]])\[(\d+)\]", region):
        value = int(match.group(1))
        new = str(value - 1 if value else value + 1)
        return region[: match.start(1)] + new + region[match.end(1):]
    return None


def invert_condition(region):
    return "!(" + region.strip() + ")"


OPERATORS = (
    ("eq", replace_symbol("==", "!=")),
    ("ne", replace_symbol("!=", "==")),
    ("le", replace_symbol("<=", "<")),
    ("ge", replace_symbol(">=", ">")),
    ("lt", replace_symbol("<", "<=")),
    ("gt", replace_symbol(">", ">=")),
    ("land", replace_symbol("&&", "||")),
    ("lor", replace_symbol("||", "&&")),
    ("and", replace_symbol("&", "|")),
    ("or", replace_symbol("|", "&")),
    ("xor", replace_symbol("^", "~^")),
    ("add", replace_symbol("+", "-", skip_brackets=True)),
    ("sub", replace_symbol("-", "+", skip_brackets=True)),
    ("not", drop_negation),
    ("const", change_constant),
    ("index", change_index),
)


def mutations(kind, region):
    found = []
    for name, operator in OPERATORS:
        new = operator(region)
        if new is not None and new != region:
            found.append((name, new))
    if kind == "if":
        found.append(("cond", invert_condition(region)))
    return found


def unit_of(path, units):
    for prefix, unit in units:
        if path.stem.startswith(prefix):
            return unit
    return None


def candidates(revision, units):
    names = subprocess.run(
        ["git", "-C", str(ROOT), "ls-tree", "--name-only", revision, "rtl/"],
        check=True, capture_output=True, text=True,
    ).stdout.split()
    rows = []
    for name in sorted(names):
        path = Path(name)
        if not re.fullmatch(r"chv_\w+\.v", path.name) or path.name in EXCLUDED or not unit_of(path, units):
            continue
        text = subprocess.run(
            ["git", "-C", str(ROOT), "show", f"{revision}:{name}"],
            check=True, capture_output=True, text=True,
        ).stdout
        for number, line in enumerate(text.splitlines(), 1):
            found = statement(line)
            if not found:
                continue
            subject, region, start, end = found
            options = mutations("if" if subject == "if" else "assign", region)
            if not options:
                continue
            control = is_control(region if subject == "if" else subject, region)
            rows.append({
                "file": name, "line": number, "unit": unit_of(path, units), "text": line,
                "class": "control" if control else "datapath",
                "start": start, "end": end, "options": options,
            })
    return rows


def shuffle(keys, count, source):
    with tempfile.NamedTemporaryFile("w", suffix=".txt") as listing:
        listing.write("\n".join(keys) + "\n")
        listing.flush()
        return subprocess.run(
            ["shuf", "-n", str(count), f"--random-source={source}", listing.name],
            check=True, capture_output=True, text=True,
        ).stdout.split()


def draw_rows(rows, draw):
    with tempfile.NamedTemporaryFile(suffix=".bin") as source:
        # seeded random source for shuf
        stream = subprocess.run(
            ["openssl", "enc", "-aes-256-ctr", "-pass", f"pass:{draw['seed']}", "-nosalt", "-pbkdf2"],
            input=bytes(1 << 20), capture_output=True, check=True,
        ).stdout
        source.write(stream)
        source.flush()

        by_key = {f"{row['file']}:{row['line']}": row for row in rows}
        drawn = []
        for group in ("control", "datapath"):
            keys = [key for key, row in by_key.items() if row["class"] == group]
            if len(keys) < draw["per_class"]:
                sys.exit(f"only {len(keys)} {group} lines to draw from")
            drawn += [by_key[key] for key in shuffle(keys, draw["per_class"], source.name)]
    drawn.sort(key=lambda row: (row["file"], row["line"]))
    return drawn


def table_line(number, row, revision, draw):
    name, region = row["options"][row["line"] % len(row["options"])]
    text = code_part(row["text"])
    new = text[: row["start"]] + region + text[row["end"]:]
    old, new = row["text"].strip(), (new + row["text"][len(text):]).strip()
    return "\t".join([f"m{number:02d}", row["file"], str(row["line"]), revision, row["unit"], row["class"],
                      name, old, new, draw["tests"][row["unit"]], "open"])


def main():
    parser = argparse.ArgumentParser(description="Draw the mutant lines and write or extend the mutant table.")
    parser.add_argument("--revision", default="HEAD", help="commit whose RTL is drawn from")
    parser.add_argument("--draw", choices=sorted(DRAWS), default="decoder", help="units, seed and ids of the draw")
    parser.add_argument("--list", action="store_true", help="print the candidate lines and stop")
    args = parser.parse_args()
    draw = DRAWS[args.draw]

    revision = subprocess.run(
        ["git", "-C", str(ROOT), "rev-parse", "--short", args.revision],
        check=True, capture_output=True, text=True,
    ).stdout.strip()
    rows = candidates(revision, draw["units"])
    if args.list:
        for row in rows:
            print(f"{row['class']:8} {row['file']}:{row['line']}  {row['text'].strip()}")
        print(f"{sum(r['class'] == 'control' for r in rows)} control, "
              f"{sum(r['class'] == 'datapath' for r in rows)} datapath")
        return 0

    count = 2 * draw["per_class"]
    ids = [f"m{number:02d}" for number in range(draw["first"], draw["first"] + count)]
    if args.draw == "decoder" and TABLE.exists():
        sys.exit(f"{TABLE.relative_to(ROOT)} exists: rows are drawn once and later draws only add rows")
    if args.draw != "decoder":
        if not TABLE.exists():
            sys.exit(f"{TABLE.relative_to(ROOT)} is missing: the decoder rows are drawn first")
        present = [line.split("\t", 1)[0] for line in TABLE.read_text().splitlines() if not line.startswith("#")]
        if set(ids) & set(present):
            sys.exit(f"{ids[0]} to {ids[-1]} are in {TABLE.relative_to(ROOT)} already: rows are drawn once")
        if f"m{draw['first'] - 1:02d}" not in present:
            sys.exit(f"{TABLE.relative_to(ROOT)} does not end at m{draw['first'] - 1:02d}")
    drawn = draw_rows(rows, draw)
    lines = [table_line(number, row, revision, draw) for number, row in enumerate(drawn, draw["first"])]

    # a later draw adds its rows and one comment line above the column names
    if args.draw != "decoder":
        text = TABLE.read_text().splitlines()
        header = next(index for index, line in enumerate(text) if not line.startswith("#"))
        columns = len(text[header].split("\t"))
        lines = [line + "\t" * (columns - 1 - line.count("\t")) for line in lines]
        text.insert(header, f"# {ids[0]} to {ids[-1]} were added by draw.py --draw {args.draw} with a seed of their "
                            f"own, {draw['per_class']} control and {draw['per_class']} datapath lines.")
        TABLE.write_text("\n".join(text + lines) + "\n")
        print(f"added {ids[0]} to {ids[-1]} to {TABLE.relative_to(ROOT)}")
        return 0

    header = [
        "# Deliberate test bugs. Each row is applied only to a copy of rtl/ by dv/mutants/run.sh, never to the product.",
        f"# Drawn once by dv/mutants/draw.py with shuf, {draw['per_class']} control and {draw['per_class']} datapath "
        "lines. Line numbers count in the commit of the row.",
        "# A row leaves only when it does not build or its line is gone, and later draws only add rows.",
        "id\tfile\tline\tcommit\tunit\tclass\toperator\told\tnew\ttest\tstatus",
    ]
    TABLE.write_text("\n".join(header + lines) + "\n")
    print(f"wrote {TABLE.relative_to(ROOT)} with {len(drawn)} rows")
    return 0


if __name__ == "__main__":
    sys.exit(main())
