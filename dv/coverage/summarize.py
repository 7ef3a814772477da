#!/usr/bin/env python3
"""Per-unit line and branch coverage of rtl/ from a merged Verilator coverage file."""

import fnmatch
import re
import sys
from collections import defaultdict
from pathlib import Path

LINE_GOAL = 90.0
BRANCH_GOAL = 90.0
RTL_ROOT = "rtl/"
MODEL_ROOT = "rtl/macros/"


def read_points(path):
    points = []
    for text in Path(path).read_text(errors="replace").splitlines():
        if not text.startswith("C '"):
            continue
        key, count = text[3:].rsplit("' ", 1)
        fields = {}
        for item in key.split("\001")[1:]:
            name, _, value = item.partition("\002")
            fields[name] = value
        fields["count"] = int(count)
        points.append(fields)
    return points


def span_of(point):
    lines = set()
    for part in point.get("S", point["l"]).split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def unit_of(path):
    parts = path[len(RTL_ROOT):].split("/")
    return parts[0] if len(parts) > 1 else "top"


class Exclusion:
    def __init__(self, number, kind, target, reason):
        self.number = number
        self.kind = kind
        self.target = target
        self.reason = reason
        self.lines_removed = 0
        self.branches_removed = 0

    def lines_in(self, path, source):
        """Source line numbers of path that this entry removes."""
        if self.kind in ("line", "lines"):
            file, _, numbers = self.target.partition(":")
            if file != path:
                return set()
            first, _, last = numbers.partition("-")
            return set(range(int(first), int(last or first) + 1))
        file_glob, pattern = self.target
        if not fnmatch.fnmatch(path, file_glob):
            return set()
        if self.kind == "match":
            return {number for number, text in enumerate(source, 1) if pattern[0].search(text)}
        lines = set()
        inside = False
        for number, text in enumerate(source, 1):
            if not inside and pattern[0].search(text):
                inside = True
            if inside:
                lines.add(number)
                if pattern[1].search(text) and not pattern[0].search(text):
                    inside = False
        return lines


def read_exclusions(path, waived):
    entries = []
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        words = text.split(None, 1)
        kind = words[0]
        rest = words[1] if len(words) > 1 else ""
        if kind == "testbench":
            continue
        if kind == "unreached":
            name, _, reason = rest.partition(" ")
            if not reason.strip():
                sys.exit(f"coverage: exclusions line {number}: no reason given")
            waived[name] = reason.strip()
            continue
        if kind in ("line", "lines"):
            target, _, reason = rest.partition(" ")
            if not re.fullmatch(r"[\w/.]+:\d+(-\d+)?", target):
                sys.exit(f"coverage: exclusions line {number}: bad target '{target}'")
        elif kind in ("match", "region"):
            file_glob, _, rest = rest.partition(" ")
            patterns = re.findall(r"/((?:[^/\\]|\\.)+)/", rest)
            count = 1 if kind == "match" else 2
            if len(patterns) < count:
                sys.exit(f"coverage: exclusions line {number}: {kind} needs {count} /pattern/")
            patterns = patterns[:count]
            for pattern in patterns:
                rest = rest.replace(f"/{pattern}/", "", 1)
            target = (file_glob, [re.compile(pattern) for pattern in patterns])
            reason = rest
        else:
            sys.exit(f"coverage: exclusions line {number}: unknown kind '{kind}'")
        reason = reason.strip()
        if not reason:
            sys.exit(f"coverage: exclusions line {number}: no reason given")
        entries.append(Exclusion(number, kind, target, reason))
    return entries


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def planned_covers(paths):
    """Cover property names of the test plan's cover files."""
    names = []
    for path in paths:
        names += re.findall(r"^\s*(\w+)\s*:\s*cover\s+property\b", Path(path).read_text(), re.M)
    return names


