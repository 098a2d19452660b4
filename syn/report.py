#!/usr/bin/env python3
"""Area and timing report of one synthesized build."""

import argparse
import gzip
import json
import re
import sys
from pathlib import Path

UNITS = {
    "u_axi_front": "AXI front end",
    "u_region_lookup": "region lookup",
    "u_regfile": "register file",
    "u_tracker": "transaction tracker",
    "u_mem_port": "memory port",
    "u_keystore": "key store",
    "u_mdu": "masked derivation unit",
    "u_rng": "randomness unit",
    "u_pkc": "page-key cache",
    "u_aes_pipeline": "AES pipeline",
    "u_aes_side_arb": "AES side-lane arbiter",
    "u_reset_sync": "reset synchronizer",
    "u_ghash": "GHASH unit",
    "u_mde": "metadata engine",
    "u_mde.u_mdc": "metadata cache",
    "top": "top level",
    "port": "top-level port",
}

# units kept inside another unit, reported on their own rows
NESTED_UNITS = ["u_mde.u_mdc"]

# the masked derivation unit and the DRBG that feeds its masks
MASKED_PATHS = ["u_mdu", "u_rng.u_drbg"]
MASKED_LIMIT = 0.15
PATH_ROWS = 25


class ReportError(Exception):
    pass


def log(message):
    print(f"report: {message}", flush=True)


def read_cell_areas(lib_paths):
    """Map every liberty cell name to its area."""
    areas = {}
    cell_re = re.compile(r'^\s*cell\s*\(\s*"?([\w$]+)"?\s*\)')
    area_re = re.compile(r"^\s*area\s*:\s*([0-9.eE+-]+)")
    for path in lib_paths:
        opener = gzip.open if path.endswith(".gz") else open
        with opener(path, "rt") as lib:
            cell = None
            for line in lib:
                match = cell_re.match(line)
                if match:
                    cell = match.group(1)
                    continue
                match = area_re.match(line)
                if match and cell is not None and cell not in areas:
                    areas[cell] = float(match.group(1))
    if not areas:
        raise ReportError("no cell areas found in the libraries")
    return areas


def instance_path(module):
    """Turn a kept module name into its instance path below the top."""
    if module == "cie_top":
        return "top"
    match = re.fullmatch(r"\w+\$cie_top\.([\w.\[\]]+)", module)
    if not match:
        raise ReportError(f"unexpected module name {module}")
    return match.group(1)


def read_areas(stat_path, cell_areas, macros):
    """Per instance path: own standard-cell area and cells, macros, children."""
    # the liberty reader logs ahead of the JSON document
    text = Path(stat_path).read_text()
    start = text.find("\n{\n")
    if start < 0:
        raise ReportError(f"no JSON document in {stat_path}")
    stat = json.loads(text[start:])
    modules = {}
    for name, data in stat["modules"].items():
        modules[name.lstrip("\\")] = data["num_cells_by_type"]
    paths = {instance_path(name): name for name in modules}
    result = {}
    for path, module in paths.items():
        std_area = 0.0
        std_cells = 0
        macro_count = {}
        children = []
        for cell, count in modules[module].items():
            cell = cell.lstrip("\\")
            if cell in macros:
                macro_count[cell] = macro_count.get(cell, 0) + count
            elif cell in cell_areas:
                std_area += cell_areas[cell] * count
                std_cells += count
            elif cell in modules:
                children.append(instance_path(cell))
            else:
                raise ReportError(f"cell type {cell} in {module} has no area")
        result[path] = {
            "std_area": std_area,
            "std_cells": std_cells,
            "macros": macro_count,
            "children": children,
        }
    return result


def unit_total(areas, path):
    own = areas[path]
    total = {
        "std_area": own["std_area"],
        "std_cells": own["std_cells"],
        "macros": dict(own["macros"]),
    }
    for child in own["children"]:
        sub = unit_total(areas, child)
        total["std_area"] += sub["std_area"]
        total["std_cells"] += sub["std_cells"]
        for macro, count in sub["macros"].items():
            total["macros"][macro] = total["macros"].get(macro, 0) + count
    return total


def pin_unit(pin):
    if "/" not in pin:
        return "port"
    parts = pin.split("/")
    for nested in NESTED_UNITS:
        if ".".join(parts[:nested.count(".") + 1]) == nested:
            return nested
    return parts[0] if parts[0] in UNITS else "top"


