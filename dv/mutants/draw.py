#!/usr/bin/env python3
"""Draw the RTL lines of the mutant table and pick one fault for each."""

import argparse
import math
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
TEST_LIST = ROOT / "dv" / "tests.list"

SEED = 20261220
TOTAL = 30
UNITS = ["regs", "ctx", "mem", "wqe", "inflight", "sched", "tx", "rx",
         "resp", "place", "cmpl", "ack", "retx", "path", "common"]
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new",
           "test", "status"]

HEADER = """\
# Deliberate test bugs. Each row is a one-line fault that dv/mutants/run_mutants.sh
# applies to a copy of the design and runs against the named test, which must
# fail. The product RTL never carries them. Rows are drawn once by draw.py and
# only added to afterwards.
"""

# Identifier words that mark a control signal or a data field
CONTROL_WORDS = {
    "state", "st", "valid", "vld", "ready", "rdy", "fire", "cnt", "count",
    "ptr", "head", "tail", "pending", "busy", "full", "empty", "credit",
    "credits", "age", "grant", "gnt", "take", "lock", "locked", "stall",
    "done", "hit", "miss", "pop", "push", "we", "en", "enable", "rr", "sel",
    "start", "last", "first", "phase", "drop", "err", "error", "flush",
    "hold", "stop", "armed", "active", "idle", "tick", "wait", "go", "used",
    "level", "occupancy", "fill", "wake", "kill", "accept", "stage", "beat",
    "turn", "dirty", "avail", "open", "issue", "timer", "expired", "op",
    "counter", "clear", "refused", "sticky", "retry", "want", "need",
}
DATA_WORDS = {
    "data", "addr", "address", "len", "length", "imm", "key", "rkey", "lkey",
    "payload", "crc", "hdr", "header", "qp", "mask", "bytes", "byte", "psn",
    "status", "tag", "field", "word", "value", "id", "opcode", "dst", "src",
    "mac", "ip", "port", "rate", "stamp", "bitmap", "slot", "info", "entry",
    "wdata", "rdata", "strb", "sum", "remain", "offset", "base", "size",
}

SYSTEM_TASK = re.compile(r"\$(display|error|fatal|warning|info|write|finish|stop)\b")
DECLARATION = re.compile(
    r"^\s*(automatic\s+|static\s+)?[A-Za-z_][\w:]*(\s*\[[^\]]*\])*\s+"
    r"[A-Za-z_]\w*(\s*\[[^\]]*\])*\s*(=[^=].*)?;\s*$")
CASE_LABEL = re.compile(r"^(\s*[A-Za-z_][\w']*(\s*,\s*[A-Za-z_][\w']*)*\s*:(?!:)\s*)")
ASSIGNMENT = re.compile(
    r"^(\s*(?:assign\s+)?[A-Za-z_]\w*(?:\s*\[[^\]]*\])*"
    r"(?:\.[A-Za-z_]\w*(?:\s*\[[^\]]*\])*)*\s*)(<=|=)(?!=)(.*)$")
CONDITION = re.compile(r"^(\s*(?:end\s+)?(?:else\s+)?(?:unique\s+|priority\s+)?(?:if|case|casez)\s*)\(")


def strip_comments(lines):
    """Code part of every line, with comments blanked."""
    code = []
    in_block = False
    for text in lines:
        out = []
        i = 0
        while i < len(text):
            if in_block:
                end = text.find("*/", i)
                if end < 0:
                    i = len(text)
                else:
                    in_block = False
                    i = end + 2
            elif text.startswith("//", i):
                break
            elif text.startswith("/*", i):
                in_block = True
                i += 2
            else:
                out.append(text[i])
                i += 1
        code.append("".join(out).rstrip())
    return code


def words_of(name):
    base = re.sub(r"\[[^\]]*\]", "", name)
    words = set()
    for part in base.split("."):
        words.update(word.lower() for word in part.strip().split("_") if word)
    return words


def is_handshake(name):
    """True for a valid or ready signal itself, not a field of one."""
    own = re.sub(r"\[[^\]]*\]", "", name).split(".")[-1].strip()
    own = re.sub(r"_(r|nxt|q)$", "", own)
    return own.split("_")[-1].lower().endswith(("valid", "ready", "vld", "rdy"))


def match_paren(text, open_at):
    depth = 0
    for i in range(open_at, len(text)):
        if text[i] == "(":
            depth += 1
        elif text[i] == ")":
            depth -= 1
            if depth == 0:
                return i
    return -1


