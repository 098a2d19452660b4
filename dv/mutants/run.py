#!/usr/bin/env python3
"""Apply each deliberate test bug of mutants.tsv to a copy of the tree and run its catching test.

With --check, only report where each row's line is, and with --follow, also
write back the line numbers of rows whose text is found exactly once.
"""
import concurrent.futures
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = pathlib.Path(os.environ.get("MUTANT_TABLE", ROOT / "dv/mutants/mutants.tsv"))
KNOWN = ROOT / "dv/mutants/known_survivors.txt"
SEQ = ROOT / "dv/mutants/seq"
WORK = ROOT / "build/mutants"

# unit testbenches and the make variable that picks their build
UNIT_BENCHES = {
    "aes": "AES_TEST_BUILDS",
    "rng": "RNG_TEST_BUILDS",
    "mdu": "MDU_BUILDS",
    "ghash": "GHASH_TEST_BUILDS",
    "mdc": "MDC_BUILDS",
    "mde": "MDE_BUILDS",
    "pkc": "PKC_TEST_BUILDS",
    "regs": "REGS_TEST_BUILDS",
    "trk": "TRK_TEST_BUILDS",
}

# Wall-clock limit of one unit bench run. Passing it is no kill, because only
# a failed check or the bench's own cycle watchdog counts.
UNIT_TIMEOUT = int(os.environ.get("MUTANT_UNIT_TIMEOUT", "1800"))
BUILD_JOBS = os.environ.get("MUTANT_BUILD_JOBS", "2")

# Wall-clock limit of one eqy proof. A proof stopped there is unproved.
PROOF_TIMEOUT = int(os.environ.get("MUTANT_PROOF_TIMEOUT", "3600"))
PROOF_JOBS = os.environ.get("MUTANT_PROOF_JOBS", "2")

# Share one compiler cache between the tree and every copy, so a copy
# recompiles only the C++ files that its fault changes.
CACHE_ENV = {"CCACHE_DIR": os.environ.get("CCACHE_DIR", str(ROOT / "build/ccache"))}


def table_rows():
    for line in TABLE.read_text().splitlines():
        if line.startswith("#") or not line.strip():
            continue
        yield line.split("\t")


def rows():
    wanted = os.environ.get("MUTANTS", "").split()
    for fields in table_rows():
        if wanted and fields[0] not in wanted:
            continue
        yield fields


def locate(lines, number, old):
    """Find a row's line: its own number, or its text found exactly once elsewhere."""
    index = int(number) - 1
    if index < len(lines) and lines[index].strip() == old:
        return index, "in place"
    matches = [i for i, text in enumerate(lines) if text.strip() == old]
    if len(matches) == 1:
        return matches[0], f"moved from line {number} to {matches[0] + 1}"
    if matches:
        places = ", ".join(str(i + 1) for i in matches)
        return None, f"MOVED: line {number} changed and the text is on lines {places}, so the row must be followed by hand"
    return None, f"GONE: line {number} changed and the text is nowhere in the file"


def check(follow):
    """Report every row's line, and with follow, write back the lines found exactly once."""
    table = TABLE.read_text().split("\n")
    unresolved = 0
    followed = 0
    for position, line in enumerate(table):
        if line.startswith("#") or not line.strip():
            continue
        fields = line.split("\t")
        ident, path, number, old = fields[0], fields[2], fields[3], fields[5]
        source = ROOT / path
        if not source.exists():
            print(f"{ident} {path}:{number} GONE: the file is not in the tree")
            unresolved += 1
            continue
        index, note = locate(source.read_text().split("\n"), number, old)
        print(f"{ident} {path}:{number} {note}")
        if index is None:
            unresolved += 1
        elif follow and str(index + 1) != number:
            fields[3] = str(index + 1)
            table[position] = "\t".join(fields)
            followed += 1
    if follow:
        TABLE.write_text("\n".join(table))
        print(f"mutants: {followed} rows followed to their moved lines")
    print(f"mutants: {unresolved} rows whose line is not found")
    return 1 if unresolved else 0