def check_units(areas):
    """Fail when a unit of the table was not kept or an unknown unit was."""
    expected = {path for path in UNITS if path not in ("top", "port") and "." not in path}
    kept = set(areas["top"]["children"])
    missing = sorted(expected - kept)
    unknown = sorted(kept - expected)
    if missing:
        raise ReportError(f"units missing from the netlist: {', '.join(missing)}")
    if unknown:
        raise ReportError(f"units without a name in the report: {', '.join(unknown)}")
    for nested in NESTED_UNITS + MASKED_PATHS:
        parent = nested.rsplit(".", 1)[0]
        if "." in nested and nested not in areas.get(parent, {}).get("children", []):
            raise ReportError(f"{nested} was not kept as its own module")


def read_timing(sta_log, build, tool, reset=False):
    prefix = f"{tool} {build}: "
    summary = {"paths": [], "reset_paths": [], "other_paths": []}
    patterns = [
        (re.compile(r"reset pins (\d+)$"), "reset_pins"),
        (re.compile(r"reset port loads (\d+)$"), "reset_port_loads"),
        (re.compile(r"(reset|other) worst path$"), None),
        (re.compile(r"reset listed (\d+) endpoints, (\d+) failing$"), "reset_listed"),
        (re.compile(r"other listed (\d+) endpoints, (\d+) failing$"), "other_listed"),
        (re.compile(r"registers (\d+)$"), "registers"),
        (re.compile(r"worst path$"), None),
        (re.compile(r"repair_design$"), None),
        (re.compile(r"cells (\d+) before repair, (\d+) after$"), "cells"),
        (re.compile(r"worst slack (-?[0-9.]+)$"), "worst_slack"),
        (re.compile(r"tns (-?[0-9.]+)$"), "tns"),
        (re.compile(r"listed (\d+) endpoints, (\d+) failing$"), "listed"),
        (re.compile(r"done$"), "done"),
    ]
    path_re = re.compile(r"(?:(reset|other) )?path (-?[0-9.]+) (\S+) (\S+)$")
    for line in Path(sta_log).read_text().splitlines():
        if not line.startswith(prefix):
            continue
        body = line[len(prefix):]
        match = path_re.match(body)
        if match:
            group, slack, start, end = match.groups()
            summary[f"{group}_paths" if group else "paths"].append((float(slack), start, end))
            continue
        for pattern, key in patterns:
            match = pattern.match(body)
            if match:
                if key in ("listed", "reset_listed", "other_listed"):
                    summary[key] = int(match.group(1))
                    summary[key.replace("listed", "failing")] = int(match.group(2))
                elif key == "cells":
                    summary["cells_before"] = int(match.group(1))
                    summary["cells_after"] = int(match.group(2))
                elif key == "done":
                    summary["done"] = True
                elif key:
                    summary[key] = float(match.group(1))
                break
        else:
            raise ReportError(f"unparsed timing line: {line}")
    required = ["registers", "worst_slack", "tns", "listed", "done"]
    if tool == "repair":
        required.append("cells_before")
    if reset:
        required += ["reset_pins", "reset_listed", "other_listed"]
    for key in required:
        if key not in summary:
            raise ReportError(f"timing log {sta_log} has no {key} line")
    if len(summary["paths"]) != summary["listed"]:
        raise ReportError("timing log path count does not match its summary")
    for group in ("reset", "other"):
        if reset and len(summary[f"{group}_paths"]) != summary[f"{group}_listed"]:
            raise ReportError(f"timing log {group} path count does not match its summary")
        if not reset and (summary[f"{group}_paths"] or f"{group}_listed" in summary):
            raise ReportError(f"timing log {sta_log} has {group} paths under {prefix.strip()}")
    return summary


