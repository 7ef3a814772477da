#!/usr/bin/env python3
"""Layout results of each unit in one table, read from the flow's own reports."""

import json
import re
import sys
from pathlib import Path

HOLD_SHARE_LIMIT = 10.0
SDC = Path(__file__).resolve().parent / "constraints.sdc"
CONFIG = Path(__file__).resolve().parent / "config.mk"


class Missing(Exception):
    pass


def metrics(path):
    try:
        return json.loads(path.read_text())
    except (OSError, ValueError) as error:
        raise Missing(f"{path.name} unreadable ({error.__class__.__name__})")


def metric(table, key):
    if key not in table:
        raise Missing(key)
    return float(table[key])


def section(report, title):
    match = re.search(r"^finish " + re.escape(title) + r"\n-+\n(.*?)(?=^={10,}|\Z)", report, re.M | re.S)
    if not match:
        raise Missing(f"section '{title}' of 6_finish.rpt")
    return match.group(1)


def worst_path(report, title):
    """Corner, start and end of the worst path of one report_checks section,
    which lists the worst path of each path group."""
    text = section(report, title)
    worst = None
    for block in re.split(r"^(?=Startpoint: )", text, flags=re.M)[1:]:
        fields = {}
        for name in ("Startpoint", "Endpoint", "Corner"):
            match = re.search(r"^" + name + r": (\S+)", block, re.M)
            if not match:
                raise Missing(f"{name} in '{title}'")
            fields[name] = match.group(1)
        match = re.search(r"^\s*(-?[0-9.]+)\s+slack \(", block, re.M)
        if not match:
            raise Missing(f"slack in '{title}'")
        slack = float(match.group(1))
        if worst is None or slack < worst[0]:
            worst = (slack, fields["Corner"], fields["Startpoint"], fields["Endpoint"])
    if worst is None:
        raise Missing(f"paths in '{title}'")
    return worst[1:]


def clock_latency(path):
    """Earliest and latest clock arrival over every clock sink of i_clk at the slow corner."""
    try:
        text = path.read_text()
    except OSError:
        raise Missing(path.name)
    own = re.search(r"^Clock i_clk\n(.*?)(?=^Clock |\Z)", text, re.M | re.S)
    if not own:
        raise Missing(f"i_clk in {path.name}")
    rise = re.search(r"^rise -> rise\n(.*?)(?=^\S+ -> |\Z)", own.group(1), re.M | re.S)
    if not rise:
        raise Missing(f"rising edge latency in {path.name}")
    match = re.search(r"^\s*(-?[0-9.]+)\s+(-?[0-9.]+) latency$", rise.group(1), re.M)
    if not match:
        raise Missing(f"latency line in {path.name}")
    return float(match.group(1)), float(match.group(2))


def clock_branch(log_path):
    """The unit's own tree at the slow corner and the chip branch given to its clock."""
    try:
        text = log_path.read_text()
    except OSError:
        raise Missing(log_path.name)
    match = re.search(r"^Clock branch: unit tree (-?[0-9.]+) to (-?[0-9.]+) ps at the slow corner, "
                      r"middle (-?[0-9.]+) ps, branch (-?[0-9.]+) ps$", text, re.M)
    if not match:
        raise Missing(f"clock branch in {log_path.name}")
    return tuple(float(value) for value in match.groups())


def minutes(base):
    """Minutes from the start of the unit's synthesis to the end of its equivalence check."""
    try:
        start = int((base / "start.txt").read_text())
        end = int((base / "equiv_done.txt").read_text())
    except (OSError, ValueError):
        return "-"
    return f"{(end - start) / 60:.1f}"


def unrouted_nets(def_path):
    """Signal nets with two or more pins and no routing in the final DEF."""
    count = 0
    in_nets = False
    pins = 0
    routed = False
    header = True
    try:
        with def_path.open() as stream:
            for line in stream:
                if line.startswith("NETS "):
                    in_nets = True
                    continue
                if not in_nets:
                    continue
                if line.startswith("END NETS"):
                    return count
                stripped = line.strip()
                if stripped.startswith("- "):
                    pins, routed, header = 0, False, True
                    stripped = stripped[2:]
                if header:
                    head, plus, _ = stripped.partition("+")
                    pins += head.count("(")
                    header = not plus
                if "+ ROUTED" in stripped or "+ FIXED" in stripped or "+ COVER" in stripped:
                    routed = True
                if stripped.endswith(";") and pins >= 2 and not routed:
                    count += 1
    except OSError:
        raise Missing("6_final.def")
    raise Missing("NETS section of 6_final.def")


