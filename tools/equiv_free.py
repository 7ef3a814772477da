#!/usr/bin/env python3
"""Registers and x values that an equivalence run of equiv.sh left free, each with its reason.

Usage: equiv_free.py WORK_DIR STEP...  (the jobs that ran, in order: paired, free)
"""

import json
import re
import sys
from pathlib import Path

CAUSES = {
    "constant": "synthesis found it constant and tied its fan-out off",
    "dead": "nothing reaches a port from it, so synthesis removed it",
    "merged": "synthesis merged it with a register of the same next state",
}


def cells(reference):
    """Word-level cells of the reference: type, name and pin connections."""
    text = Path(reference).read_text()
    pattern = re.compile(r"^\s*\\?(\$\w+)\s*(?:#\((.*?)\)\s*)?(\S+)\s*\((.*?)\);", re.M | re.S)
    for match in pattern.finditer(text):
        pins = dict(re.findall(r"\.(\w+)\((.*?)\)(?:,|\s*$)", match.group(4), re.S))
        yield match.group(1), match.group(3), pins
    for target, source in re.findall(r"^\s*assign\s+(.*?)\s*=\s*(.*?);", text, re.M):
        yield "assign", "", {"A": source, "Y": target}


def names(expression):
    return set(re.findall(r"\\\S+|[A-Za-z_][\w$]*", re.sub(r"\d+'[bhdo][0-9a-fA-FxXzZ_]+", "", expression)))


def ranges(bits):
    if None in bits:
        return ""
    bits = sorted(bits)
    spans, start = [], bits[0]
    for previous, current in zip(bits, bits[1:] + [None]):
        if current != previous + 1:
            spans.append(f"{previous}:{start}" if previous != start else f"{start}")
            start = current
    return "[" + ",".join(reversed(spans)) + "]"


def main():
    work = Path(sys.argv[1])
    steps = sys.argv[2:]
    reference = work / "in/ref.v"
    lines = []

    registers = {}
    readers = {}
    for kind, name, pins in cells(reference):
        if kind.startswith("$") and "dff" in kind:
            registers[name] = pins.get("Q", "").strip()
        outputs = {pin for pin in ("Y", "Q") if pin in pins}
        for pin, expression in pins.items():
            if pin not in outputs:
                for net in names(expression):
                    readers.setdefault(net, []).append((kind, name, [pins[p] for p in outputs]))

    # Registers that could not be paired, bits of one register and reason in ranges
    if "free" in steps:
        report = json.loads((work / "paired.json").read_text())
        groups = {}
        for entry in report["diagnosis"]["unmatched"]:
            cell, _, bit = entry["register"].partition("[")
            cause = entry["cause"]
            reason = CAUSES.get(cause.split()[0], cause)
            if cause.startswith("merged with "):
                other_cell, _, other_bit = cause[len("merged with "):].partition("[")
                reason += f" ({registers.get(other_cell, other_cell)})"
            key = (entry["design"], registers.get(cell, cell), reason)
            groups.setdefault(key, []).append(int(bit.rstrip("]")) if bit else None)
        for (design, net, reason), bits in groups.items():
            lines.append(f"register {design} {net}{ranges(bits)}: {reason}")
        if not groups:
            lines.append(f"register every one: pairing stopped with no register named ({report['why']})")

    # x values of the RTL, with the registers or ports that they can reach
    job = (work / f"{steps[-1]}.yaml").read_text()
    if "golden_x: dont_care" in job:
        for kind, name, pins in cells(reference):
            for pin, expression in pins.items():
                if pin in ("Y", "Q") or not re.search(r"\d+'b[xX]+", expression):
                    continue
                reason = ("default of a case that matches no item" if kind in ("$pmux", "$mux")
                          else "x value in the RTL")
                seen, ends, queue = set(), set(), [names(pins.get("Y", ""))]
                while queue and len(ends) < 4:
                    for net in queue.pop():
                        if net in seen:
                            continue
                        seen.add(net)
                        for reader_kind, reader, outputs in readers.get(net, []):
                            if "dff" in reader_kind:
                                ends.add(registers.get(reader, reader))
                            else:
                                queue.append(set().union(*(names(o) for o in outputs)) if outputs else set())
                        if net.startswith("o_"):
                            ends.add(net)
                reach = ", ".join(sorted(ends)) or "no register or port"
                lines.append(f"x {kind} {name}.{pin}: {reason}, may take any value, reaches {reach}")
        if not any(line.startswith("x ") for line in lines):
            lines.append("x: the findings name an x, but no x constant was found in the reference")

    if not lines:
        lines.append("none: every register paired and no x left free")
    print("\n".join(f"free {line}" for line in lines))


if __name__ == "__main__":
    main()