def emit_timing(emit, timing, title):
    emit(title)
    emit("")
    emit(f"Worst slack {timing['worst_slack']:.1f} ps, total negative slack {timing['tns']:.1f} ps, "
         f"{timing['failing']} failing endpoints among the {timing['listed']} worst listed, "
         f"{int(timing['registers'])} registers.")
    emit("")
    emit("Path groups")
    emit("")
    emit(f"| {'Group':<14} | {'Worst':>10} | {'Failing':>7} | {'Listed':>6} | Worst path |")
    emit(f"|{'-' * 16}|{'-' * 12}|{'-' * 9}|{'-' * 8}|{'-' * 12}|")
    for label, key in (("all paths", ""), ("reset fan-out", "reset_"), ("other paths", "other_")):
        paths = timing[f"{key}paths"]
        if paths:
            slack, start, end = paths[0]
            emit(f"| {label:<14} | {slack:>10.1f} | {timing[key + 'failing']:>7} "
                 f"| {timing[key + 'listed']:>6} | {start} -> {end} |")
        else:
            emit(f"| {label:<14} | {'-':>10} | {0:>7} | {0:>6} | no timed path |")
    emit("")
    emit(f"The reset fan-out holds the paths from the synchronizer's output to data pins and ports. "
         f"The {timing['reset_pins']:.0f} clear and preset pins are not timed, and rst_ni reaches "
         f"{timing['reset_port_loads']:.0f} of them in the synchronizer and no other pin.")
    emit("")
    groups = {}
    for slack, start, end in timing["paths"]:
        if slack >= 0:
            continue
        key = (pin_unit(start), pin_unit(end))
        group = groups.setdefault(key, {"count": 0, "worst": (slack, start, end)})
        group["count"] += 1
        if slack < group["worst"][0]:
            group["worst"] = (slack, start, end)
    if groups:
        emit("Failing endpoints by start and end unit")
        emit("")
        emit(f"| {'From':<22} | {'To':<22} | {'Endpoints':>9} | {'Worst':>8} | Worst path |")
        emit(f"|{'-' * 24}|{'-' * 24}|{'-' * 11}|{'-' * 10}|{'-' * 12}|")
        for (start_unit, end_unit), group in sorted(groups.items(), key=lambda item: item[1]["worst"][0]):
            slack, start, end = group["worst"]
            emit(f"| {UNITS.get(start_unit, start_unit):<22} | {UNITS.get(end_unit, end_unit):<22} "
                 f"| {group['count']:>9} | {slack:>8.1f} | {start} -> {end} |")
        emit("")
    emit(f"Worst {PATH_ROWS} endpoints")
    emit("")
    emit(f"| {'Slack':>8} | Start | End |")
    emit(f"|{'-' * 10}|{'-' * 7}|{'-' * 5}|")
    for slack, start, end in timing["paths"][:PATH_ROWS]:
        emit(f"| {slack:>8.1f} | {start} | {end} |")
    emit("")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--dir", required=True)
    parser.add_argument("--synth-seconds", type=int, required=True)
    parser.add_argument("--sta-seconds", type=int, required=True)
    parser.add_argument("--repair-seconds", type=int, required=True)
    parser.add_argument("--check-masked", action="store_true")
    args = parser.parse_args()

    out = Path(args.dir)
    libs = (out / "libs.txt").read_text().split()
    macros = set((out / "macros.txt").read_text().split())
    cell_areas = read_cell_areas(libs)
    missing = sorted(macros - set(cell_areas))
    if missing:
        raise ReportError(f"no area for macros {missing}")
    areas = read_areas(out / "stat.json", cell_areas, macros)
    timing = read_timing(out / "sta.log", args.build, "sta", reset=True)
    repaired = read_timing(out / "repair.log", args.build, "repair", reset=True)
    for data, log_name in ((timing, "sta.log"), (repaired, "repair.log")):
        if "reset_port_loads" not in data:
            raise ReportError(f"{log_name} has no check of the loads of rst_ni")

    lines = []
    emit = lines.append
    total_seconds = args.synth_seconds + args.sta_seconds + args.repair_seconds
    emit(f"Caen-IME {args.build} build, ASAP7 RVT slow corner (SS, 0.63 V, 100 C), 2222 ps clock")
    emit("")
    emit(f"Run time: synthesis {args.synth_seconds} s, timing {args.sta_seconds} s, "
         f"repair and timing {args.repair_seconds} s, total {total_seconds} s")
    emit("")

    # area per unit, a nested unit on its own row and out of its parent
    check_units(areas)
    top_children = [child for child in areas["top"]["children"]]
    rows = []
    for path in top_children + NESTED_UNITS + ["top"]:
        if path == "top":
            total = {
                "std_area": areas["top"]["std_area"],
                "std_cells": areas["top"]["std_cells"],
                "macros": dict(areas["top"]["macros"]),
            }
        else:
            total = unit_total(areas, path)
        for nested in NESTED_UNITS:
            if nested.rsplit(".", 1)[0] == path:
                sub = unit_total(areas, nested)
                total["std_area"] -= sub["std_area"]
                total["std_cells"] -= sub["std_cells"]
                for macro, count in sub["macros"].items():
                    total["macros"][macro] -= count
                    if total["macros"][macro] == 0:
                        del total["macros"][macro]
        rows.append((path, total))
    design_std = sum(total["std_area"] for _, total in rows)
    design_cells = sum(total["std_cells"] for _, total in rows)
    emit("Standard-cell area per unit (um^2)")
    emit("")
    emit(f"| {'Unit':<28} | {'Instance':<16} | {'Cells':>8} | {'Area':>10} | {'Share':>6} | {'Macros':>6} |")
    emit(f"|{'-' * 30}|{'-' * 18}|{'-' * 10}|{'-' * 12}|{'-' * 8}|{'-' * 8}|")
    for path, total in sorted(rows, key=lambda row: -row[1]["std_area"]):
        name = UNITS[path]
        if any(nested.rsplit(".", 1)[0] == path for nested in NESTED_UNITS):
            name += " (own)"
        share = 100.0 * total["std_area"] / design_std
        macro_count = sum(total["macros"].values())
        emit(f"| {name:<28} | {path:<16} | {total['std_cells']:>8} | {total['std_area']:>10.1f} "
             f"| {share:>5.1f}% | {macro_count:>6} |")
    emit(f"| {'total':<28} | {'':<16} | {design_cells:>8} | {design_std:>10.1f} | {100.0:>5.1f}% "
         f"| {sum(sum(t['macros'].values()) for _, t in rows):>6} |")
    emit("")
    for path in MASKED_PATHS:
        if "." in path and path in areas:
            sub = unit_total(areas, path)
            emit(f"Of the {UNITS[path.split('.')[0]]}, {path} takes {sub['std_cells']} cells "
                 f"and {sub['std_area']:.1f} um^2.")
    emit("")

    # macros
    macro_totals = {}
    for _, total in rows:
        for macro, count in total["macros"].items():
            macro_totals[macro] = macro_totals.get(macro, 0) + count
    macro_area = 0.0
    emit("Macros")
    emit("")
    emit(f"| {'Macro':<20} | {'Count':>5} | {'Area each':>9} | {'Area':>9} | {'Units':<40} |")
    emit(f"|{'-' * 22}|{'-' * 7}|{'-' * 11}|{'-' * 11}|{'-' * 42}|")
    for macro in sorted(macro_totals):
        count = macro_totals[macro]
        users = ", ".join(UNITS.get(path, path) for path, total in rows if macro in total["macros"])
        macro_area += count * cell_areas[macro]
        emit(f"| {macro:<20} | {count:>5} | {cell_areas[macro]:>9.1f} | "
             f"{count * cell_areas[macro]:>9.1f} | {users:<40} |")
    emit(f"| {'total':<20} | {sum(macro_totals.values()):>5} | {'':>9} | {macro_area:>9.1f} | {'':<40} |")
    emit("")

    # masked unit ratio
    masked_area = 0.0
    for path in MASKED_PATHS:
        if path not in areas:
            raise ReportError(f"no module kept for {path}")
        masked_area += unit_total(areas, path)["std_area"]
    ratio = masked_area / design_std
    emit(f"Masked derivation unit plus the Trivium DRBG (u_mdu and u_rng.u_drbg with its "
         f"Trivium cores): {masked_area:.1f} um^2, {100.0 * ratio:.1f}% of the standard-cell "
         f"area, limit {100.0 * MASKED_LIMIT:.0f}% on the small build.")
    emit("")

    # timing of the netlist as synthesized, then after repair_design
    emit_timing(emit, timing, "Setup timing after synthesis, data pins only "
                "(recovery and removal off, reset tree unbuffered)")
    emit_timing(emit, repaired, "Setup timing after repair_design (buffering and sizing for "
                "slew and capacitance, cells unplaced, no wire load)")
    emit(f"repair_design took the netlist from {repaired['cells_before']} to "
         f"{repaired['cells_after']} cells.")
    emit("")
    text = "\n".join(lines)
    print(text)
    (out / "report.txt").write_text(text + "\n")
    log(f"{args.build}: written to {out / 'report.txt'}")

    if args.check_masked and ratio >= MASKED_LIMIT:
        log(f"{args.build}: masked derivation unit and DRBG take {100.0 * ratio:.1f}%, "
            f"limit {100.0 * MASKED_LIMIT:.0f}%")
        return 1
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (ReportError, OSError, KeyError, ValueError) as error:
        log(f"error: {error}")
        sys.exit(1)