# Fault operators, tried in this order on the expression part of a line
def op_eq_ne(expr):
    found = re.search(r"(?<![=!<>])(==|!=)(?!=)", expr)
    if not found:
        return None
    swap = "!=" if found.group(1) == "==" else "=="
    return expr[:found.start()] + swap + expr[found.end():]


def op_relational(expr):
    found = re.search(r"(?<![-<>=!])(<=|>=|<|>)(?![<>=])", expr)
    if not found:
        return None
    swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[found.group(1)]
    return expr[:found.start()] + swap + expr[found.end():]


def op_and_or(expr):
    found = re.search(r"&&|\|\|", expr)
    if not found:
        return None
    swap = "||" if found.group(0) == "&&" else "&&"
    return expr[:found.start()] + swap + expr[found.end():]


def op_plus_one(expr):
    pattern = r"(?<=[\w)\]])\s*([+-])(\s*)(1|1'b1|\d+'[dh]1|[A-Za-z_]\w*'\(1\))(?![\w'.])"
    found = None
    for match in re.finditer(pattern, expr):
        if expr.count("[", 0, match.start()) == expr.count("]", 0, match.start()):
            found = match
            break
    if not found:
        return None
    swap = "-" if found.group(1) == "+" else "+"
    return expr[:found.start(1)] + swap + expr[found.end(1):]


def op_constant(expr):
    found = re.search(r"(?<![\w'])(1'b|')([01])(?![\w'])", expr)
    if not found:
        return None
    swap = found.group(1) + ("1" if found.group(2) == "0" else "0")
    return expr[:found.start()] + swap + expr[found.end():]


def op_bit_index(expr):
    found = re.search(r"(?<=[\w\])])\[(\d+)\]", expr)
    if not found:
        return None
    index = int(found.group(1))
    moved = index - 1 if index > 0 else index + 1
    return expr[:found.start()] + f"[{moved}]" + expr[found.end():]


def op_drop_or(expr):
    found = re.search(r"(?<=[\w)\]'])\s*\|(?![|=-])\s*", expr)
    if not found:
        return None
    rest = expr[found.end():]
    if rest.startswith("("):
        close = match_paren(rest, 0)
        if close < 0:
            return None
        term = close + 1
    else:
        term_match = re.match(r"[~!]?[\w.'$]+(\s*\[[^\]]*\])*", rest)
        if not term_match:
            return None
        term = term_match.end()
    return expr[:found.start()] + rest[term:]


OPERATORS = [
    ("eq_ne", op_eq_ne),
    ("relational", op_relational),
    ("and_or", op_and_or),
    ("plus_one", op_plus_one),
    ("constant", op_constant),
    ("bit_index", op_bit_index),
    ("drop_or", op_drop_or),
]


def mutate(code):
    """(class, operator, new line) for one line of logic, or None."""
    condition = CONDITION.match(code)
    if condition:
        open_at = condition.end() - 1
        close = match_paren(code, open_at)
        if close < 0:
            return None
        head = code[:open_at]
        expr = code[open_at:close + 1]
        tail = code[close + 1:]
        klass = "control"
        lhs_name = ""
    else:
        label = CASE_LABEL.match(code)
        offset = label.end() if label else 0
        assignment = ASSIGNMENT.match(code[offset:])
        if not assignment:
            return None
        head = code[:offset] + assignment.group(1) + assignment.group(2)
        expr = assignment.group(3)
        tail = ""
        lhs_name = re.sub(r"^\s*assign\s+", "", assignment.group(1)).strip()
        lhs_words = words_of(lhs_name)
        handshake = any(word.endswith(("valid", "ready")) for word in lhs_words)
        is_control = handshake or (bool(lhs_words & CONTROL_WORDS) and not (lhs_words & DATA_WORDS))
        klass = "control" if is_control else "data"

    for name, operator in OPERATORS:
        changed = operator(expr)
        if changed is not None and changed != expr:
            return klass, name, head + changed + tail

    if condition and re.search(r"\bif\s*$", head):
        return klass, "invert_condition", head + "(!" + expr + ")" + tail
    if condition:
        return None

    # Single-line assignments only from here on
    if not expr.rstrip().endswith(";"):
        return None
    if klass == "control" and is_handshake(lhs_name):
        return klass, "stuck_at_zero", head + " 1'b0;"
    if klass == "data" and expr.strip() not in ("'0;", "0;"):
        return klass, "data_zero", head + " '0;"
    return None