def port_paths(pnr_dir, unit, scenes):
    """Slack of every pair of an input and an output joined without a register,
    at each corner for setup and hold, from the flow's final report hook."""
    path = pnr_dir / unit / "reports/asap7" / unit / "base/6_port_paths.rpt"
    try:
        lines = path.read_text().splitlines()
    except OSError:
        raise Missing(path.name)
    if not lines:
        raise Missing(f"header of {path.name}")
    match = re.fullmatch(r"port paths (\d+) scenes (.+)", lines[0])
    if not match:
        raise Missing(f"header of {path.name}")
    if match.group(2).split() != scenes:
        raise Missing(f"corners {' '.join(scenes)} in {path.name}")
    if lines[-1] != "end of port paths":
        raise Missing(f"end of {path.name}")

    checks = [(scene, delay) for delay in ("max", "min") for scene in scenes]
    pairs = {}
    for line in lines[1:-1]:
        match = re.fullmatch(r"path (\S+) (\S+) (\S+) (max|min) (?:(untimed)|slack (-?[0-9.]+) "
                             r"arrival (-?[0-9.]+) required (-?[0-9.]+))", line)
        if not match:
            raise Missing(f"line '{line}' of {path.name} unparsed")
        start, end, scene, delay, untimed, slack, _, required = match.groups()
        figures = pairs.setdefault((start, end), {})
        if (scene, delay) not in checks or (scene, delay) in figures:
            raise Missing(f"line '{line}' of {path.name} out of place")
        figures[(scene, delay)] = None if untimed else (float(slack), float(required))
    if len(pairs) != int(lines[0].split()[2]):
        raise Missing(f"paths of {path.name}")

    rows = []
    untimed = {check: [] for check in checks}
    failing = {check: [] for check in checks}
    for (start, end), figures in pairs.items():
        if len(figures) != len(checks):
            raise Missing(f"corners of {start} to {end} in {path.name}")
        row = [unit, start, end]
        for check in checks:
            figure = figures[check]
            if figure is None:
                row.append("untimed")
                untimed[check].append((start, end))
                continue
            row.append(f"{figure[0]:.1f}")
            if figure[0] < 0:
                failing[check].append((figure[0], start, end))
        required = figures[checks[0]]
        row.append("-" if required is None else f"{required[1]:.1f}")
        rows.append(row)

    # One line per corner and check, with the worst path
    faults = []
    for scene, delay in checks:
        kind = "setup" if delay == "max" else "hold"
        if untimed[(scene, delay)]:
            start, end = untimed[(scene, delay)][0]
            faults.append(f"{len(untimed[(scene, delay)])} paths from input to output untimed for "
                          f"{kind} at {scene}, first {start} to {end}")
        if failing[(scene, delay)]:
            slack, start, end = min(failing[(scene, delay)])
            faults.append(f"{len(failing[(scene, delay)])} paths from input to output with negative "
                          f"{kind} slack at {scene}, worst {slack:.1f} ps, {start} to {end}")
    return rows, faults


