#!/usr/bin/env python3
"""Area and timing report of one unit synthesized on its own."""

import argparse
import json
import re
import sys
from pathlib import Path

from report import ReportError, read_cell_areas, read_timing

SCREEN_PATHS = 5
FILE_PATHS = 25
GROUP_ROWS = 10


def log(message):
    print(f"unit report: {message}", flush=True)


def read_module_cells(stat_path):
    text = Path(stat_path).read_text()
    start = text.find("\n{\n")
    if start < 0:
        raise ReportError(f"no JSON document in {stat_path}")
    stat = json.loads(text[start:])
    return {name.lstrip("\\"): data["num_cells_by_type"] for name, data in stat["modules"].items()}


def module_total(modules, name, cell_areas, macros):
    area = 0.0
    cells = 0
    macro_count = 0
    for cell, count in modules[name].items():
        cell = cell.lstrip("\\")
        if cell in macros:
            macro_count += count
        elif cell in cell_areas:
            area += cell_areas[cell] * count
            cells += count
        elif cell in modules:
            sub = module_total(modules, cell, cell_areas, macros)
            area += sub[0] * count
            cells += sub[1] * count
            macro_count += sub[2] * count
        else:
            raise ReportError(f"cell type {cell} in {name} has no area")
    return area, cells, macro_count


def endpoint_kind(pin):
    return "port" if "/" not in pin else "register"


def signal_name(pin):
    """A register or port name without bit indices, flop suffix or pin."""
    name = pin.rsplit("/", 1)[0] if "/" in pin else pin
    name = re.sub(r"\$_\w+_$", "", name)
    return re.sub(r"\[\d+\]", "", name)


def port_rules(ports_path):
    counts = {}
    lines = Path(ports_path).read_text().splitlines()[1:]
    for line in lines:
        fields = line.split()
        if len(fields) < 5:
            raise ReportError(f"unparsed port line: {line}")
        counts[fields[3]] = counts.get(fields[3], 0) + 1
    return counts


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--unit", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--dir", required=True)
    parser.add_argument("--commit", required=True)
    parser.add_argument("--synth-seconds", type=int, required=True)
    parser.add_argument("--sta-seconds", type=int, required=True)
    parser.add_argument("--repair-seconds", type=int, required=True)
    args = parser.parse_args()

    out = Path(args.dir)
    libs = (out / "libs.txt").read_text().split()
    macros = set((out / "macros.txt").read_text().split())
    cell_areas = read_cell_areas(libs)
    modules = read_module_cells(out / "stat.json")
    if args.top not in modules:
        raise ReportError(f"no module {args.top} in {out / 'stat.json'}")
    timing = read_timing(out / "sta.log", args.build, "sta", reset=True)
    repaired = read_timing(out / "repair.log", args.build, "repair", reset=True)
    internal = read_timing(out / "repair.log", args.build, "repair-internal")
    rules = port_rules(out / "ports.txt")

    lines = []
    emit = lines.append
    emit(f"synth-unit {args.unit} {args.build}: module {args.top}, tree {args.commit}, "
         f"ASAP7 RVT slow corner, 2222 ps")
    emit(f"synth-unit {args.unit} {args.build}: run time synthesis {args.synth_seconds} s, "
         f"timing {args.sta_seconds} s, repair and timing {args.repair_seconds} s")

    # area of the unit and of the modules kept inside it
    area, cells, macro_count = module_total(modules, args.top, cell_areas, macros)
    emit(f"synth-unit {args.unit} {args.build}: standard-cell area {area:.1f} um^2, "
         f"{cells} cells, {macro_count} macros")
    for name in sorted(modules):
        if name == args.top or name in macros or "$" not in name:
            continue
        sub_area, sub_cells, sub_macros = module_total(modules, name, cell_areas, macros)
        instance = name.split("$", 1)[1]
        emit(f"synth-unit {args.unit} {args.build}:   of which {instance} {sub_area:.1f} um^2, "
             f"{sub_cells} cells, {sub_macros} macros")

    # port budgets
    summary = ", ".join(f"{count} {rule}" for rule, count in sorted(rules.items()))
    emit(f"synth-unit {args.unit} {args.build}: port budgets {summary} (ports.txt)")

    # timing before and after repair, then between registers and macros alone
    for title, data in (("after synthesis", timing), ("after repair", repaired),
                        ("after repair, register to register,", internal)):
        more = "+" if data["listed"] == data["failing"] and data["failing"] > 0 else ""
        if not data["paths"]:
            emit(f"synth-unit {args.unit} {args.build}: {title} no timed path")
            continue
        emit(f"synth-unit {args.unit} {args.build}: {title} worst slack "
             f"{data['worst_slack']:.1f} ps, {data['failing']}{more} failing endpoints, "
             f"tns {data['tns']:.1f} ps")
        for group, label in (("reset", "reset fan-out"), ("other", "other paths")):
            if f"{group}_listed" not in data:
                continue
            if not data[f"{group}_paths"]:
                emit(f"synth-unit {args.unit} {args.build}: {title} {label} no timed path")
                continue
            slack, start, end = data[f"{group}_paths"][0]
            emit(f"synth-unit {args.unit} {args.build}: {title} {label} worst slack "
                 f"{slack:.1f} ps, {data[f'{group}_failing']} failing of "
                 f"{data[f'{group}_listed']} listed endpoints, {start} -> {end}")
    groups = {}
    for slack, start, end in repaired["paths"]:
        if slack < 0:
            key = f"{endpoint_kind(start)} to {endpoint_kind(end)}"
            groups[key] = groups.get(key, 0) + 1
    if groups:
        text = ", ".join(f"{count} {key}" for key, count in sorted(groups.items()))
        emit(f"synth-unit {args.unit} {args.build}: failing endpoints by kind {text}")
    # failing endpoints grouped by start and end signal
    for label, data in (("group", repaired), ("internal group", internal)):
        signals = {}
        for slack, start, end in data["paths"]:
            if slack >= 0:
                continue
            key = (signal_name(start), signal_name(end))
            group = signals.setdefault(key, [0, slack])
            group[0] += 1
            group[1] = min(group[1], slack)
        ranked = sorted(signals.items(), key=lambda item: item[1][1])[:GROUP_ROWS]
        for (start, end), (count, slack) in ranked:
            emit(f"synth-unit {args.unit} {args.build}: {label} {slack:.1f} {start} -> {end}, "
                 f"{count} endpoints")
    screen = list(lines)
    for label, data in (("path", repaired), ("internal path", internal)):
        for index, (slack, start, end) in enumerate(data["paths"][:FILE_PATHS]):
            row = f"synth-unit {args.unit} {args.build}: {label} {slack:.1f} {start} -> {end}"
            lines.append(row)
            if index < SCREEN_PATHS:
                screen.append(row)

    print("\n".join(screen), flush=True)
    (out / "report.txt").write_text("\n".join(lines) + "\n")
    log(f"{args.unit} {args.build}: written to {out / 'report.txt'}")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (ReportError, OSError, KeyError, ValueError) as error:
        log(f"error: {error}")
        sys.exit(1)