def candidates_of(path):
    """(line number, class, operator, old text, new text) for each drawable line."""
    lines = path.read_text().split("\n")
    code = strip_comments(lines)
    found = []
    in_always = False
    depth = 0
    in_assign = False
    in_synthesis_off = False
    past_assertions = False

    for number, (text, line) in enumerate(zip(lines, code), start=1):
        stripped = line.strip()
        if re.match(r"`ifndef\s+SYNTHESIS\b", stripped):
            in_synthesis_off = True
        if in_synthesis_off:
            if stripped.startswith("`endif"):
                in_synthesis_off = False
            continue
        if re.search(r"\bendmodule\b", stripped):
            past_assertions = False
            in_always = False
            continue
        if re.search(r"\b(assert|assume|cover)\s+property\b|\bassert\s*\(", stripped):
            past_assertions = True
        if past_assertions or not stripped:
            continue

        starts_always = re.match(r"always_(ff|comb)\b", stripped)
        if starts_always:
            in_always = True
            depth = 0
        if in_always:
            depth += len(re.findall(r"\bbegin\b", stripped))
            depth -= len(re.findall(r"\bend\b", stripped))
            drawable = not starts_always
            if depth <= 0 and not starts_always:
                in_always = False
            elif starts_always and depth == 0 and stripped.endswith(";"):
                in_always = False
        else:
            if stripped.startswith("assign "):
                in_assign = True
                drawable = True
            else:
                drawable = False
            if in_assign and stripped.endswith(";"):
                in_assign = False

        if not drawable:
            continue
        if SYSTEM_TASK.search(stripped) or DECLARATION.match(stripped):
            continue
        if re.match(r"(for|while|repeat|foreach)\b", stripped):
            continue
        if "\t" in text:
            continue

        result = mutate(line)
        if result is None:
            continue
        klass, operator, new_code = result
        comment = text[len(line):] if text.startswith(line) else ""
        found.append((number, klass, operator, text.strip(), (new_code + comment).strip()))
    return found


def unit_files(unit):
    folder = ROOT / "rtl" / unit
    return sorted(path for path in folder.glob("*.sv") if not path.name.endswith("_pkg.sv"))


def logic_lines(path):
    return sum(1 for line in strip_comments(path.read_text().split("\n")) if line.strip())


def quotas(weights, total):
    """Largest-remainder split of total by weight, at least one each."""
    whole = sum(weights.values())
    exact = {unit: total * weight / whole for unit, weight in weights.items()}
    share = {unit: max(1, math.floor(value)) for unit, value in exact.items()}
    while sum(share.values()) < total:
        unit = max(exact, key=lambda u: (exact[u] - share[u], -UNITS.index(u)))
        share[unit] += 1
    while sum(share.values()) > total:
        unit = max((u for u in share if share[u] > 1),
                   key=lambda u: (share[u] - exact[u], -UNITS.index(u)))
        share[unit] -= 1
    return share


def shuffle_pick(items, count, seed):
    """count items chosen by shuf on a fixed random source."""
    if count == 0:
        return []
    listing = "".join(item + "\n" for item in items)
    result = subprocess.run(
        ["bash", "-c", f"shuf -n {count} --random-source=<(yes {seed})"],
        input=listing, capture_output=True, text=True, check=True)
    return [line for line in result.stdout.split("\n") if line]


def unit_tests():
    """(name, status) of the first test of each unit, from the test lists."""
    listed = []
    for line in TEST_LIST.read_text().split("\n"):
        fields = line.split()
        if len(fields) >= 6 and not fields[0].startswith("#"):
            listed.append((fields[0], fields[1], fields[2], fields[5]))
    for folder in sorted((ROOT / "dv" / "unit").glob("*/tests.list")):
        for line in folder.read_text().split("\n"):
            fields = line.split()
            if fields and not fields[0].startswith("#") and not any(t[0] == fields[0] for t in listed):
                listed.append((fields[0], fields[1], fields[2], "unlisted"))
    return listed


def test_for(unit, path, listed):
    """Name and table status of the unit test that should catch a fault in path."""
    if unit == "common":
        module = path.stem
        matches = [t for t in listed if t[2].startswith("dv/unit/common/")
                   and module.startswith(t[1][len("tb_"):])]
    else:
        matches = [t for t in listed if t[2].startswith(f"dv/unit/{unit}/")]
    if not matches:
        return "none", "pending"
    in_ci = [t for t in matches if t[3] == "pass"]
    chosen = in_ci[0] if in_ci else matches[0]
    return chosen[0], "active" if chosen[3] == "pass" else "pending"