def unit_row(pnr_dir, unit, stated_latency, tolerance):
    base = pnr_dir / unit
    logs = base / "logs/asap7" / unit / "base"
    report_path = base / "reports/asap7" / unit / "base/6_finish.rpt"
    try:
        report = report_path.read_text()
    except OSError:
        raise Missing("6_finish.rpt")

    finish = metrics(logs / "6_report.json")
    route = metrics(logs / "5_2_route.json")
    hold_cells = 0
    for stage, prefix in (("4_1_cts.json", "cts"), ("5_1_grt.json", "globalroute")):
        hold_cells += int(metric(metrics(logs / stage), f"{prefix}__design__instance__count__hold_buffer"))

    cells = int(metric(finish, "finish__design__instance__count__stdcell")
                - metric(finish, "finish__design__instance__count__class:tap_cell"))
    setup = metric(finish, "finish__timing__setup__ws")
    hold = metric(finish, "finish__timing__hold__ws")
    setup_count = int(metric(finish, "finish__timing__drv__setup_violation_count"))
    hold_count = int(metric(finish, "finish__timing__drv__hold_violation_count"))
    drc = int(metric(route, "detailedroute__route__drc_errors"))
    setup_path = worst_path(report, "report_checks -path_delay max")
    hold_path = worst_path(report, "report_checks -path_delay min")
    early, late = clock_latency(base / "reports/asap7" / unit / "base/6_clock_latency.rpt")
    _, _, middle, branch = clock_branch(logs / "4_1_cts.log")
    unrouted = unrouted_nets(base / "results/asap7" / unit / "base/6_final.def")

    status = base / "equiv/status.txt"
    equivalence = status.read_text().strip() if status.is_file() else "missing"

    share = 100.0 * hold_cells / max(cells - hold_cells, 1)
    faults = []
    if setup < 0 or setup_count:
        faults.append(f"setup {setup:.1f} ps at {setup_path[0]}, {setup_path[1]} to {setup_path[2]}")
    if hold < 0 or hold_count:
        faults.append(f"hold {hold:.1f} ps at {hold_path[0]}, {hold_path[1]} to {hold_path[2]}")
    if unrouted:
        faults.append(f"{unrouted} unrouted nets")
    if drc:
        faults.append(f"{drc} router DRC violations")
    if equivalence != "proved":
        faults.append(f"equivalence {equivalence}")
    if share > HOLD_SHARE_LIMIT:
        faults.append(f"hold repair added {share:.1f} % of the cells")
    if middle > stated_latency and branch <= 0:
        faults.append(f"the unit's own tree has its middle at {middle:.1f} ps, past the stated "
                      f"{stated_latency:.0f} ps and its aim, so no branch could be given")
    if early < stated_latency - tolerance or late > stated_latency + tolerance:
        faults.append(f"clock at the sinks {early:.0f} to {late:.0f} ps with the chip branch, "
                      f"more than {tolerance:.0f} ps from the stated {stated_latency:.0f} ps")

    row = [unit, str(cells), f"{setup:.1f} {setup_path[0]}", f"{hold:.1f} {hold_path[0]}",
           f"{setup_count}/{hold_count}", str(unrouted), str(drc), equivalence,
           f"{hold_cells} ({share:.1f} %)", f"{branch:.0f}", f"{early:.0f}-{late:.0f}", minutes(base)]
    return row, faults


def print_table(rows):
    widths = [max(len(row[i]) for row in rows if i < len(row)) for i in range(len(rows[0]))]
    for row in rows:
        print("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: layout_report.py PNR_DIR UNIT...")
    pnr_dir = Path(sys.argv[1])
    figures = {}
    for name in ("clock_latency", "setup_uncertainty"):
        match = re.search(r"^set " + name + r" (\S+)", SDC.read_text(), re.M)
        if not match:
            sys.exit(f"layout: no {name} in the SDC")
        figures[name] = float(match.group(1))
    stated_latency = figures["clock_latency"]
    tolerance = figures["setup_uncertainty"]
    match = re.search(r"^export CORNERS\s*=\s*(.+)$", CONFIG.read_text(), re.M)
    if not match:
        sys.exit("layout: no CORNERS in the layout configuration")
    scenes = match.group(1).split()

    header = ["unit", "cells", "setup ps", "hold ps", "violations", "unrouted", "drc",
              "equivalence", "hold cells", "branch ps", "latency ps", "minutes"]
    rows = [header]
    failures = []
    port_rows = []
    for unit in sys.argv[2:]:
        try:
            row, faults = unit_row(pnr_dir, unit, stated_latency, tolerance)
        except Missing as missing:
            row, faults = [unit] + ["-"] * (len(header) - 1), [f"missing {missing}"]
        rows.append(row)
        failures += [f"{unit}: {fault}" for fault in faults]

        try:
            found, faults = port_paths(pnr_dir, unit, scenes)
            port_rows += found or [[unit, "none"]]
        except Missing as missing:
            port_rows.append([unit, "missing"])
            faults = [f"missing {missing}"]
        failures += [f"{unit}: {fault}" for fault in faults]

    print_table(rows)
    print(f"latency with the chip branch against the stated {stated_latency:.0f} ps within "
          f"{tolerance:.0f} ps, hold cells against a limit of {HOLD_SHARE_LIMIT:.0f} % of the cells "
          f"before repair")

    checks = [(scene, delay) for delay in ("max", "min") for scene in scenes]
    port_header = ["unit", "input", "output"]
    port_header += [f"{'setup' if delay == 'max' else 'hold'} {scene}" for scene, delay in checks]
    port_header.append(f"setup required {checks[0][0]}")
    print()
    print("Paths from an input to an output without a register, slack in ps")
    print_table([port_header] + port_rows)

    if failures:
        print()
        print("\n".join(failures))
        print("layout: FAILED")
        sys.exit(1)
    print("layout: every unit routed, clean and equal, with no negative slack")


if __name__ == "__main__":
    main()
