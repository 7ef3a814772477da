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
        width = re.search(r"\.WIDTH\(32'd(\d+)\)", match.group(2) or "")
        yield match.group(1), match.group(3), pins, int(width.group(1)) if width else 1
    for target, source in re.findall(r"^\s*assign\s+(.*?)\s*=\s*(.*?);", text, re.M):
        yield "assign", "", {"A": source, "Y": target}, 1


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


def part_width(part, width):
    """Bits of one part of a concatenation: its range, or the whole register for a lone name."""
    match = re.search(r"\[(\d+)(?::(\d+))?\]$", part.strip())
    if not match:
        return width
    return abs(int(match.group(1)) - int(match.group(2) or match.group(1))) + 1


def by_name(reference, netlist, why):
    """Registers of the RTL and flip-flops of the netlist whose names do not pair,
    for a paired job that stopped without naming them."""
    widths = {}
    for kind, name, pins, width in cells(reference):
        if kind.startswith("$") and "dff" in kind:
            for part in pins.get("Q", "").strip("{} \n").split(","):
                net = re.sub(r"\s*\[[\d:]+\]$", "", part.strip()).lstrip("\\")
                widths[net] = widths.get(net, 0) + (width if "," not in pins.get("Q", "") else part_width(part, width))
    flops = {}
    for instance in re.findall(r"^\s*DFF\w+\s+\\?(\S+)", Path(netlist).read_text(), re.M):
        base = instance.split("$_")[0]
        while base not in widths and re.search(r"\[\d+\]$", base):
            base = re.sub(r"\[\d+\]$", "", base)
        flops[base] = flops.get(base, 0) + 1
    lines = [f"registers: pairing {why}, as some have no partner of the same name:"
             if why == "not tried" else
             f"registers: pairing stopped without naming them ({why}), so by name:"]
    for net, width in widths.items():
        count = flops.get(net, 0)
        if count < width:
            lines.append(f"register golden {net}: {width - count} of {width} bits have no flip-flop of that "
                         "name, merged, tied off or dropped by synthesis")
        elif count > width:
            lines.append(f"register golden {net}: {count - width} copies in the netlist")
    for base, count in flops.items():
        if base not in widths:
            lines.append(f"register netlist {base}: {count} flip-flops with no register of that name in the RTL")
    return lines


def main():
    work = Path(sys.argv[1])
    steps = sys.argv[2:]

    # Pre-check of equiv.sh: exit 1 where some register has no flip-flop of its name
    if steps == ["names"]:
        sys.exit(1 if len(by_name(work / "in/ref.v", work / "in/net.v", "")) > 1 else 0)

    reference = work / "in/ref.v"
    lines = []

    registers = {}
    readers = {}
    for kind, name, pins, _ in cells(reference):
        if kind.startswith("$") and "dff" in kind:
            registers[name] = pins.get("Q", "").strip()
        outputs = {pin for pin in ("Y", "Q") if pin in pins}
        for pin, expression in pins.items():
            if pin not in outputs:
                for net in names(expression):
                    readers.setdefault(net, []).append((kind, name, [pins[p] for p in outputs]))

    # Registers that could not be paired, bits of one register and reason in ranges
    if steps[0] == "names":
        lines += by_name(reference, work / "in/net.v", "not tried")
    elif "free" in steps:
        report = json.loads((work / "paired.json").read_text())
        unmatched = report.get("diagnosis", {}).get("unmatched", [])
        groups = {}
        for entry in unmatched:
            cell, _, bit = entry["register"].partition("[")
            cause = entry["cause"]
            reason = CAUSES.get(cause.split()[0], cause)
            if cause.startswith("merged with "):
                other_cell = cause[len("merged with "):].partition("[")[0]
                reason += f" ({registers.get(other_cell, other_cell)})"
            key = (entry["design"], registers.get(cell, cell), reason)
            groups.setdefault(key, []).append(int(bit.rstrip("]")) if bit else None)
        for (design, net, reason), bits in groups.items():
            lines.append(f"register {design} {net}{ranges(bits)}: {reason}")
        if not groups:
            lines += by_name(reference, work / "in/net.v", report["why"])

    # x values of the RTL, with the registers or ports that they can reach
    job = (work / f"{steps[-1]}.yaml").read_text()
    if "golden_x: dont_care" in job:
        for kind, name, pins, _ in cells(reference):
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
                                ends.add(registers.get(reader, reader).lstrip("\\"))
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