def main():
    merged, exclusions_path, out_dir = sys.argv[1:4]
    cover_files = sys.argv[4:]
    out_dir = Path(out_dir)
    points = read_points(merged)
    waived = {}
    exclusions = read_exclusions(exclusions_path, waived)

    design = [p for p in points
              if p.get("f", "").startswith(RTL_ROOT) and not p["f"].startswith(MODEL_ROOT)]
    files = sorted({p["f"] for p in design})
    sources = {f: Path(f).read_text(errors="replace").splitlines() for f in files}

    # Lines each entry removes, per file
    removed = {}
    for f in files:
        removed[f] = {}
        for entry in exclusions:
            for line in entry.lines_in(f, sources[f]):
                removed[f].setdefault(line, entry)

    # Lines hit by any point that spans them, branches merged by source position
    line_count = defaultdict(int)
    branch_count = defaultdict(int)
    excluded_branches = set()
    for p in design:
        if p.get("t") not in ("line", "branch"):
            continue
        f = p["f"]
        anchor = int(p["l"])
        key = (f, anchor, p.get("n", ""), p.get("o", ""))
        if anchor in removed[f]:
            if p["t"] == "branch" and key not in excluded_branches:
                excluded_branches.add(key)
                removed[f][anchor].branches_removed += 1
            continue
        for line in span_of(p):
            if line not in removed[f]:
                line_count[(f, line)] = max(line_count[(f, line)], p["count"])
        if p["t"] == "branch":
            branch_count[key] += p["count"]

    for f in files:
        lines_spanned = set()
        for p in design:
            if p["f"] == f and p.get("t") in ("line", "branch"):
                lines_spanned |= span_of(p)
        for line in lines_spanned & set(removed[f]):
            removed[f][line].lines_removed += 1

    # Per-unit table
    units = defaultdict(lambda: [0, 0, 0, 0])
    for (f, _), count in line_count.items():
        unit = units[unit_of(f)]
        unit[0] += count > 0
        unit[1] += 1
    for (f, *_), count in branch_count.items():
        unit = units[unit_of(f)]
        unit[2] += count > 0
        unit[3] += 1

    rows = [f"{'unit':<10} {'lines':>13} {'%':>6}   {'branches':>11} {'%':>6}"]
    totals = [0, 0, 0, 0]
    for name in sorted(units):
        hit_lines, all_lines, hit_branches, all_branches = units[name]
        totals = [a + b for a, b in zip(totals, units[name])]
        rows.append(f"{name:<10} {hit_lines:>6}/{all_lines:<6} {percent(hit_lines, all_lines):>6.1f}"
                    f"   {hit_branches:>5}/{all_branches:<5} {percent(hit_branches, all_branches):>6.1f}")
    line_total = percent(totals[0], totals[1])
    branch_total = percent(totals[2], totals[3])
    rows.append(f"{'total':<10} {totals[0]:>6}/{totals[1]:<6} {line_total:>6.1f}"
                f"   {totals[2]:>5}/{totals[3]:<5} {branch_total:>6.1f}")

    rows.append("")
    rows.append("exclusions (line of the list, lines and branches removed, reason):")
    stale = []
    for entry in exclusions:
        rows.append(f"  {entry.number:>3}: {entry.lines_removed:>4} lines {entry.branches_removed:>4} branches"
                    f"  {entry.reason}")
        if entry.lines_removed == 0 and entry.branches_removed == 0:
            stale.append(entry.number)

    # User cover points, summed over instances
    covers = defaultdict(int)
    for p in points:
        if p.get("t") not in ("line", "branch", "toggle") and p.get("page", "").startswith("v_user"):
            name = p.get("o") or p.get("comment") or p.get("h", "")
            covers[(p.get("f", ""), int(p.get("l", 0)), name)] += p["count"]
    cover_rows = [f"{count:>10}  {name}  ({f}:{line})" for (f, line, name), count in sorted(covers.items())]

    summary = "\n".join(rows) + "\n"
    (out_dir / "summary.txt").write_text(summary)
    (out_dir / "cover_points.txt").write_text("\n".join(cover_rows) + "\n")

    # Everything not hit, with its source text
    missed = []
    for f in files:
        for line in sorted(line for (g, line), count in line_count.items() if g == f and count == 0):
            missed.append(f"{f}:{line}: line     {sources[f][line - 1].strip()}")
        for key in sorted(k for k, count in branch_count.items() if k[0] == f and count == 0):
            missed.append(f"{f}:{key[1]}: branch {key[3]:<9} {sources[f][key[1] - 1].strip()}")
    (out_dir / "uncovered.txt").write_text("\n".join(missed) + "\n")

    print(summary, end="")
    # Every planned cover point must be in the data and reached
    reached = defaultdict(int)
    for (f, line, name), count in covers.items():
        reached[name.split(".")[-1]] += count
    planned = planned_covers(cover_files)
    missing = [name for name in planned if name not in reached]
    unreached = [name for name in planned if reached.get(name, 0) == 0]
    print(f"cover points: {len(planned) - len(unreached)}/{len(planned)} of the test plan reached"
          f" (see {out_dir / 'cover_points.txt'})")
    for name in unreached:
        note = " (no data: not built into any passing run)" if name in missing else ""
        if name in waived:
            print(f"  KNOWN UNREACHED {name}: {waived[name]}{note}")
        else:
            print(f"  not reached: {name}{note}")
    for name in waived:
        if name not in planned:
            print(f"coverage: waiver for {name}, which is no cover point of the test plan")
        elif name not in unreached:
            print(f"  UNEXPECTEDLY REACHED {name} (listed as unreached: {waived[name]})")
    unknown_waivers = [name for name in waived if name not in planned]
    unreached = [name for name in unreached if name not in waived]
    print(f"not hit: {out_dir / 'uncovered.txt'}, annotated sources: {out_dir / 'annotated'}")

    # Design files with procedural code that no passing run elaborated. Verilator
    # puts no point on continuous assignments, so pure wiring never shows up.
    modules = [str(f) for f in sorted(Path(RTL_ROOT).rglob("*.sv"))
               if not str(f).startswith(MODEL_ROOT)
               and re.search(r"^\s*always", f.read_text(errors="replace"), re.M)]
    unmeasured = [f for f in modules if f not in files]

    status = 0
    if not planned:
        print("coverage: no cover points found in " + ", ".join(cover_files or ["(no cover files)"]))
        status = 1
    if unreached:
        print(f"coverage: {len(unreached)} cover points of the test plan not reached")
        status = 1
    if unknown_waivers:
        status = 1
    if unmeasured:
        print("coverage: no data for " + ", ".join(unmeasured))
        status = 1
    if stale:
        print(f"coverage: exclusions that remove nothing (lines {', '.join(map(str, stale))})")
        status = 1
    if totals[1] == 0 or totals[3] == 0:
        print("coverage: no design points in the merged data")
        status = 1
    if line_total < LINE_GOAL or branch_total < BRANCH_GOAL:
        print(f"coverage: total below {LINE_GOAL:.0f}% lines or {BRANCH_GOAL:.0f}% branches")
        status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
