#!/usr/bin/env python3
"""Per-unit line and branch coverage of rtl/ from a merged Verilator coverage file."""

import fnmatch
import re
import sys
from collections import defaultdict
from pathlib import Path

GOAL = 90.0
MODELS = "rtl/macros/"


def points_of(path):
    for text in Path(path).read_text(errors="replace").splitlines():
        if text.startswith("C '"):
            key, count = text[3:].rsplit("' ", 1)
            fields = dict(item.partition("\002")[::2] for item in key.split("\001")[1:])
            fields["count"] = int(count)
            yield fields


def span_of(point):
    lines = set()
    for part in point.get("S", point["l"]).split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_exclusions(path):
    """Entries as [list line, kind, target, reason, lines removed, branches removed], and waived covers."""
    entries, waived = [], {}
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        kind, rest = (text.split(None, 1) + ["", ""])[:2]
        if not kind or kind.startswith("#") or kind == "testbench":
            continue
        if kind in ("unreached", "line", "lines"):
            target, _, reason = rest.partition(" ")
            if kind != "unreached" and not re.fullmatch(r"[\w/.]+:\d+(-\d+)?", target):
                sys.exit(f"coverage: exclusions line {number}: bad target '{target}'")
        elif kind in ("match", "region"):
            glob, _, reason = rest.partition(" ")
            patterns = re.findall(r"/((?:[^/\\]|\\.)+)/", reason)[:1 if kind == "match" else 2]
            if len(patterns) < (1 if kind == "match" else 2):
                sys.exit(f"coverage: exclusions line {number}: {kind} needs {1 if kind == 'match' else 2} /pattern/")
            for pattern in patterns:
                reason = reason.replace(f"/{pattern}/", "", 1)
            target = (glob, [re.compile(pattern) for pattern in patterns])
        else:
            sys.exit(f"coverage: exclusions line {number}: unknown kind '{kind}'")
        if not reason.strip():
            sys.exit(f"coverage: exclusions line {number}: no reason given")
        if kind == "unreached":
            waived[target] = reason.strip()
        else:
            entries.append([number, kind, target, reason.strip(), 0, 0])
    return entries, waived