def descendants(pid):
    """Every process below pid, found through /proc, since eqy starts its steps in sessions of their own."""
    children = {}
    for entry in pathlib.Path("/proc").iterdir():
        if entry.name.isdigit():
            try:
                stat = (entry / "stat").read_text()
            except OSError:
                continue
            parent = int(stat.rsplit(")", 1)[1].split()[1])
            children.setdefault(parent, []).append(int(entry.name))
    found = []
    todo = [pid]
    while todo:
        for child in children.get(todo.pop(), []):
            found.append(child)
            todo.append(child)
    return found


def stop(process, group):
    """Kill a process and everything below it, by its group or, for eqy, one by one."""
    if group:
        os.killpg(process.pid, signal.SIGKILL)
        return
    for pid in [process.pid, *descendants(process.pid)]:
        try:
            os.kill(pid, signal.SIGKILL)
        except ProcessLookupError:
            pass


def wait_with_usage(process, timeout, group=True):
    """Wait for a process, and return its status (None past the timeout) and the CPU seconds of
    it and the descendants it waited for."""
    deadline = None if timeout is None else time.monotonic() + timeout
    while True:
        pid, status, usage = os.wait4(process.pid, os.WNOHANG)
        if not pid and deadline is not None and time.monotonic() > deadline:
            stop(process, group)
            pid, status, usage = os.wait4(process.pid, 0)
            status = None
        if pid:
            process.returncode = -1 if status is None else os.waitstatus_to_exitcode(status)
            code = None if status is None else process.returncode
            return code, usage.ru_utime + usage.ru_stime
        time.sleep(0.5)


