#!/usr/bin/env python3
"""Draw RTL lines with shuf and give each a fault from a fixed operator list.

Appends rows to mutants.tsv; existing rows are never changed.
"""
import argparse
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.tsv"

# fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("eq_to_ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne_to_eq", r"!=", "=="),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("drop_not", r"!(?!=)", ""),
    ("lt_to_le", r"(?<![<=])<(?![<=])", "<="),
    ("gt_to_ge", r"(?<![>=-])>(?![>=])", ">="),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("plus_to_minus", r"\+ 1'b1|\+ 1\b", "- 1'b1"),
    ("xor_to_or", r"\^", "|"),
    ("bitand_to_bitor", r"(?<![&])&(?![&])", "|"),
    ("invert_rhs", r"<= (?!')([a-z_][a-z0-9_\.\[\]:]*);", None),
]

CONTROL = re.compile(r"valid|ready|state|_q\b.*<=|\bif\b|enable|count|ptr|full|empty|free|busy|last|head|tail|wait|start|done|grant|pend")
SKIP = re.compile(r"^\s*(//|module|endmodule|import|input|output|logic|typedef|localparam|parameter|assert|assume|cover|bind|`|\)|\(|end|begin|else\s*begin|always|case|default:\s*$)")


# first test tried per unit; builds alternate by row so both builds see faults
UNIT_TESTS = [
    ("rtl/aes/", "aes"),
    ("rtl/rng/", "rng"),
    ("rtl/mdu/", "mdu"),
    ("rtl/ghash/", "ghash"),
    ("rtl/mdc/", "mdc"),
    ("rtl/regs/cie_regfile", "reg_access"),
    ("rtl/regs/cie_region_lookup", "metadata_area"),
    ("rtl/regs/cie_fault_log", "regs"),
    ("rtl/regs/cie_lockdown", "regs"),
    ("rtl/regs/cie_counters", "regs"),
    ("rtl/mem/", "mem_errors"),
    ("rtl/tracker/cie_tracker_xts", "xts_traffic"),
    ("rtl/tracker/cie_tracker_land", "mixed_return_paths"),
    ("rtl/tracker/cie_tracker_stream", "mixed_return_paths"),
    ("rtl/tracker/", "same_line_races"),
    ("rtl/front/", "random_traffic"),
    ("rtl/keys/", "xts_zeroize_during_activation"),
    ("rtl/pkc/cie_pkc_tagger", "pkc"),
    ("rtl/pkc/", "xts_zeroize_during_derivation"),
]


def catching_test(path, row, chosen=None):
    build = "large" if row % 2 else "small"
    if chosen:
        return f"{chosen}:{build}"
    for prefix, test in UNIT_TESTS:
        if path.startswith(prefix):
            return f"{test}:{build}"
    raise SystemExit(f"no catching test for {path}")


def drawn_before(existing):
    lines = set()
    for row in existing:
        fields = row.split("\t")
        if row.startswith("M") and len(fields) > 5:
            lines.add((fields[2], fields[5]))
    return lines


def candidates(files, match, taken):
    rows = []
    for path in files:
        text = (ROOT / path).read_text().splitlines()
        for number, line in enumerate(text, 1):
            if SKIP.match(line) or len(line.strip()) < 6:
                continue
            if match and not re.search(match, line):
                continue
            if (path, line.strip()) in taken:
                continue
            for name, pattern, new in OPERATORS:
                if re.search(pattern, line):
                    rows.append((path, number, line))
                    break
    return rows


def mutate(line):
    for name, pattern, new in OPERATORS:
        match = re.search(pattern, line)
        if not match:
            continue
        if new is None:
            mutated = line[:match.start(1)] + "~(" + match.group(1) + ")" + line[match.end(1):]
        else:
            mutated = line[:match.start()] + new + line[match.end():]
        return name, mutated
    return None, line


def shuf(items, count, seed):
    text = "\n".join(f"{i}" for i in range(len(items))) + "\n"
    source = subprocess.run(["bash", "-c", f"yes '{seed}' | head -c 1048576"], capture_output=True).stdout
    seed_file = ROOT / "build" / "mutant_seed.bin"
    seed_file.parent.mkdir(exist_ok=True)
    seed_file.write_bytes(source)
    out = subprocess.run(["shuf", "-n", str(count), f"--random-source={seed_file}"],
                         input=text, capture_output=True, text=True, check=True).stdout
    return [items[int(i)] for i in out.split()]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", required=True, help="readable seed name of this draw")
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--match", help="draw only lines matching this regular expression")
    parser.add_argument("--test", help="catching test of every drawn row, instead of the unit's default")
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()

    # a line already in the table is never drawn again
    existing = TABLE.read_text().splitlines() if TABLE.exists() else []
    rows = candidates(args.files, args.match, drawn_before(existing))
    control = [r for r in rows if CONTROL.search(r[2])]
    other = [r for r in rows if not CONTROL.search(r[2])]
    half = args.count // 2
    drawn = shuf(control, half, args.seed + "-control") + shuf(other, args.count - half, args.seed + "-data")

    next_id = max((int(line.split("\t")[0][1:]) for line in existing if line.startswith("M")), default=0)
    with TABLE.open("a") as table:
        if not existing:
            table.write("# Deliberate test bugs: one-line RTL faults, each applied to a copy of the tree, never to the product.\n")
            table.write("# Columns: id, kind, file, line, operator, old text, new text, catching test. Rows are appended by draw.py only.\n")
        for path, number, line in drawn:
            name, mutated = mutate(line)
            kind = "control" if CONTROL.search(line) else "data"
            next_id += 1
            test = catching_test(path, next_id, args.test)
            table.write("\t".join([f"M{next_id:02d}", kind, path, str(number), name,
                                   line.strip(), mutated.strip(), test]) + "\n")
            print(f"drew M{next_id:02d} {path}:{number} {name}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