def lines_removed(entry, path, source):
    _, kind, target, *_ = entry
    if kind in ("line", "lines"):
        file, _, numbers = target.partition(":")
        first, _, last = numbers.partition("-")
        return set(range(int(first), int(last or first) + 1)) if file == path else set()
    if not fnmatch.fnmatch(path, target[0]):
        return set()
    start, end = target[1][0], target[1][-1]
    if kind == "match":
        return {number for number, text in enumerate(source, 1) if start.search(text)}
    lines, inside = set(), False
    for number, text in enumerate(source, 1):
        inside = inside or bool(start.search(text))
        if inside:
            lines.add(number)
            inside = not (end.search(text) and not start.search(text))
    return lines


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    merged, exclusions_path, out_dir, *cover_files = sys.argv[1:]
    out_dir = Path(out_dir)
    points = list(points_of(merged))
    exclusions, waived = read_exclusions(exclusions_path)
    design = [p for p in points if p.get("f", "").startswith("rtl/") and not p["f"].startswith(MODELS)]
    files = sorted({p["f"] for p in design})
    design = [p for p in design if p.get("t") in ("line", "branch")]
    sources = {f: Path(f).read_text(errors="replace").splitlines() for f in files}

    # Lines each entry removes, the first entry taking a line
    removed = {f: {} for f in files}
    for f in files:
        for entry in exclusions:
            for line in lines_removed(entry, f, sources[f]):
                removed[f].setdefault(line, entry)

    # Lines hit by any point that spans them, branches merged by source position
    line_count, branch_count, spanned = defaultdict(int), defaultdict(int), defaultdict(set)
    excluded_branches = set()
    for p in design:
        f, anchor = p["f"], int(p["l"])
        key = (f, anchor, p.get("n", ""), p.get("o", ""))
        spanned[f] |= span_of(p)
        if anchor in removed[f]:
            if p["t"] == "branch" and key not in excluded_branches:
                excluded_branches.add(key)
                removed[f][anchor][5] += 1
            continue
        for line in span_of(p) - set(removed[f]):
            line_count[(f, line)] = max(line_count[(f, line)], p["count"])
        if p["t"] == "branch":
            branch_count[key] += p["count"]
    for f in files:
        for line in spanned[f] & set(removed[f]):
            removed[f][line][4] += 1

    # Per-unit table
    units = defaultdict(lambda: [0, 0, 0, 0])
    for column, counts in ((0, line_count), (2, branch_count)):
        for (f, *_), count in counts.items():
            parts = f[4:].split("/")
            unit = units[parts[0] if len(parts) > 1 else "top"]
            unit[column] += count > 0
            unit[column + 1] += 1
    units["total"] = [sum(unit[i] for unit in units.values()) for i in range(4)]
    rows = [f"{'unit':<10} {'lines':>13} {'%':>6}   {'branches':>11} {'%':>6}"]
    for name in sorted(units, key=lambda name: (name == "total", name)):
        hit_lines, all_lines, hit_branches, all_branches = units[name]
        rows.append(f"{name:<10} {hit_lines:>6}/{all_lines:<6} {percent(hit_lines, all_lines):>6.1f}"
                    f"   {hit_branches:>5}/{all_branches:<5} {percent(hit_branches, all_branches):>6.1f}")
    rows += ["", "exclusions (line of the list, lines and branches removed, reason):"]
    rows += [f"  {number:>3}: {lines:>4} lines {branches:>4} branches  {reason}"
             for number, _, _, reason, lines, branches in exclusions]
    summary = "\n".join(rows) + "\n"
    (out_dir / "summary.txt").write_text(summary)
    print(summary, end="")

    # Everything not hit, with its source text
    missed = []
    for f in files:
        missed += [f"{f}:{line}: line     {sources[f][line - 1].strip()}"
                   for (g, line), count in sorted(line_count.items()) if g == f and count == 0]
        missed += [f"{f}:{line}: branch {name:<9} {sources[f][line - 1].strip()}"
                   for (g, line, _, name), count in sorted(branch_count.items()) if g == f and count == 0]
    (out_dir / "uncovered.txt").write_text("\n".join(missed) + "\n")

    # Cover points of the test plan, summed over instances
    covers = defaultdict(int)
    for p in points:
        if p.get("t") not in ("line", "branch", "toggle") and p.get("page", "").startswith("v_user"):
            covers[(p.get("f", ""), int(p.get("l", 0)), p.get("o") or p.get("comment") or p.get("h", ""))] += p["count"]
    (out_dir / "cover_points.txt").write_text(
        "\n".join(f"{count:>10}  {name}  ({f}:{line})" for (f, line, name), count in sorted(covers.items())) + "\n")
    reached = defaultdict(int)
    for (_, _, name), count in covers.items():
        reached[name.split(".")[-1]] += count
    planned = [name for path in cover_files for name in
               re.findall(r"^\s*(\w+)\s*:\s*cover\s+property\b", Path(path).read_text(), re.M)]
    unreached = [name for name in planned if not reached.get(name)]
    print(f"cover points: {len(planned) - len(unreached)}/{len(planned)} of the test plan reached"
          f" (see {out_dir / 'cover_points.txt'})")
    for name in unreached:
        note = " (no data: not built into any passing run)" if name not in reached else ""
        print(f"  KNOWN UNREACHED {name}: {waived[name]}{note}" if name in waived else f"  not reached: {name}{note}")
    for name in waived:
        if name not in planned:
            print(f"coverage: waiver for {name}, which is no cover point of the test plan")
        elif name not in unreached:
            print(f"  UNEXPECTEDLY REACHED {name} (listed as unreached: {waived[name]})")
    print(f"not hit: {out_dir / 'uncovered.txt'}, annotated sources: {out_dir / 'annotated'}")

    # Design files with procedural code that no passing run elaborated
    unmeasured = [str(f) for f in sorted(Path("rtl").rglob("*.sv")) if not str(f).startswith(MODELS)
                  and str(f) not in files and re.search(r"^\s*always", f.read_text(errors="replace"), re.M)]
    stale = [str(entry[0]) for entry in exclusions if entry[4] == 0 and entry[5] == 0]
    failures = [
        (not planned, "no cover points found in " + ", ".join(cover_files or ["(no cover files)"])),
        (any(name not in waived for name in unreached),
         f"{sum(name not in waived for name in unreached)} cover points of the test plan not reached"),
        (any(name not in planned for name in waived), None),
        (unmeasured, "no data for " + ", ".join(unmeasured)),
        (stale, f"exclusions that remove nothing (lines {', '.join(stale)})"),
        (not units["total"][1] or not units["total"][3], "no design points in the merged data"),
        (percent(*units["total"][:2]) < GOAL or percent(*units["total"][2:]) < GOAL,
         f"total below {GOAL:.0f}% lines or {GOAL:.0f}% branches"),
    ]
    for failed, message in failures:
        if failed and message:
            print(f"coverage: {message}")
    return int(any(failed for failed, _ in failures))


if __name__ == "__main__":
    sys.exit(main())
