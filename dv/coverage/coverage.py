#!/usr/bin/env python3
"""Coverage exclusions and report of the top-level suite"""
import argparse
import fnmatch
import pathlib
import re
import subprocess
import sys


def read_exclusions(path):
    """Entries of (pattern, span, variant, arm, reason) from the exclusion list."""
    entries = []
    for number, line in enumerate(open(path), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split(None, 2)
        if len(fields) < 3:
            sys.exit(f"coverage: {path}:{number} needs a pattern, lines and a reason")
        pattern, lines, rest = fields[0], fields[1], fields[2].strip()
        if lines == "all":
            span = None
        else:
            first, _, last = lines.partition("-")
            if not (first.isdigit() and last.isdigit()):
                sys.exit(f"coverage: {path}:{number} lines must be all or first-last")
            span = (int(first), int(last))

        # optional module variant and branch arm ahead of the reason
        variant, arm = None, None
        while rest.startswith(("variant=", "arm=")):
            token, _, rest = rest.partition(" ")
            name, _, value = token.partition("=")
            if not value:
                sys.exit(f"coverage: {path}:{number} {name}= needs a value")
            if name == "variant":
                try:
                    variant = re.compile(value)
                except re.error as error:
                    sys.exit(f"coverage: {path}:{number} variant {value}: {error}")
            else:
                arm = value
            rest = rest.strip()
        if not rest:
            sys.exit(f"coverage: {path}:{number} needs a reason")
        entries.append((pattern, span, variant, arm, rest))
    return entries


def write_vlt(args):
    print("`verilator_config")
    for pattern, span, variant, arm, _reason in read_exclusions(args.exclusions):
        # Verilator can only switch off whole lines, so the report drops the narrower entries
        if variant or arm:
            continue
        lines = f" -lines {span[0]}-{span[1]}" if span else ""
        print(f'coverage_off -file "{pattern}"{lines}')
    return 0



def parse_dat(path):
    """Return (fields, count) for every point of a Verilator coverage data file."""
    points = []
    for number, line in enumerate(open(path, encoding="utf-8", errors="replace"), 1):
        if line.startswith("#") or not line.strip():
            continue
        if not line.startswith("C '"):
            raise ValueError(f"{path}:{number}: unparsed line")
        key, _, count = line[3:].rstrip("\n").rpartition("' ")
        fields = {}
        for item in key.split("\x01")[1:]:
            name, _, value = item.partition("\x02")
            fields[name] = value
        if not count.isdigit() or "f" not in fields or "t" not in fields:
            raise ValueError(f"{path}:{number}: unparsed line")
        points.append((fields, int(count)))
    return points


def source_lines(fields):
    lines = set()
    for token in fields.get("S", fields.get("l", "")).split(","):
        first, _, last = token.partition("-")
        if first.isdigit():
            lines.update(range(int(first), int(last if last.isdigit() else first) + 1))
    return lines or {int(fields["l"])}


def excluded(entries, path, line, variant="", arm=""):
    """True when an entry covers the point. variant is the module name that Verilator gives a
    parameterization (for example cie_aes_key_step__S2_Dz1) and arm the point's branch arm."""
    for pattern, span, entry_variant, entry_arm, _reason in entries:
        if not fnmatch.fnmatch(path, pattern) or not (span is None or span[0] <= line <= span[1]):
            continue
        if entry_variant and not entry_variant.fullmatch(variant):
            continue
        if entry_arm and entry_arm != arm:
            continue
        return True
    return False


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def read_cases(path):
    cases = []
    for line in open(path):
        fields = line.split()
        if fields and not fields[0].startswith("#"):
            cases.append((fields[0], fields[1]))
    return cases


def report_build(args, build, folder, entries, out, problems):
    results = pathlib.Path(folder) / "results"
    binary = pathlib.Path(folder) / "obj" / "Vcie_tb"
    if not binary.exists():
        problems.append(("broken", f"{build}: no coverage testbench {binary}, run make test"))
        print(f"coverage: {build}: no coverage testbench {binary}, run make test first")
        return

    # pick the data of every passing run of the last make test
    merged, failed, missing = [], [], []
    for name, seed_name in read_cases(args.cases):
        result = results / f"{name}.{seed_name}.result"
        data = results / f"{name}.{seed_name}.dat"
        if not result.exists():
            missing.append(f"{name}.{seed_name} not run")
        elif not result.read_text().startswith("PASS"):
            known = result.read_text().startswith("KNOWN")
            failed.append(f"{name}.{seed_name}" + (" (known failure)" if known else ""))
        elif not data.exists():
            missing.append(f"{name}.{seed_name} passed without coverage data")
        elif data.stat().st_mtime < binary.stat().st_mtime:
            missing.append(f"{name}.{seed_name} data older than the testbench")
        else:
            merged.append(data)
    print(f"coverage: {build}: {len(merged)} passing runs merged, {len(failed)} failed runs not counted"
          + (f": {', '.join(failed)}" if failed else ""))
    for text in missing:
        print(f"coverage: {build}: {text}")
    if missing:
        problems.append(("broken", f"{build}: {len(missing)} runs without usable coverage data"))
    if not merged:
        problems.append(("broken", f"{build}: no coverage data"))
        return

    # merge with verilator_coverage, then read the merged file
    folder_out = out / build
    folder_out.mkdir(parents=True, exist_ok=True)
    merged_file = folder_out / "merged.dat"
    status = subprocess.run(["verilator_coverage", "--write", str(merged_file), *map(str, merged)],
                            capture_output=True, text=True)
    if status.returncode != 0 or not merged_file.exists():
        problems.append(("broken", f"{build}: verilator_coverage could not merge the data"))
        print(status.stdout + status.stderr)
        return
    subprocess.run(["verilator_coverage", "--annotate", str(folder_out / "annotated"), "--annotate-min", "1",
                    str(merged_file)], capture_output=True, text=True)
    try:
        points = parse_dat(merged_file)
    except ValueError as error:
        problems.append(("broken", f"{build}: {error}"))
        print(f"coverage: {error}")
        return

    # sum every point over its instances
    lines, branches, covers = {}, {}, {}
    for fields, count in points:
        path = fields["f"]
        kind = fields["t"]
        if kind == "user":
            if fields.get("page", "").startswith("v_user/cie_cover_"):
                name = fields.get("h", "").split(".u_dut.", 1)[-1]
                covers[name] = covers.get(name, 0) + count
            continue
        variant = fields.get("page", "").rpartition("/")[2]
        if not path.startswith("rtl/") or excluded(entries, path, int(fields["l"]), variant,
                                                   fields.get("o", "")):
            continue
        # a line is hit when any block or branch arm holding it ran
        for line in source_lines(fields):
            lines[(path, line)] = lines.get((path, line), 0) + count
        if kind == "branch" or (kind == "line" and fields.get("o") != "block"):
            point = (path, int(fields["l"]), fields.get("n", ""), fields.get("o", ""), fields.get("page", ""))
            branches[point] = branches.get(point, 0) + count

    # per unit
    units = {}
    for (path, _line), count in lines.items():
        unit = units.setdefault(path.split("/")[1], [0, 0, 0, 0])
        unit[0] += count > 0
        unit[1] += 1
    for (path, *_rest), count in branches.items():
        unit = units.setdefault(path.split("/")[1], [0, 0, 0, 0])
        unit[2] += count > 0
        unit[3] += 1
    print(f"coverage: {build}: {'unit':8} {'lines':>22} {'branches':>22}")
    for name, (line_hit, line_total, branch_hit, branch_total) in sorted(units.items()):
        low = [kind for kind, hit, total in (("lines", line_hit, line_total),
                                            ("branches", branch_hit, branch_total))
               if total and percent(hit, total) < args.threshold]
        print(f"coverage: {build}: {name:8} {line_hit:6}/{line_total:<6} {percent(line_hit, line_total):5.1f}%"
              f" {branch_hit:6}/{branch_total:<6} {percent(branch_hit, branch_total):5.1f}%"
              + (f"  under {args.threshold:g}% ({', '.join(low)})" if low else ""))

    # whole build against the threshold
    line_hit = sum(count > 0 for count in lines.values())
    branch_hit = sum(count > 0 for count in branches.values())
    for kind, hit, total in (("lines", line_hit, len(lines)), ("branches", branch_hit, len(branches))):
        figure = percent(hit, total)
        verdict = "met" if total and figure >= args.threshold else "MISSED"
        print(f"coverage: {build}: {kind} {figure:.1f}% ({hit} of {total}), "
              f"threshold {args.threshold:g}% {verdict}")
        if verdict != "met":
            problems.append(("missed", f"{build} {kind} {figure:.1f}% under {args.threshold:g}%"))

    # cover points
    hit = sorted(name for name, count in covers.items() if count > 0)
    missed = sorted(name for name, count in covers.items() if count == 0)
    print(f"coverage: {build}: cover points {len(hit)} of {len(covers)} hit")
    for name in missed:
        print(f"coverage: {build}: cover point missed {name}")
    if not covers:
        problems.append(("broken", f"{build}: no cover points in the data"))
    elif missed:
        problems.append(("missed", f"{build}: {len(missed)} cover points missed"))

    # keep every missed line and branch for the reader
    with open(folder_out / "missed.txt", "w") as listing:
        for (path, line), count in sorted(lines.items()):
            if count == 0:
                listing.write(f"line {path}:{line}\n")
        for (path, line, column, kind, _page), count in sorted(branches.items()):
            if count == 0:
                listing.write(f"branch {path}:{line}:{column} {kind}\n")
        for name in missed:
            listing.write(f"cover {name}\n")
    with open(folder_out / "cover_points.txt", "w") as listing:
        for name, count in sorted(covers.items()):
            listing.write(f"{count:10} {name}\n")


def write_report(args):
    entries = read_exclusions(args.exclusions)
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    print(f"coverage: {len(entries)} exclusions in {args.exclusions}")
    for pattern, span, variant, arm, reason in entries:
        scope = ("lines %d-%d" % span if span else "all") + \
            (f" of {variant.pattern}" if variant else "") + (f", arm {arm}" if arm else "")
        print(f"coverage: excluded {pattern} {scope}: {reason}")
    problems = []
    verdict_file = out / "verdict.txt"
    verdict_file.write_text("broken\n")
    for item in args.build:
        build, _, folder = item.partition(":")
        report_build(args, build, folder, entries, out, problems)
    for kind, problem in problems:
        print(f"coverage: {'miss' if kind == 'missed' else 'cannot measure'}: {problem}")
    kinds = {kind for kind, _problem in problems}
    verdict = "broken" if "broken" in kinds else "missed" if kinds else "passed"
    verdict_file.write_text(verdict + "\n")
    print(f"coverage: {verdict.upper() if problems else verdict}, {len(problems)} misses, verdict in {verdict_file}")
    return 1 if problems else 0


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    vlt = commands.add_parser("vlt")
    vlt.add_argument("exclusions")
    report = commands.add_parser("report")
    report.add_argument("--threshold", type=float, default=90.0)
    report.add_argument("--out", required=True)
    report.add_argument("--exclusions", required=True)
    report.add_argument("--cases", required=True)
    report.add_argument("--build", action="append", required=True)
    args = parser.parse_args()
    if args.command == "vlt":
        return write_vlt(args)
    return write_report(args)


if __name__ == "__main__":
    sys.exit(main())