def read_table():
    rows = []
    for line in TABLE.read_text().split("\n"):
        if line and not line.startswith("#"):
            rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return [row for row in rows if row["id"] != "id"]


def make_row(number, unit, path, candidate, listed):
    line, klass, operator, old, new = candidate
    test, status = test_for(unit, path, listed)
    return {
        "id": f"M{number:02d}", "unit": unit, "file": str(path.relative_to(ROOT)),
        "line": str(line), "class": klass, "operator": operator, "old": old,
        "new": new, "test": test, "status": status,
    }


def write_rows(rows, append):
    lines = []
    if not append:
        lines.append(HEADER.rstrip("\n"))
        lines.append("\t".join(COLUMNS))
    lines += ["\t".join(row[column] for column in COLUMNS) for row in rows]
    with TABLE.open("a" if append else "w") as table:
        table.write("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--add", type=int, metavar="N",
                        help="append N new rows (half control) to an existing table")
    parser.add_argument("--seed", type=int, help="random source for --add, other than the first draw's")
    parser.add_argument("--candidates", action="store_true",
                        help="print the drawable lines and their faults, and draw nothing")
    args = parser.parse_args()

    listed = unit_tests()
    pools = {}
    for unit in UNITS:
        for path in unit_files(unit):
            for candidate in candidates_of(path):
                pools.setdefault((unit, candidate[1]), []).append((path, candidate))

    if args.candidates:
        for (unit, klass), entries in sorted(pools.items()):
            for path, candidate in entries:
                line, _, operator, old, new = candidate
                print(f"{unit}\t{klass}\t{path.relative_to(ROOT)}:{line}\t{operator}\t{old}\t{new}")
        return

    def key_of(path, candidate):
        return f"{path.relative_to(ROOT)}:{candidate[0]}"

    if args.add is not None:
        if not TABLE.exists():
            sys.exit("draw: no table to add to, run without --add first")
        if args.seed is None or args.seed == SEED:
            sys.exit("draw: --add needs a new --seed")
        rows = read_table()
        taken = {f"{row['file']}:{row['line']}" for row in rows}
        new_rows = []
        for klass, count in (("control", (args.add + 1) // 2), ("data", args.add // 2)):
            by_key = {}
            for (unit, pool_class), entries in pools.items():
                if pool_class != klass:
                    continue
                for path, candidate in entries:
                    if key_of(path, candidate) not in taken:
                        by_key[key_of(path, candidate)] = (unit, path, candidate)
            for key in shuffle_pick(sorted(by_key), count, args.seed):
                new_rows.append(by_key[key])
        start = len(rows) + 1
        added = [make_row(start + i, unit, path, candidate, listed)
                 for i, (unit, path, candidate) in enumerate(new_rows)]
        write_rows(added, append=True)
        print(f"draw: added {len(added)} rows")
        return

    if TABLE.exists():
        sys.exit(f"draw: {TABLE.relative_to(ROOT)} exists, and the draw is made once (use --add)")

    weights = {unit: sum(logic_lines(path) for path in unit_files(unit)) for unit in UNITS}
    share = quotas(weights, TOTAL)

    # Odd shares alternate their extra row between control and data
    split = {}
    extra_to_control = True
    for unit in UNITS:
        control = share[unit] // 2
        if share[unit] % 2:
            control += 1 if extra_to_control else 0
            extra_to_control = not extra_to_control
        split[unit] = (control, share[unit] - control)

    drawn = []
    for unit in UNITS:
        for klass, count in zip(("control", "data"), split[unit]):
            entries = pools.get((unit, klass), [])
            if len(entries) < count:
                sys.exit(f"draw: {unit} has {len(entries)} {klass} lines, {count} wanted")
            by_key = {key_of(path, candidate): (path, candidate) for path, candidate in entries}
            for key in shuffle_pick(sorted(by_key), count, SEED):
                path, candidate = by_key[key]
                drawn.append((unit, path, candidate))

    drawn.sort(key=lambda item: (UNITS.index(item[0]), str(item[1]), item[2][0]))
    rows = [make_row(i + 1, unit, path, candidate, listed)
            for i, (unit, path, candidate) in enumerate(drawn)]
    write_rows(rows, append=False)

    for unit in UNITS:
        print(f"draw: {unit:9s} {weights[unit]:5d} lines, {split[unit][0]} control, {split[unit][1]} data")
    print(f"draw: {len(rows)} rows written")


if __name__ == "__main__":
    main()
