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
SEED = 20261220
TOTAL = 30
UNITS = ["regs", "ctx", "mem", "wqe", "inflight", "sched", "tx", "rx",
         "resp", "place", "cmpl", "ack", "retx", "path", "common"]
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test", "status"]
HEADER = """\
# Deliberate test bugs. Each row is a one-line fault that dv/mutants/run_mutants.sh
# applies to a copy of the design and runs against the named test, which must
# fail. The product RTL never carries them. Rows are drawn once by draw.py and
# only added to afterwards.
"""

# Words of an assigned name that make it control or data
CONTROL_WORDS = set("""
    state st valid vld ready rdy fire cnt count ptr head tail pending busy full empty credit
    credits age grant gnt take lock locked stall done hit miss pop push we en enable rr sel
    start last first phase drop err error flush hold stop armed active idle tick wait go used
    level occupancy fill wake kill accept stage beat turn dirty avail open issue timer expired
    op counter clear refused sticky retry want need""".split())
DATA_WORDS = set("""
    data addr address len length imm key rkey lkey payload crc hdr header qp mask bytes byte
    psn status tag field word value id opcode dst src mac ip port rate stamp bitmap slot info
    entry wdata rdata strb sum remain offset base size""".split())

SYSTEM_TASK = re.compile(r"\$(display|error|fatal|warning|info|write|finish|stop)\b")
DECLARATION = re.compile(
    r"^\s*(automatic\s+|static\s+)?[A-Za-z_][\w:]*(\s*\[[^\]]*\])*\s+"
    r"[A-Za-z_]\w*(\s*\[[^\]]*\])*\s*(=[^=].*)?;\s*$")
CASE_LABEL = re.compile(r"^(\s*[A-Za-z_][\w']*(\s*,\s*[A-Za-z_][\w']*)*\s*:(?!:)\s*)")
ASSIGNMENT = re.compile(
    r"^(\s*(?:assign\s+)?[A-Za-z_]\w*(?:\s*\[[^\]]*\])*"
    r"(?:\.[A-Za-z_]\w*(?:\s*\[[^\]]*\])*)*\s*)(<=|=)(?!=)(.*)$")
CONDITION = re.compile(r"^(\s*(?:end\s+)?(?:else\s+)?(?:unique\s+|priority\s+)?(?:if|case|casez)\s*)\(")
COMMENT = re.compile(r"//[^\n]*|/\*.*?(?:\*/|\Z)", re.S)


def code_lines(text):
    """Every line with its comments blanked."""
    code = COMMENT.sub(lambda m: "" if m.group().startswith("//") else "\n" * m.group().count("\n"), text)
    return [line.rstrip() for line in code.split("\n")]


def words_of(name):
    base = re.sub(r"\[[^\]]*\]", "", name)
    return {word.lower() for part in base.split(".") for word in part.strip().split("_") if word}


def is_handshake(name):
    own = re.sub(r"_(r|nxt|q)$", "", re.sub(r"\[[^\]]*\]", "", name).split(".")[-1].strip())
    return own.split("_")[-1].lower().endswith(("valid", "ready", "vld", "rdy"))


def match_paren(text, start):
    depth = 0
    for i in range(start, len(text)):
        depth += {"(": 1, ")": -1}.get(text[i], 0)
        if text[i] == ")" and depth == 0:
            return i
    return -1


def replace(expr, found, text, group=0):
    return expr[:found.start(group)] + text + expr[found.end(group):]


# Fault operators, tried in this order on the expression of a line
def op_eq_ne(expr):
    found = re.search(r"(?<![=!<>])(==|!=)(?!=)", expr)
    return found and replace(expr, found, "!=" if found.group(1) == "==" else "==")