def make(copy, log, *args, timeout=None, usage=None, step="run"):
    # a copy logs its compiler-cache lookups beside its run log
    cache_log = {"CCACHE_LOGFILE": str(log.parent / "ccache.log")} if copy != ROOT else {}
    with open(log, "a") as out:
        process = subprocess.Popen(["make", "--no-print-directory", *args], cwd=copy,
                                   env={**os.environ, **CACHE_ENV, **cache_log}, stdout=out,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        status, seconds = wait_with_usage(process, timeout)
    if usage is not None:
        usage[step] = usage.get(step, 0.0) + seconds
    return status


# Start the longest rows first so that no long row is left alone at the end.
# A row's length is its wall-clock time in the last whole run, kept in
# row_seconds.tsv. A row not listed there gets the length of its kind.
SECONDS_FILE = ROOT / "dv/mutants/row_seconds.tsv"
KIND_SECONDS = {"proof": 600, "top": 120, "trk": 150, "mde": 120, "unit": 60}


def recorded_seconds():
    seconds = {}
    if SECONDS_FILE.exists():
        for line in SECONDS_FILE.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                ident, value = line.split()[:2]
                seconds[ident] = float(value)
    return seconds


def has_proof(ident):
    return (ROOT / "dv/mutants/eqy" / f"{ident}.eqy").exists() or (SEQ / f"{ident}.ys").exists()


def row_kind(fields):
    name = fields[7].split(":")[0]
    if has_proof(fields[0]):
        return "proof"
    if name not in UNIT_BENCHES:
        return "top"
    return name if name in KIND_SECONDS else "unit"


def expected_seconds(fields, recorded):
    return recorded.get(fields[0], KIND_SECONDS[row_kind(fields)])


# where each unit testbench keeps its build, with {build} for the build name
BENCH_DIRS = {
    "aes": "build/aes/sim/{build}",
    "rng": "build/rng/sim/{build}",
    "mdu": "build/mdu/sim_{build}",
    "ghash": "build/ghash/sim/{build}",
    "mdc": "build/mdc/sim_{build}",
    "mde": "build/mde/sim_{build}",
    "pkc": "build/pkc/sim/{build}",
    "regs": "build/regs/sim/{build}",
    "trk": "build/trk/sim/{build}",
}


def bench_is_built(name, build):
    binaries = list((ROOT / BENCH_DIRS[name].format(build=build)).glob("V*_tb"))
    if not binaries:
        return False
    sources = [path for folder in ("rtl", f"dv/{name}", "dv/model") for path in (ROOT / folder).rglob("*")
               if path.is_file()]
    return binaries[0].stat().st_mtime > max(path.stat().st_mtime for path in sources)


def tree_bench(name, build):
    log = WORK / f"tree_{name}_{build}.log"
    log.unlink(missing_ok=True)
    make(ROOT, log, f"test-{name}", f"{UNIT_BENCHES[name]}={build}")
    text = log.read_text()
    lines = text.splitlines()
    return bool(lines) and re.search(r"(?<!\d)0 failed", lines[-1]) is not None and "build failed" not in text


def cache_results(base):
    """Objects that a copy's builds took from the compiler cache, and how many they compiled."""
    log = base / "ccache.log"
    if not log.exists():
        return ""
    results = re.findall(r"Result: (direct_cache_hit|preprocessed_cache_hit|cache_miss)", log.read_text())
    hits = sum(result != "cache_miss" for result in results)
    log.unlink()
    return f", {hits} of {len(results)} objects cached"


# A copy whose fault changes what every object includes finds almost nothing
# in the compiler cache. Such rows are listed with the letter R after their
# time in row_seconds.tsv, and their copies compile at -O0, which takes
# about half as long and lengthens their short runs by less.
FULL_REBUILD_FLAGS = 'TB_OPT_FLAGS=-MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0"'


def full_rebuilds():
    rows = set()
    if SECONDS_FILE.exists():
        for line in SECONDS_FILE.read_text().splitlines():
            fields = line.split()
            if not line.startswith("#") and len(fields) > 2 and fields[2] == "R":
                rows.add(fields[0])
    return rows


def run_timed(fields):
    start = time.monotonic()
    usage = {}
    verdict = run_one(fields, usage)
    seconds = time.monotonic() - start
    cpu = ", ".join(f"{step} {cpu:.0f}" for step, cpu in usage.items())
    cached = cache_results(WORK / fields[0])
    return verdict, seconds, usage, f"({seconds:.0f} s, CPU s: {cpu or 'none'}{cached})"


def run_one(fields, usage):
    ident, _kind, path, number, operator, old, new, test = fields[:8]
    name, build = test.split(":")
    base = WORK / ident
    copy = base / "tree"
    log = base / "run.log"
    shutil.rmtree(base, ignore_errors=True)
    copy.mkdir(parents=True)

    # copy the tracked tree, then apply the one-line fault
    tracked = subprocess.run(["git", "ls-files"], cwd=ROOT, capture_output=True, text=True,
                             check=True).stdout.split("\n")
    for rel in filter(None, tracked):
        target = copy / rel
        target.parent.mkdir(parents=True, exist_ok=True)
        shutil.copy2(ROOT / rel, target)
    # a line that moved is found again by its text, when it is there exactly once
    source = copy / path
    lines = source.read_text().split("\n") if source.exists() else []
    index, note = locate(lines, number, old)
    if index is None:
        verdict = note.split(":")[0]
        return f"{verdict:8} {ident} {path}:{number} {note.split(': ', 1)[1]}"
    number = str(index + 1)
    current = lines[index]
    lines[index] = current[:len(current) - len(current.lstrip())] + new
    source.write_text("\n".join(lines))

    # A mutant that is equivalent only under a protocol of its neighbours is
    # proved by a Yosys script of its own in dv/mutants/seq, which must end
    # with equiv_status -assert, so any unproved point fails the run.
    sequential = SEQ / f"{ident}.ys"
    if sequential.exists():
        script = base / sequential.name
        script.write_text(sequential.read_text().replace("{root}", str(ROOT)).replace("{copy}", str(copy))
                          .replace("{seq}", str(SEQ)))
        with open(log, "a") as out:
            process = subprocess.Popen(["yosys", "-q", "-l", str(base / "yosys.log"), "-s", str(script)],
                                       cwd=base, stdout=out, stderr=subprocess.STDOUT, start_new_session=True)
            status, seconds = wait_with_usage(process, PROOF_TIMEOUT)
        usage["proof"] = seconds
        if status is None:
            return f"UNPROVED {ident} {operator} {path}:{number} yosys {sequential.name} stopped after {PROOF_TIMEOUT} s"
        if status != 0:
            return f"UNPROVED {ident} {operator} {path}:{number} yosys {sequential.name}"
        return f"PROVED   {ident} {operator} {path}:{number} yosys {sequential.name}"

    # An equivalent mutant is proved with its eqy script instead of a test, and
    # a row with a second script (M74.reenc.eqy) needs both.
    proof = ROOT / "dv/mutants/eqy" / f"{ident}.eqy"
    if proof.exists():
        proofs = [proof, *sorted((ROOT / "dv/mutants/eqy").glob(f"{ident}.*.eqy"))]
        usage["proof"] = 0.0
        for each in proofs:
            name = each.name[:-len(".eqy")]
            script = base / each.name
            script.write_text(each.read_text().replace("{root}", str(ROOT)).replace("{copy}", str(copy)))
            with open(log, "a") as out:
                process = subprocess.Popen(["eqy", "-j", PROOF_JOBS, "-f", str(script), "-d", str(base / f"eqy_{name}")],
                                           cwd=base, stdout=out, stderr=subprocess.STDOUT, start_new_session=True)
                status, seconds = wait_with_usage(process, PROOF_TIMEOUT, group=False)
            usage["proof"] += seconds
            if status is None:
                return f"UNPROVED {ident} {operator} {path}:{number} eqy {name} stopped after {PROOF_TIMEOUT} s"
            if status != 0:
                return f"UNPROVED {ident} {operator} {path}:{number} eqy {name}"
        names = ", ".join(each.name for each in proofs)
        return f"PROVED   {ident} {operator} {path}:{number} eqy {names}"

    # build and run the catching test; only a failed check or the cycle watchdog kills
    if name in UNIT_BENCHES:
        status = make(copy, log, f"test-{name}", f"{UNIT_BENCHES[name]}={build}",
                      timeout=UNIT_TIMEOUT, usage=usage, step="bench")
        text = log.read_text()
        if "build failed" in text:
            verdict = "NOBUILD"
        elif status is None or (f"{build} did not finish" in text and "timed out" in text):
            verdict = "TIMEOUT"
        elif re.search(r"(?<!\d)0 failed", text.splitlines()[-1] if text else ""):
            verdict = "SURVIVED"
        else:
            verdict = "KILLED"
    elif make(copy, log, f"tb-build-{build}", f"TB_BUILD_JOBS={BUILD_JOBS}",
              *([FULL_REBUILD_FLAGS] if ident in full_rebuilds() else []), usage=usage,
              step="build") != 0:
        verdict = "NOBUILD"
    else:
        make(copy, log, "test-one", f"BUILD={build}", f"TEST={name}", usage=usage, step="run")
        results = list((copy / "build/tb" / build / "one").glob(f"{name}.*.result"))
        result = results[0].read_text() if results else ""
        if result.startswith("PASS"):
            verdict = "SURVIVED"
        elif "timed out" in result:
            verdict = "TIMEOUT"
        elif result.startswith("FAIL"):
            verdict = "KILLED"
        else:
            verdict = "NORESULT"
    if verdict == "KILLED":
        shutil.rmtree(copy, ignore_errors=True)
    return f"{verdict:8} {ident} {operator} {path}:{number} {test}"


def main():
    jobs = int(os.environ.get("MUTANT_JOBS", str(os.cpu_count() or 2)))
    todo = list(rows())
    start = time.monotonic()
    print(f"mutants: {len(todo)} deliberate test bugs, {jobs} at a time", flush=True)
    WORK.mkdir(parents=True, exist_ok=True)

    # Build the tree's own top-level testbenches first, one at a time with
    # every job, so that the copies start from a full compiler cache instead
    # of compiling the same files side by side.
    builds = sorted({fields[7].split(":")[1] for fields in todo
                     if fields[7].split(":")[0] not in UNIT_BENCHES
                     and not has_proof(fields[0])})
    for build in builds:
        print(f"mutants: building the {build} testbench of the tree", flush=True)
        if make(ROOT, WORK / "tree_build.log", f"tb-build-{build}", f"TB_BUILD_JOBS={jobs}") != 0:
            print(f"mutants: the tree's {build} testbench does not build, see {WORK}/tree_build.log")
            return 1

    # Run each unit testbench that a row needs on the tree itself, unless a
    # build of it is already newer than the sources, so that its copies find
    # their objects in the compiler cache and the bench is seen to pass
    # without a fault.
    benches = sorted({tuple(fields[7].split(":")) for fields in todo
                      if row_kind(fields) not in ("proof", "top")})
    stale = [(name, build) for name, build in benches if not bench_is_built(name, build)]
    if stale:
        print("mutants: running the tree's own " + ", ".join(f"{name} {build}" for name, build in stale)
              + " testbenches", flush=True)
        # The builds of one bench share its work folder, so they run one after the other.
        names = sorted({name for name, _ in stale})
        with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
            outcomes = dict(zip(names, pool.map(
                lambda name: [(build, tree_bench(name, build)) for bench, build in stale if bench == name],
                names)))
        failing = [f"{name} {build}" for name in names for build, ok in outcomes[name] if not ok]
        if failing:
            print(f"mutants: the tree fails its own {', '.join(failing)} testbench, see {WORK}/tree_*.log")
            return 1

    # print each verdict as it comes, then keep them in table order
    recorded = recorded_seconds()
    done = {}
    lengths = {}
    totals = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = {pool.submit(run_timed, fields): fields[0]
                   for fields in sorted(todo, key=lambda fields: -expected_seconds(fields, recorded))}
        for future in concurrent.futures.as_completed(futures):
            ident = futures[future]
            verdict, seconds, usage, times = future.result()
            done[ident] = f"{verdict} {times}"
            lengths[ident] = seconds
            for step, cpu in usage.items():
                totals[step] = totals.get(step, 0.0) + cpu
            print(f"[{len(done)}/{len(todo)}] {done[ident]}", flush=True)
    verdicts = [done[fields[0]] for fields in todo]
    (WORK / "row_seconds.tsv").write_text(
        "".join(f"{fields[0]}\t{lengths[fields[0]]:.0f}\n" for fields in todo))
    print("mutants: CPU s by step: " + ", ".join(f"{step} {cpu:.0f}" for step, cpu in sorted(totals.items()))
          + f", total {sum(totals.values()):.0f}")
    # A waived survivor carries its reason in a ninth column. At most two rows
    # of the whole table may be waived, whichever rows this run takes.
    waived = {fields[0] for fields in table_rows() if len(fields) > 8 and fields[8].startswith("waived:")}
    # an open survivor, whose proof or test is still owed, is listed with its reason in known_survivors.txt
    known = {}
    for line in KNOWN.read_text().splitlines() if KNOWN.exists() else []:
        if line.strip() and not line.startswith("#"):
            ident, reason = line.split(None, 1)
            known[ident] = reason
    kinds = {}
    for v in verdicts:
        kinds[v.split()[0]] = kinds.get(v.split()[0], 0) + 1
    killed = kinds.get("KILLED", 0)
    proved = kinds.get("PROVED", 0)
    excused = sum(v.startswith("SURVIVED") and v.split()[1] in waived for v in verdicts)
    open_rows = [v.split()[1] for v in verdicts if v.startswith("SURVIVED") and v.split()[1] in known]
    for ident in open_rows:
        print(f"KNOWN SURVIVOR {ident} (listed in dv/mutants/known_survivors.txt): {known[ident]}")
    for v in verdicts:
        if v.split()[1] in known and not v.startswith("SURVIVED"):
            print(f"mutants: {v.split()[1]} is listed as a known survivor but ended {v.split()[0]}")
    (WORK / "summary.txt").write_text("\n".join(verdicts) + "\n")
    failed = len(verdicts) - killed - proved - excused - len(open_rows)
    print(f"mutants: {len(verdicts)} rows: " + ", ".join(f"{count} {kind}" for kind, count in sorted(kinds.items())))
    print(f"mutants: {killed} of {len(verdicts)} killed, {proved} proved equivalent, "
          f"{excused} waived survivors, {len(open_rows)} known survivors still open, "
          f"{failed} failed, {time.monotonic() - start:.0f} s")
    if open_rows:
        print(f"mutants: {len(open_rows)} survivors are neither killed, proved nor waived, "
              "so the mutant requirement is not met (see the README's known issues)")
    if len(waived) > 2:
        print(f"mutants: {len(waived)} rows of the table are waived, at most two may be")
        return 1
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    if sys.argv[1:] in (["--check"], ["--follow"]):
        sys.exit(check(sys.argv[1] == "--follow"))
    if sys.argv[1:]:
        sys.exit("usage: run.py [--check | --follow]")
    sys.exit(main())
