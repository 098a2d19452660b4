#!/usr/bin/env python3
"""Port budgets of every unit of cie_top, written as one SDC per unit."""

import argparse
import json
import sys
from pathlib import Path

# top-level ports that are not timed as data
CLOCK_PORT = "clk_i"
RESET_PORT = "rst_ni"
ASYNC_PORTS = {"trng_ime_bit_i"}
RESET_SYNC_INSTANCE = "u_reset_sync"

# cells whose outputs count as registered
REGISTER_TYPES = ("$dff", "$adff", "$aldff", "$sdff", "$dffe", "$adffe", "$aldffe", "$sdffe",
                  "$sdffce", "$dffsr", "$dffsre")


class PortError(Exception):
    pass


def log(message):
    print(f"unit ports: {message}", flush=True)


def read_units(path):
    units = []
    for line in Path(path).read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        fields = line.split()
        if len(fields) < 3:
            raise PortError(f"{path}: unit line without a title: {line}")
        units.append({"name": fields[0], "instance": fields[1], "title": " ".join(fields[2:])})
    if not units:
        raise PortError(f"{path}: no unit listed")
    return units


def registered_bits(module, macros):
    """Bits driven straight from a flop, a clocked read port or a macro output."""
    bits = set()
    for cell in module["cells"].values():
        kind = cell["type"]
        if kind in REGISTER_TYPES:
            bits.update(bit for bit in cell["connections"]["Q"] if isinstance(bit, int))
        elif kind == "$memrd_v2" and "1" in str(cell["parameters"].get("CLK_ENABLE", "0")):
            bits.update(bit for bit in cell["connections"]["DATA"] if isinstance(bit, int))
        elif kind in macros:
            for port, direction in cell["port_directions"].items():
                if direction == "output":
                    bits.update(bit for bit in cell["connections"][port] if isinstance(bit, int))
    return bits


def classify(design, units, macros):
    modules = design["modules"]
    top = modules.get("cie_top")
    if top is None:
        raise PortError("no cie_top module in the design dump")
    cells = top["cells"]

    # drivers of every net bit of the top level
    drivers = {}
    for name, port in top["ports"].items():
        if port["direction"] == "input":
            for bit in port["bits"]:
                drivers[bit] = ("top", name)
    for cell_name, cell in cells.items():
        for port, direction in cell["port_directions"].items():
            if direction == "output":
                for index, bit in enumerate(cell["connections"][port]):
                    if isinstance(bit, int):
                        drivers[bit] = ("cell", cell_name, port, index)

    # loads of every net bit of the top level
    loads = {}
    for name, port in top["ports"].items():
        if port["direction"] == "output":
            for bit in port["bits"]:
                loads.setdefault(bit, []).append(("top", name))
    for cell_name, cell in cells.items():
        for port, direction in cell["port_directions"].items():
            if direction == "input":
                for bit in cell["connections"][port]:
                    if isinstance(bit, int):
                        loads.setdefault(bit, []).append(("cell", cell_name, port))

    # registered output bits of every unit, in the unit's own numbering
    unit_cells = {unit["instance"] for unit in units}
    registered = {}
    for cell_name, cell in cells.items():
        if cell_name in unit_cells or cell_name == RESET_SYNC_INSTANCE:
            registered[cell_name] = registered_bits(modules[cell["type"]], macros)

    def driver_registered(driver):
        kind, cell_name, port, index = driver
        if cell_name not in registered:
            return False
        module = modules[cells[cell_name]["type"]]
        return module["ports"][port]["bits"][index] in registered[cell_name]

    result = {}
    for unit in units:
        instance = unit["instance"]
        if instance not in cells:
            raise PortError(f"unit {unit['name']}: no instance {instance} in cie_top")
        cell = cells[instance]
        module_name = cell["type"]
        ports = []
        for port, direction in cell["port_directions"].items():
            kinds = set()
            reset_kinds = set()
            sources = set()
            for bit in cell["connections"][port]:
                if not isinstance(bit, int):
                    kinds.add("constant")
                    continue
                if direction == "input":
                    driver = drivers.get(bit)
                    if driver is None:
                        kinds.add("undriven")
                    elif driver[0] == "top":
                        name = driver[1]
                        if name == CLOCK_PORT:
                            kinds.add("clock")
                        elif name == RESET_PORT:
                            raise PortError(f"unit {unit['name']}: {port} takes {RESET_PORT} "
                                            f"ahead of {RESET_SYNC_INSTANCE}")
                        elif name in ASYNC_PORTS:
                            kinds.add("asynchronous")
                        else:
                            kinds.add("io")
                        sources.add(name)
                    elif driver[1] == RESET_SYNC_INSTANCE:
                        kinds.add("reset")
                        reset_kinds.add("unit-registered" if driver_registered(driver) else "unit")
                        sources.add(f"{driver[1]}.{driver[2]}")
                    elif driver[1] in unit_cells:
                        kinds.add("unit-registered" if driver_registered(driver) else "unit")
                        sources.add(f"{driver[1]}.{driver[2]}")
                    else:
                        kinds.add("unit")
                        sources.add("top-level logic")
                else:
                    for load in loads.get(bit, []):
                        if load[0] == "top":
                            kinds.add("io")
                            sources.add(load[1])
                        else:
                            kinds.add("unit")
                            target = load[1] if load[1] in unit_cells else "top-level logic"
                            sources.add(target if target == "top-level logic"
                                        else f"{load[1]}.{load[2]}")
                    if not loads.get(bit):
                        kinds.add("unloaded")
            ports.append({"name": port, "direction": direction,
                          "width": len(cell["connections"][port]),
                          "kinds": kinds, "reset_kinds": reset_kinds,
                          "sources": sorted(sources)})
        result[unit["name"]] = {"module": module_name, "ports": ports}
    return result