def op_relational(expr):
    found = re.search(r"(?<![-<>=!])(<=|>=|<|>)(?![<>=])", expr)
    return found and replace(expr, found, {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[found.group(1)])


def op_and_or(expr):
    found = re.search(r"&&|\|\|", expr)
    return found and replace(expr, found, "||" if found.group(0) == "&&" else "&&")


def op_plus_one(expr):
    pattern = r"(?<=[\w)\]])\s*([+-])(\s*)(1|1'b1|\d+'[dh]1|[A-Za-z_]\w*'\(1\))(?![\w'.])"
    for found in re.finditer(pattern, expr):
        if expr.count("[", 0, found.start()) == expr.count("]", 0, found.start()):
            return replace(expr, found, "-" if found.group(1) == "+" else "+", 1)
    return None


def op_constant(expr):
    found = re.search(r"(?<![\w'])(1'b|')([01])(?![\w'])", expr)
    return found and replace(expr, found, found.group(1) + ("1" if found.group(2) == "0" else "0"))


def op_bit_index(expr):
    found = re.search(r"(?<=[\w\])])\[(\d+)\]", expr)
    if not found:
        return None
    index = int(found.group(1))
    return replace(expr, found, f"[{index - 1 if index > 0 else index + 1}]")


def op_drop_or(expr):
    found = re.search(r"(?<=[\w)\]'])\s*\|(?![|=-])\s*", expr)
    if not found:
        return None
    rest = expr[found.end():]
    if rest.startswith("("):
        term = match_paren(rest, 0) + 1
        if term == 0:
            return None
    else:
        term_match = re.match(r"[~!]?[\w.'$]+(\s*\[[^\]]*\])*", rest)
        if not term_match:
            return None
        term = term_match.end()
    return expr[:found.start()] + rest[term:]


OPERATORS = [("eq_ne", op_eq_ne), ("relational", op_relational), ("and_or", op_and_or),
             ("plus_one", op_plus_one), ("constant", op_constant), ("bit_index", op_bit_index),
             ("drop_or", op_drop_or)]


def mutate(code):
    """(class, operator, new line) for one line of logic, or None."""
    condition = CONDITION.match(code)
    if condition:
        open_at = condition.end() - 1
        close = match_paren(code, open_at)
        if close < 0:
            return None
        head, expr, tail = code[:open_at], code[open_at:close + 1], code[close + 1:]
        klass, lhs = "control", ""
    else:
        label = CASE_LABEL.match(code)
        offset = label.end() if label else 0
        assignment = ASSIGNMENT.match(code[offset:])
        if not assignment:
            return None
        head = code[:offset] + assignment.group(1) + assignment.group(2)
        expr, tail = assignment.group(3), ""
        lhs = re.sub(r"^\s*assign\s+", "", assignment.group(1)).strip()
        words = words_of(lhs)
        control = any(word.endswith(("valid", "ready")) for word in words) \
            or (bool(words & CONTROL_WORDS) and not words & DATA_WORDS)
        klass = "control" if control else "data"

    for name, operator in OPERATORS:
        changed = operator(expr)
        if changed is not None and changed != expr:
            return klass, name, head + changed + tail
    if condition:
        return (klass, "invert_condition", head + "(!" + expr + ")" + tail) if re.search(r"\bif\s*$", head) else None

    # Single-line assignments only from here on
    if not expr.rstrip().endswith(";"):
        return None
    if klass == "control" and is_handshake(lhs):
        return klass, "stuck_at_zero", head + " 1'b0;"
    if klass == "data" and expr.strip() not in ("'0;", "0;"):
        return klass, "data_zero", head + " '0;"
    return None


def candidates_of(path):
    """(line, class, operator, old, new) for each drawable line of a file."""
    lines = path.read_text().split("\n")
    found = []
    in_always = synthesis_off = past_assertions = False
    depth = 0
    for number, (text, line) in enumerate(zip(lines, code_lines("\n".join(lines))), start=1):
        stripped = line.strip()
        if re.match(r"`ifndef\s+SYNTHESIS\b", stripped):
            synthesis_off = True
        if synthesis_off:
            synthesis_off = not stripped.startswith("`endif")
            continue
        if re.search(r"\bendmodule\b", stripped):
            past_assertions = in_always = False
            continue
        if re.search(r"\b(assert|assume|cover)\s+property\b|\bassert\s*\(", stripped):
            past_assertions = True
        if past_assertions or not stripped:
            continue

        starts_always = re.match(r"always_(ff|comb)\b", stripped)
        if starts_always:
            in_always, depth = True, 0
        if in_always:
            depth += len(re.findall(r"\bbegin\b", stripped)) - len(re.findall(r"\bend\b", stripped))
            drawable = not starts_always
            if (depth <= 0 and not starts_always) or (starts_always and depth == 0 and stripped.endswith(";")):
                in_always = False
        else:
            drawable = stripped.startswith("assign ")

        if not drawable or SYSTEM_TASK.search(stripped) or DECLARATION.match(stripped) \
                or re.match(r"(for|while|repeat|foreach)\b", stripped) or "\t" in text:
            continue
        result = mutate(line)
        if result:
            klass, operator, new = result
            comment = text[len(line):] if text.startswith(line) else ""
            found.append((number, klass, operator, text.strip(), (new + comment).strip()))
    return found


def unit_files(unit):
    return sorted(path for path in (ROOT / "rtl" / unit).glob("*.sv") if not path.name.endswith("_pkg.sv"))


def quotas(weights, total):
    """Largest-remainder split of total by weight, at least one each."""
    exact = {unit: total * weight / sum(weights.values()) for unit, weight in weights.items()}
    share = {unit: max(1, math.floor(value)) for unit, value in exact.items()}
    while sum(share.values()) < total:
        share[max(exact, key=lambda u: (exact[u] - share[u], -UNITS.index(u)))] += 1
    while sum(share.values()) > total:
        share[max((u for u in share if share[u] > 1), key=lambda u: (share[u] - exact[u], -UNITS.index(u)))] -= 1
    return share


def shuffle_pick(items, count, seed):
    if count == 0:
        return []
    result = subprocess.run(["bash", "-c", f"shuf -n {count} --random-source=<(yes {seed})"],
                            input="".join(item + "\n" for item in items), capture_output=True, text=True, check=True)
    return result.stdout.split()


def listed_tests():
    """(name, top, file list, status) from dv/tests.list, then unit lists not in it."""
    listed = [fields[:3] + [fields[5]] for fields in map(str.split, (ROOT / "dv" / "tests.list").read_text().split("\n"))
              if len(fields) >= 6 and not fields[0].startswith("#")]
    for folder in sorted((ROOT / "dv" / "unit").glob("*/tests.list")):
        for fields in map(str.split, folder.read_text().split("\n")):
            if fields and not fields[0].startswith("#") and all(test[0] != fields[0] for test in listed):
                listed.append(fields[:3] + ["unlisted"])
    return listed


def make_row(number, unit, path, candidate, listed):
    line, klass, operator, old, new = candidate
    if unit == "common":
        matches = [t for t in listed if t[2].startswith("dv/unit/common/") and path.stem.startswith(t[1][3:])]
    else:
        matches = [t for t in listed if t[2].startswith(f"dv/unit/{unit}/")]
    chosen = ([t for t in matches if t[3] == "pass"] + matches + [["none", "", "", ""]])[0]
    values = [f"M{number:02d}", unit, str(path.relative_to(ROOT)), str(line), klass, operator, old, new,
              chosen[0], "active" if chosen[3] == "pass" else "pending"]
    return "\t".join(values)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--add", type=int, metavar="N", help="append N new rows (half control) to the table")
    parser.add_argument("--seed", type=int, help="random source for --add, other than the first draw's")
    parser.add_argument("--unit", choices=UNITS, help="with --add, draw from this unit's lines only")
    args = parser.parse_args()

    listed = listed_tests()
    pools = {}
    for unit in UNITS:
        for path in unit_files(unit):
            for candidate in candidates_of(path):
                key = f"{path.relative_to(ROOT)}:{candidate[0]}"
                pools.setdefault((unit, candidate[1]), {})[key] = (unit, path, candidate)

    # Later draws append to the table and skip the lines it holds
    if args.add is not None:
        if not TABLE.exists():
            sys.exit("draw: no table to add to, run without --add first")
        if args.seed is None or args.seed == SEED:
            sys.exit("draw: --add needs a new --seed")
        rows = [line.split("\t") for line in TABLE.read_text().split("\n")
                if line and not line.startswith("#") and not line.startswith("id\t")]
        taken = {f"{row[2]}:{row[3]}" for row in rows}
        drawn = []
        for klass, count in (("control", (args.add + 1) // 2), ("data", args.add // 2)):
            free = {key: entry for (pool_unit, pool_class), pool in pools.items()
                    if pool_class == klass and args.unit in (None, pool_unit)
                    for key, entry in pool.items() if key not in taken}
            drawn += [free[key] for key in shuffle_pick(sorted(free), count, args.seed)]
        # Rows that left the table keep their numbers, so new rows follow the highest
        last = max(int(row[0][1:]) for row in rows)
        with TABLE.open("a") as table:
            for i, entry in enumerate(drawn):
                table.write(make_row(last + 1 + i, *entry, listed) + "\n")
        print(f"draw: added {len(drawn)} rows")
        return

    if TABLE.exists():
        sys.exit(f"draw: {TABLE.relative_to(ROOT)} exists, and the draw is made once (use --add)")

    # Shares by non-comment lines, odd shares giving their extra row to control and data in turn
    weights = {unit: sum(1 for path in unit_files(unit) for line in code_lines(path.read_text()) if line.strip())
               for unit in UNITS}
    share = quotas(weights, TOTAL)
    drawn = []
    extra_to_control = True
    for unit in UNITS:
        control = share[unit] // 2
        if share[unit] % 2:
            control += extra_to_control
            extra_to_control = not extra_to_control
        for klass, count in (("control", control), ("data", share[unit] - control)):
            pool = pools.get((unit, klass), {})
            if len(pool) < count:
                sys.exit(f"draw: {unit} has {len(pool)} {klass} lines, {count} wanted")
            drawn += [pool[key] for key in shuffle_pick(sorted(pool), count, SEED)]
        print(f"draw: {unit:9s} {weights[unit]:5d} lines, {control} control, {share[unit] - control} data")

    drawn.sort(key=lambda entry: (UNITS.index(entry[0]), str(entry[1]), entry[2][0]))
    rows = [make_row(i + 1, *entry, listed) for i, entry in enumerate(drawn)]
    TABLE.write_text(HEADER + "\t".join(COLUMNS) + "\n" + "\n".join(rows) + "\n")
    print(f"draw: {len(rows)} rows written")


if __name__ == "__main__":
    main()
