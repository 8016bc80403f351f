#!/usr/bin/env python3
"""usage: mutants.py draw COUNT SEED [control|datapath]
       mutants.py locate
       mutants.py run [--record] [ID...]"""
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time

TABLE = "dv/mutants.tsv"
CI_UNITS = "dv/mutants_units.txt"
COLUMNS = ["id", "unit", "file", "line", "class", "old", "new", "test", "verdict", "note"]
WORK = os.path.join("build", "mutants")
SUITES = ("test-mutant_top", "test-unit_detector")
JOBS = int(os.environ.get("JOBS") or os.cpu_count() or 1)
WORKERS = max(1, int(os.environ.get("MUTANT_JOBS") or JOBS // 2))

# a build error or a wall-clock time-out is never a kill
BUILD_LIMIT = int(os.environ.get("MUTANT_BUILD_LIMIT", "3600"))
RUN_LIMIT = int(os.environ.get("MUTANT_RUN_LIMIT", "1200"))
PROOF_LIMIT = int(os.environ.get("MUTANT_PROOF_LIMIT", "3600"))

# tried in this order on each drawn line, and the first that matches is applied
OPERATORS = [
    (r"==", "!="), (r"!=", "=="), (r"&&", "||"), (r"\|\|", "&&"),
    (r" < ", " <= "), (r" > ", " >= "), (r" \+ ", " - "), (r" - ", " + "),
    (r"1'b1", "1'b0"), (r"1'b0", "1'b1"), (r" & ", " | "), (r" \| ", " & "),
    (r"~(?=[\w(])", ""), (r"!(?=[\w(])", ""),
]
CONTROL = re.compile(r"\b(if|case|valid|ready|state|enable|hold|cancel|flush|full|empty|busy|"
                     r"grant|open|close|abort|alloc|free|live|hit)\w*")
SKIP = re.compile(r"^\s*(//|input|output|logic|localparam|parameter|typedef|import|module|end|`)")


def read_table():
    """Rows, and the comment lines that record rows taken out."""
    with open(TABLE) as handle:
        lines = [line.rstrip("\n") for line in handle if line.strip()][1:]
    rows = [dict(zip(COLUMNS, line.split("\t") + [""] * len(COLUMNS)))
            for line in lines if not line.startswith("#")]
    return rows, [line for line in lines if line.startswith("#")]


def write_table(rows, removed):
    with open(TABLE, "w") as handle:
        handle.write("\t".join(COLUMNS) + "\n")
        handle.writelines("\t".join(row[column] for column in COLUMNS) + "\n" for row in rows)
        handle.writelines(line + "\n" for line in removed)


def mutate(text):
    for pattern, replacement in OPERATORS:
        if re.search(pattern, text):
            return re.sub(pattern, replacement, text, count=1)
    return None


def ci_units():
    with open(CI_UNITS) as handle:
        return {line.split()[0] for line in handle if line.strip() and not line.startswith("#")}


def draw(count, seed, only=None):
    rows, removed = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    files = subprocess.run(["git", "ls-files", "rtl/cpf_*.sv"], capture_output=True, text=True,
                           check=True).stdout.split()
    units = ci_units()
    found = {"control": [], "datapath": []}
    for path in sorted(path for path in files if path[len("rtl/cpf_"):-len(".sv")] in units):
        with open(path) as handle:
            for number, text in enumerate(handle, 1):
                if (path, str(number)) in taken or SKIP.match(text) or "assert" in text:
                    continue
                if mutate(text):
                    kind = "control" if CONTROL.search(text) else "datapath"
                    found[kind].append(f"{path}:{number}")

    # ids are never reused, those of rows taken out included
    used = [row["id"] for row in rows] + [re.match(r"#\s*(\d*)", line).group(1) for line in removed]
    next_id = 1 + max([int(number) for number in used if number] + [0])
    seed_file = os.path.join(WORK, "seed")
    os.makedirs(WORK, exist_ok=True)
    with open(seed_file, "w") as handle:
        handle.write(seed * 4096)
    for kind in ("control", "datapath"):
        share = count if only == kind else (0 if only else count // 2)
        picked = subprocess.run(["shuf", "-n", str(share), f"--random-source={seed_file}"],
                                input="\n".join(found[kind]), capture_output=True, text=True,
                                check=True).stdout.split()
        for item in picked:
            path, number = item.split(":")
            with open(path) as handle:
                old = handle.readlines()[int(number) - 1].strip()
            unit = os.path.basename(path)[len("cpf_"):-len(".sv")]
            test = "test-mutant_top"
            if unit.startswith("detector_") or unit == "corr_detector":
                test = "test-unit_detector"
            elif unit.startswith("executor_") or unit == "chain_executor":
                test = "test-unit_executor"
            rows.append(dict(zip(COLUMNS, [str(next_id), unit, path, number, kind, old, mutate(old),
                                           test, "", ""])))
            next_id += 1
    write_table(rows, removed)
    return 0


def find_line(row, root="."):
    """Index of the row's old text at its line, or where it moved (the nearest copy)."""
    path = os.path.join(root, row["file"])
    if not os.path.exists(path):
        return None
    with open(path) as handle:
        matches = [i for i, text in enumerate(handle) if text.strip() == row["old"]]
    return min(matches, key=lambda i: abs(i + 1 - int(row["line"])), default=None)


def call(command, root, limit, log):
    """Exit code, or None after a time-out, which ends the whole process group."""
    # Copies use the compiler cache of the tree's own builds with paths taken
    # relative to the tree, so the unmodified build of make test warms it.
    env = {key: value for key, value in os.environ.items()
           if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    env.update(OBJCACHE="ccache" if shutil.which("ccache") else "", CCACHE_NOHASHDIR="1",
               CCACHE_DIR=os.path.abspath("build/ccache"), CCACHE_BASEDIR=os.getcwd(),
               CCACHE_MAXSIZE="8G", TMPDIR="/tmp")
    with subprocess.Popen(command, cwd=root, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                          text=True, env=env, start_new_session=True) as process:
        try:
            output, code = process.communicate(timeout=limit)[0], process.returncode
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            output, code = process.communicate()[0] + "\ntime-out\n", None
    with open(os.path.join(root, log), "w") as handle:
        handle.write(output)
    return code


def make(root, targets, limit, log):
    jobs = max(1, JOBS // WORKERS)
    return call(["make", "--no-print-directory", "BUILD=build", f"JOBS={jobs}"] + targets,
                root, limit, log)


def build_targets(test):
    """What a test runs, built first so that a build error is told from a kill."""
    if test.startswith("test-detector-"):
        return [f"build/detector/{test.split('-')[2]}/Vtb_detector"]
    if test == "test-unit_detector":
        configs = subprocess.run(["make", "--no-print-directory", "-s", "mutant-list",
                                  "LIST=DETECTOR_CONFIGS"], capture_output=True, text=True,
                                 check=True).stdout.split()
        return [f"build/detector/{config}/Vtb_detector" for config in configs]
    if test == "test-unit_executor":
        return ["build/executor/Vtb_executor"]
    return ["directed-build"]


def prove(root, row):
    """eqy on the row's module, unmodified against mutated, with every partition proved."""
    module = "cpf_" + row["unit"]
    work = os.path.abspath(os.path.join(root, "eqy"))
    os.makedirs(work, exist_ok=True)
    with open(os.path.join(work, "mutant.eqy"), "w") as handle:
        for section, tree in (("gold", "."), ("gate", root)):
            with open(os.path.join(tree, "rtl", "cpf_top.f")) as file_list:
                files = [os.path.abspath(os.path.join(tree, name.strip())) for name in file_list
                         if name.strip() and not name.startswith("#")]
            handle.write(f"[{section}]\nread_slang {' '.join(files)} --top {module}\n"
                         f"prep -top {module}\n\n")
        # One sat step decides most partitions, which are combinational between
        # matched flops. A wide read mux can keep sat busy for many minutes where
        # yices takes seconds, so sat stops after 20 s and induction takes over.
        handle.write("[strategy sat]\nuse sat\ndepth 1\ntimeout 20\n\n"
                     "[strategy induction]\nuse sby\ndepth 5\nengine smtbmc yices\n")

    # proofs start first and end last, so they take half of JOBS rather than a copy's share
    jobs = max(1, JOBS // WORKERS, JOBS // 2)
    code = call(["eqy", "-f", "-j", str(jobs), "-d", "run", "mutant.eqy"], work, PROOF_LIMIT,
                "../mutant.log")
    with open(os.path.join(root, "mutant.log")) as handle:
        output = handle.read()
    if code is None:
        return "time-out"
    proved = code == 0 and "Successfully proved designs equivalent" in output
    return "equivalent" if proved and "Failed to prove" not in output else "not proved"


def judge(root, row):
    if row["test"] == "eqy":
        return prove(root, row)
    code = make(root, build_targets(row["test"]), BUILD_LIMIT, "mutant-build.log")
    if code is None or code != 0:
        return "time-out" if code is None else "no build"
    code = make(root, [row["test"]], RUN_LIMIT, "mutant.log")
    return "time-out" if code is None else "killed" if code else "survived"


def failing_test(root, suite):
    """The one test of a suite that killed a mutant, from the suite's log."""
    log_path = os.path.join(root, "mutant.log")
    log = open(log_path).read() if os.path.isfile(log_path) else ""
    directed = re.search(r"^mutant_top: (\w+) failed", log, re.M)
    detector = re.search(r"^unit_detector: (\w+) (\w+) seed (\d+) failed", log, re.M)
    if suite == "test-mutant_top" and directed:
        return f"test-{directed.group(1)}"
    if suite == "test-unit_detector" and detector:
        return "test-detector-" + "-".join(detector.groups())
    return None


def run(selected, record):
    rows, removed = read_table()
    units = ci_units()
    chosen = [row for row in rows if (row["id"] in selected if selected else row["unit"] in units)]
    if not chosen:
        print("mutants: no rows to run")
        return 1
    tree = subprocess.run(["git", "ls-files"], capture_output=True, text=True,
                          check=True).stdout.split()
    start = time.time()
    clean, clean_lock, build_lock = {}, threading.Lock(), threading.Lock()

    # Each test runs once on the unmodified tree, and rows that share a test wait
    # for that run, because two runs of one test in the tree write one log.
    def passes_unmodified(test):
        with clean_lock:
            entry = clean.setdefault(test, [threading.Lock(), None])
        with entry[0]:
            if entry[1] is None:
                with build_lock:
                    built = make(".", build_targets(test), BUILD_LIMIT, f"{WORK}/clean-build.log")
                log = f"{WORK}/clean-{test}.log"
                entry[1] = built == 0 and make(".", [test], RUN_LIMIT, log) == 0
            return entry[1]

    def run_one(row):
        root = os.path.join(WORK, row["id"])
        shutil.rmtree(root, ignore_errors=True)
        for path in filter(os.path.isfile, tree):
            os.makedirs(os.path.join(root, os.path.dirname(path)), exist_ok=True)
            shutil.copy2(path, os.path.join(root, path))
        index = find_line(row, root)
        if index is None:
            return "line gone"
        with open(os.path.join(root, row["file"])) as handle:
            lines = handle.readlines()
        indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
        lines[index] = indent + row["new"] + "\n"
        with open(os.path.join(root, row["file"]), "w") as handle:
            handle.writelines(lines)
        verdict = judge(root, row)

        # a copy's build takes about 250 MB, so only its logs are kept
        for folder in ("build", "eqy"):
            shutil.rmtree(os.path.join(root, folder), ignore_errors=True)
        if verdict in ("killed", "survived") and not passes_unmodified(row["test"]):
            return "test fails unmodified"
        return verdict

    # proofs and suites take longest, so they start first
    order = sorted(chosen, key=lambda row: row["test"] not in SUITES + ("eqy",))
    os.makedirs(WORK, exist_ok=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=WORKERS) as pool:
        verdicts = dict(zip((row["id"] for row in order), pool.map(run_one, order)))

    waivers = [row["id"] for row in chosen if row["note"].startswith("waived:")]
    failed = len(waivers) > 2
    if failed:
        print(f"mutants: rows {' '.join(waivers)} are waived, and at most two may be")
    counts = {}
    for row in chosen:
        verdict = verdicts[row["id"]]
        counts[verdict] = counts.get(verdict, 0) + 1
        if record and verdict == "killed" and row["test"] in SUITES:
            single = failing_test(os.path.join(WORK, row["id"]), row["test"])
            if single:
                print(f"mutant {row['id']:>3}: killed by {single}, recorded as its test")
                row["test"] = single
        row["verdict"] = verdict if record else row["verdict"]

        # A waiver needs its reason. A row that does not build or whose line is gone was not
        # judged, so it fails the run until the row is replaced or moved.
        waived = row["id"] in waivers and len(row["note"].split()) >= 5
        expected = "equivalent" if row["test"] == "eqy" else "killed"
        excused = verdict == "survived" and waived
        failed |= verdict != expected and not excused
        note = f" ({row['note']})" if row["note"] else ""
        print(f"mutant {row['id']:>3} {row['unit']:<20} {row['file']}:{row['line']} "
              f"{row['test']}: {verdict}{note}")
    summary = ", ".join(f"{count} {verdict}" for verdict, count in sorted(counts.items()))
    print(f"mutants: {len(chosen)} run: {summary}")
    print(f"mutants: run time {time.time() - start:.0f} s with {WORKERS} jobs")

    if record:
        locate(rows, removed)
    return 1 if failed else 0


def locate(rows=None, removed=None):
    """Moves each row to the line that now holds its old text, and a row whose
    text is gone leaves the table with a comment line."""
    if rows is None:
        rows, removed = read_table()
    kept = []
    for row in rows:
        index = find_line(row)
        if index is None:
            print(f"mutant {row['id']}: old text gone from {row['file']}, row removed")
            removed.append(f"# {row['id']} removed, old text gone: "
                           f"{row['file']}:{row['line']} {row['old']}")
            continue
        if index + 1 != int(row["line"]):
            print(f"mutant {row['id']}: {row['file']} line {row['line']} moved to {index + 1}")
            row["line"] = str(index + 1)
        kept.append(row)
    write_table(kept, removed)
    return 0


def main():
    if len(sys.argv) in (4, 5) and sys.argv[1] == "draw":
        return draw(int(sys.argv[2]), sys.argv[3], sys.argv[4] if len(sys.argv) == 5 else None)
    if sys.argv[1:] == ["locate"]:
        return locate()
    if len(sys.argv) >= 2 and sys.argv[1] == "run":
        return run({arg for arg in sys.argv[2:] if arg != "--record"}, "--record" in sys.argv)
    print(__doc__)
    return 2


if __name__ == "__main__":
    sys.exit(main())