def budget(port, period):
    """Rule, and the delay outside the unit in ps, of one port."""
    kinds = port["kinds"] - {"constant"}
    if not kinds:
        return "constant", None
    for special in ("clock", "reset", "asynchronous"):
        if special in kinds and kinds != {special}:
            raise PortError(f"port {port['name']} mixes {special} with {sorted(kinds)}")
    if kinds in ({"clock"}, {"asynchronous"}):
        return kinds.pop(), None
    if "undriven" in kinds:
        raise PortError(f"input {port['name']} has undriven bits")
    if port["direction"] == "output" and kinds == {"unloaded"}:
        return "unloaded", None
    kinds.discard("unloaded")

    # the synchronized reset is budgeted by the synchronizer's output
    if kinds == {"reset"}:
        kinds = port["reset_kinds"]
        rule = "reset"
    else:
        rule = None

    # the tightest budget of any bit holds for the whole port
    delays = []
    for kind in kinds:
        if kind == "io":
            delays.append(("io", period / 3.0))
        elif kind == "unit-registered":
            delays.append(("unit-registered", 0.0))
        elif kind == "unit":
            delays.append(("unit", period / 2.0))
        else:
            raise PortError(f"port {port['name']} has bits of kind {kind}")
    kind, delay = max(delays, key=lambda item: item[1])
    return rule or kind, delay


def write_unit(out_dir, unit, info, period):
    unit_dir = out_dir / unit["name"]
    unit_dir.mkdir(parents=True, exist_ok=True)
    sdc = [f"# {unit['title']} ({unit['instance']}) alone at {period:g} ps",
           "",
           f"create_clock -name core_clock -period {period:g} [get_ports {CLOCK_PORT}]",
           "set_load 3.898 [all_outputs]",
           ""]
    table = []
    counts = {}
    clocks = 0
    for port in info["ports"]:
        rule, delay = budget(port, period)
        counts[rule] = counts.get(rule, 0) + 1
        name = port["name"]
        command = None
        if rule == "clock":
            clocks += 1
        elif rule == "asynchronous":
            command = f"set_false_path -from [get_ports {{{name}}}]"
        elif rule in ("constant", "unloaded"):
            pass
        elif port["direction"] == "input":
            command = (f"set_input_delay {delay:.1f} -clock core_clock [get_ports {{{name}}}]\n"
                       f"set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [get_ports {{{name}}}]")
            if rule == "reset":
                command += ("\n# Leave reset release at the clear and preset pins to the reset tree "
                            "of placement.\n"
                            f"set_false_path -from [get_ports {{{name}}}] "
                            "-to [all_registers -async_pins]")
        else:
            command = f"set_output_delay {delay:.1f} -clock core_clock [get_ports {{{name}}}]"
        if command:
            sdc.append(command)
        delay_text = "-" if delay is None else f"{delay:.1f}"
        table.append(f"{port['direction']:<6} {name:<40} {port['width']:>5} {rule:<16} "
                     f"{delay_text:>7} {', '.join(port['sources'])}")
    if clocks != 1:
        raise PortError(f"unit {unit['name']}: {clocks} ports driven by {CLOCK_PORT}")
    (unit_dir / "unit.sdc").write_text("\n".join(sdc) + "\n")
    header = (f"{'dir':<6} {'port':<40} {'width':>5} {'rule':<16} {'outside':>7} "
              "connected to")
    (unit_dir / "ports.txt").write_text("\n".join([header] + table) + "\n")
    (unit_dir / "module.txt").write_text(info["module"] + "\n")
    summary = ", ".join(f"{count} {rule}" for rule, count in sorted(counts.items()))
    log(f"{unit['name']}: {len(info['ports'])} ports ({summary})")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--design", required=True)
    parser.add_argument("--units", required=True)
    parser.add_argument("--macros", required=True)
    parser.add_argument("--period", type=float, required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    units = read_units(args.units)
    macros = set(Path(args.macros).read_text().split())
    design = json.loads(Path(args.design).read_text())
    result = classify(design, units, macros)
    out_dir = Path(args.out)
    for unit in units:
        write_unit(out_dir, unit, result[unit["name"]], args.period)
    (out_dir / "ports.done").write_text("\n".join(unit["name"] for unit in units) + "\n")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (PortError, OSError, KeyError, ValueError) as error:
        log(f"error: {error}")
        sys.exit(1)
