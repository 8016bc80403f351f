#!/usr/bin/env python3
"""Mutation runs on dv/mutants.tsv.

  mutants.py draw N SEED [CLASS]   add N rows, half control and half datapath, or all of CLASS
  mutants.py locate                move each row to the line that now holds its old text
  mutants.py pick [ID...]          give rows the shortest passing test that kills them
  mutants.py run [--record] [ID...] apply each row to a copy of the tree and run its test,
                                   and with --record write each verdict, and name the
                                   failing test of a killed suite row in its test column

A row whose test is "eqy" is judged by an equivalence proof of its module, the unmodified
file against the mutated one, and is equivalent only when every partition is proved.
"""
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
EXCLUDED = {"rtl/cpf_pkg.sv", "rtl/cpf_top.sv"}
WORK = os.path.join("build", "mutants")
SUITE_TESTS = ("test-mutant_top", "test-unit_detector")
EQY_TEST = "eqy"

# verdicts that leave a row without failing the run
EXCUSED = ("no build", "line gone")

# a build error or a wall-clock time-out is never a kill
BUILD_LIMIT = int(os.environ.get("MUTANT_BUILD_LIMIT", "3600"))
RUN_LIMIT = int(os.environ.get("MUTANT_RUN_LIMIT", "1200"))
PROOF_LIMIT = int(os.environ.get("MUTANT_PROOF_LIMIT", "3600"))

# fixed operator list, tried in this order on each drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r" < ", " <= "),
    (r" > ", " >= "),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r"~(?=[\w(])", ""),
    (r"!(?=[\w(])", ""),
]

CONTROL = re.compile(
    r"\b(if|case|valid|ready|state|enable|hold|cancel|flush|full|empty|busy|grant|"
    r"open|close|abort|alloc|free|live|hit)\w*"
)
SKIP = re.compile(r"^\s*(//|input|output|logic|localparam|parameter|typedef|import|module|end|`)")


def unit_of(path):
    return os.path.basename(path)[len("cpf_"):-len(".sv")]


def test_of(unit):
    if unit.startswith("detector_") or unit == "corr_detector":
        return "test-unit_detector"
    if unit.startswith("executor_") or unit == "chain_executor":
        return "test-unit_executor"
    return "test-mutant_top"


def read_table():
    """Rows, and the comment lines that record rows taken out."""
    if not os.path.exists(TABLE):
        return [], []
    with open(TABLE) as handle:
        lines = [line.rstrip("\n") for line in handle if line.strip()]
    header = lines[0].split("\t") if lines else COLUMNS
    rows = []
    removed = []
    for line in lines[1:]:
        if line.startswith("#"):
            removed.append(line)
            continue
        row = dict(zip(header, line.split("\t")))
        for column in COLUMNS:
            row.setdefault(column, "")
        rows.append(row)
    return rows, removed


def read_rows():
    return read_table()[0]


def write_table(rows, removed):
    with open(TABLE, "w") as handle:
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(row[column] for column in COLUMNS) + "\n")
        for line in removed:
            handle.write(line + "\n")


def mutate(text):
    for pattern, replacement in OPERATORS:
        if re.search(pattern, text):
            return re.sub(pattern, replacement, text, count=1)
    return None


def candidates():
    files = subprocess.run(["git", "ls-files", "rtl/cpf_*.sv"], capture_output=True,
                           text=True, check=True).stdout.split()
    found = {"control": [], "datapath": []}
    for path in sorted(set(files) - EXCLUDED):
        with open(path) as handle:
            for number, text in enumerate(handle, 1):
                text = text.rstrip("\n")
                if SKIP.match(text) or "assert" in text or mutate(text) is None:
                    continue
                kind = "control" if CONTROL.search(text) else "datapath"
                found[kind].append(f"{path}:{number}")
    return found


def draw(count, seed, only=None):
    rows, removed = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    found = candidates()
    next_id = max([int(row["id"]) for row in rows] + [0]) + 1
    for line in removed:
        number = re.match(r"#\s*(\d+)", line)
        if number:
            next_id = max(next_id, int(number.group(1)) + 1)
    seed_file = f"/tmp/cpf_mutant_seed_{os.getpid()}"
    with open(seed_file, "wb") as handle:
        handle.write((seed * 4096).encode())
    for kind in ("control", "datapath"):
        share = count if only == kind else (0 if only else count // 2)
        pool = [item for item in found[kind] if tuple(item.split(":")) not in taken]
        picked = subprocess.run(["shuf", "-n", str(share), f"--random-source={seed_file}"],
                                input="\n".join(pool), capture_output=True, text=True,
                                check=True).stdout.split()
        for item in picked:
            path, number = item.split(":")
            with open(path) as handle:
                old = handle.readlines()[int(number) - 1].rstrip("\n")
            rows.append({"id": str(next_id), "unit": unit_of(path), "file": path, "line": number,
                         "class": kind, "old": old.strip(), "new": mutate(old).strip(),
                         "test": test_of(unit_of(path)), "verdict": "", "note": ""})
            next_id += 1
    os.remove(seed_file)
    write_table(rows, removed)


def find_line(row, root="."):
    """Index of the row's old text, at its line or moved; None when gone or ambiguous."""
    path = os.path.join(root, row["file"])
    if not os.path.exists(path):
        return None, "file gone"
    with open(path) as handle:
        lines = handle.readlines()
    index = int(row["line"]) - 1
    if index < len(lines) and lines[index].strip() == row["old"]:
        return index, None
    matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
    if len(matches) == 1:
        return matches[0], None
    if not matches:
        return None, "old text gone"
    # several copies: the one nearest the recorded line
    nearest = min(matches, key=lambda i: abs(i - index))
    return nearest, None


def apply(row, root):
    index, problem = find_line(row, root)
    if index is None:
        return "line gone"
    path = os.path.join(root, row["file"])
    with open(path) as handle:
        lines = handle.readlines()
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)
    return None


def locate():
    """Move rows to the line of their old text; rows whose text is gone leave with a note."""
    rows, removed = read_table()
    kept = []
    for row in rows:
        index, problem = find_line(row)
        if index is None:
            removed.append(f"# {row['id']} removed, {problem}: {row['file']}:{row['line']} "
                           f"{row['old']}")
            print(f"mutant {row['id']}: {problem} in {row['file']}, row removed")
            continue
        if index + 1 != int(row["line"]):
            print(f"mutant {row['id']}: {row['file']} line {row['line']} moved to {index + 1}")
            row["line"] = str(index + 1)
        kept.append(row)
    write_table(kept, removed)
    return 0


def copy_tree(tree, root):
    shutil.rmtree(root, ignore_errors=True)
    for path in tree:
        if not os.path.isfile(path):
            continue
        os.makedirs(os.path.join(root, os.path.dirname(path)), exist_ok=True)
        shutil.copy2(path, os.path.join(root, path))


def environment():
    # Mutant copies share one compiler cache, so a copy recompiles only the
    # C++ that its mutant changed.
    # The cache is the one of the tree's own builds, and paths are taken relative
    # to the tree, so the unmodified build of make test warms it.
    env = dict(os.environ)
    root = os.getcwd()
    env.update(OBJCACHE="ccache" if shutil.which("ccache") else "",
               CCACHE_DIR=os.path.join(root, "build", "ccache"), CCACHE_BASEDIR=root,
               CCACHE_NOHASHDIR="1", CCACHE_MAXSIZE="8G")
    env.pop("MAKEFLAGS", None)
    env.pop("MFLAGS", None)
    env.pop("MAKELEVEL", None)
    return env


def build_targets(test):
    """Make targets that build what a test runs, so a build error is told from a kill."""
    if test.startswith("test-detector-"):
        config = test[len("test-detector-"):].split("-")[0]
        return [f"build/detector/{config}/Vtb_detector"]
    if test == "test-unit_detector":
        return [f"build/detector/{config}/Vtb_detector" for config in detector_configs()]
    if test == "test-unit_executor":
        return ["build/executor/Vtb_executor"]
    return ["directed-build"]


def build_jobs():
    """Compiler jobs of one copy's build, so that the copies together fill the machine once."""
    jobs = os.environ.get("MUTANT_BUILD_JOBS")
    if jobs:
        return max(1, int(jobs))
    return max(1, (os.cpu_count() or 2) // workers_wanted())


def make(root, targets, limit, log):
    start = time.time()
    arguments = ["BUILD=build", f"JOBS={build_jobs()}"]
    # a time-out ends the whole process group, so no compiler of the copy runs on
    with subprocess.Popen(["make", "--no-print-directory"] + arguments + targets, cwd=root,
                          stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                          env=environment(), start_new_session=True) as process:
        try:
            output, _ = process.communicate(timeout=limit)
            code = process.returncode
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            output, _ = process.communicate()
            code = None
    with open(os.path.join(root, log), "w") as handle:
        handle.write(output)
    return code, time.time() - start


def query(variable):
    done = subprocess.run(["make", "--no-print-directory", "-s", "mutant-list", f"LIST={variable}"],
                          capture_output=True, text=True, check=True)
    return done.stdout.split()


def detector_configs():
    return query("DETECTOR_CONFIGS")


def rtl_files(root):
    with open(os.path.join(root, "rtl", "cpf_top.f")) as handle:
        names = [line.strip() for line in handle if line.strip() and not line.startswith("#")]
    return [os.path.abspath(os.path.join(root, name)) for name in names]


def prove(root, row):
    """Equivalence of the row's module before and after the mutant, with eqy."""
    start = time.time()
    module = "cpf_" + row["unit"]
    work = os.path.abspath(os.path.join(root, "eqy"))
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    gold = [os.path.abspath(path) for path in rtl_files(".")]
    gate = rtl_files(root)
    config = os.path.join(work, "mutant.eqy")
    with open(config, "w") as handle:
        for section, files in (("gold", gold), ("gate", gate)):
            handle.write(f"[{section}]\nread_slang {' '.join(files)} --top {module}\n"
                         f"prep -top {module}\n\n")
        # Most partitions are combinational between matched flops, so one step of sat
        # decides them. A wide read mux can take sat many minutes where yices takes
        # seconds, so sat gives up after 20 s and leaves the partition to induction.
        handle.write("[strategy sat]\nuse sat\ndepth 1\ntimeout 20\n\n"
                     "[strategy induction]\nuse sby\ndepth 5\nengine smtbmc yices\n")
    env = environment()
    env["TMPDIR"] = "/tmp"
    # The proofs start first and end last, so they take half the cores rather than a
    # copy's share, which would leave them on one core once the builds are done.
    jobs = max(build_jobs(), (os.cpu_count() or 2) // 2)
    with subprocess.Popen(["eqy", "-f", "-j", str(jobs), "-d", "run", config], cwd=work,
                          stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True, env=env,
                          start_new_session=True) as process:
        try:
            output, _ = process.communicate(timeout=PROOF_LIMIT)
            code = process.returncode
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.communicate()
            output, code = "eqy: time-out\n", None
    with open(os.path.join(root, "mutant.log"), "w") as handle:
        handle.write(output)
    took = time.time() - start
    if code is None:
        return "time-out", took
    proved = code == 0 and re.search(r"Successfully proved designs equivalent", output)
    unproved = re.search(r"Failed to prove", output)
    return ("equivalent" if proved and not unproved else "not proved"), took


def judge(root, test, row=None):
    """Build, then run: killed, survived, no build or time-out."""
    if test == EQY_TEST:
        return prove(root, row)
    code, _ = make(root, build_targets(test), BUILD_LIMIT, "mutant-build.log")
    if code is None:
        return "time-out", 0.0
    if code != 0:
        return "no build", 0.0
    code, took = make(root, [test], RUN_LIMIT, "mutant.log")
    if code is None:
        return "time-out", took
    return ("killed" if code != 0 else "survived"), took


def failing_test(root, suite):
    """The single test of a suite that killed a mutant, from the suite's log."""
    with open(os.path.join(root, "mutant.log")) as handle:
        log = handle.read()
    if suite == "test-mutant_top":
        found = re.search(r"^mutant_top: (\w+) failed", log, re.M)
        return f"test-{found.group(1)}" if found else None
    if suite == "test-unit_detector":
        found = re.search(r"^unit_detector: (\w+) (\w+) seed (\d+) failed", log, re.M)
        return f"test-detector-{found.group(1)}-{found.group(2)}-{found.group(3)}" if found else None
    return None


def git_tree():
    return subprocess.run(["git", "ls-files"], capture_output=True, text=True,
                          check=True).stdout.split()


class Baseline:
    """Tests on the unmodified design, run in the tree itself, each once.

    The tree's own build is the unmodified design, so it needs no copy. Builds are
    made one at a time, because two makes of one build folder would collide.
    """

    def __init__(self):
        self.results = {}
        self.lock = threading.Lock()
        self.test_locks = {}
        self.build_lock = threading.Lock()
        self.built = {}

    def build(self, targets):
        with self.build_lock:
            if targets not in self.built:
                code, _ = make(".", list(targets), BUILD_LIMIT,
                               os.path.join(WORK, "baseline-build.log"))
                self.built[targets] = code == 0
            return self.built[targets]

    def result(self, test):
        """(passed, seconds) of one test on the unmodified design."""
        # Rows that share a test wait for its one run, because two runs of one test
        # in the tree write the same log.
        with self.lock:
            test_lock = self.test_locks.setdefault(test, threading.Lock())
        with test_lock:
            if test not in self.results:
                self.results[test] = self.run(test)
            return self.results[test]

    def run(self, test):
        if test == EQY_TEST:
            return True, float(PROOF_LIMIT)
        if not self.build(tuple(build_targets(test))):
            return False, 0.0
        code, took = make(".", [test], RUN_LIMIT, os.path.join(WORK, f"baseline-{test}.log"))
        return code == 0, took


def workers_wanted():
    jobs = os.environ.get("MUTANT_JOBS") or str(max(1, (os.cpu_count() or 2) // 2))
    return max(1, int(jobs))


def run(selected, record=False):
    rows, removed = read_table()
    if not rows:
        print("mutants: table is empty")
        return 1
    with open(CI_UNITS) as handle:
        units = {line.split()[0] for line in handle if line.strip() and not line.startswith("#")}
    tree = git_tree()
    if selected:
        chosen = [row for row in rows if row["id"] in selected]
    else:
        chosen = [row for row in rows if row["unit"] in units]
    workers = workers_wanted()
    start = time.time()
    baseline = Baseline()
    os.makedirs(WORK, exist_ok=True)

    # Each row's test also runs on the unmodified design, once, after the row's own
    # run, so the clean runs overlap the mutant builds.
    def run_one(row):
        root = os.path.join(WORK, row["id"])
        copy_tree(tree, root)
        problem = apply(row, root)
        if problem:
            return problem, 0.0
        verdict, took = judge(root, row["test"], row)
        # a copy's build takes about 250 MB, so only its logs are kept
        for folder in ("build", "eqy"):
            shutil.rmtree(os.path.join(root, folder), ignore_errors=True)
        if verdict in ("killed", "survived") and not baseline.result(row["test"])[0]:
            return "test fails unmodified", took
        return verdict, took

    # proofs and suites are the longest rows, so they start first
    order = sorted(chosen, key=lambda row: row["test"] not in SUITE_TESTS + (EQY_TEST,))
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        verdicts = dict(zip((row["id"] for row in order), pool.map(run_one, order)))
    counts = {}
    failed = False
    for row in chosen:
        verdict, took = verdicts[row["id"]]
        if record and verdict == "killed" and row["test"] in SUITE_TESTS:
            single = failing_test(os.path.join(WORK, row["id"]), row["test"])
            if single:
                print(f"mutant {row['id']:>3}: killed by {single}, recorded as its test")
                row["test"] = single
        counts[verdict] = counts.get(verdict, 0) + 1
        if record:
            row["verdict"] = verdict
        # a row that does not build or whose line is gone leaves the table with a note
        excused = verdict in EXCUSED or (
            verdict == "survived" and row["note"].startswith(("waived:", "known:")))
        expected = "equivalent" if row["test"] == EQY_TEST else "killed"
        failed |= verdict != expected and not excused
        note = f" ({row['note']})" if row["note"] else ""
        print(f"mutant {row['id']:>3} {row['unit']:<20} {row['file']}:{row['line']} "
              f"{row['test']}: {verdict}{note}")
    summary = ", ".join(f"{count} {verdict}" for verdict, count in sorted(counts.items()))
    print(f"mutants: {len(chosen)} run: {summary}")
    print(f"mutants: run time {time.time() - start:.0f} s with {workers} jobs")
    if record:
        write_table(rows, removed)
    return 1 if failed else 0


def pick(selected):
    """Give each row the shortest test that kills it and passes on the unmodified design.

    Tests are tried shortest first, in the order of MUTANT_ORDER for the directed
    tests and by configuration for the detector tests, and a test that kills the
    mutant is then run on the unmodified design. Rows that no single test kills keep
    their suite test.
    """
    rows, removed = read_table()
    tree = git_tree()
    if selected:
        chosen = [row for row in rows if row["id"] in selected]
    else:
        chosen = [row for row in rows if row["test"] in SUITE_TESTS]
    workers = workers_wanted()
    directed = [f"test-{name}" for name in query("MUTANT_DIRECTED")]
    detector = [f"test-detector-{config}-{test.replace(':', '-')}"
                for config in detector_configs() for test in query("DETECTOR_TESTS")]
    pool_of = {"test-mutant_top": directed, "test-unit_detector": detector}
    baseline = Baseline()
    os.makedirs(WORK, exist_ok=True)

    def pick_one(row):
        suite = row["test"]
        tests = pool_of.get(suite, [])
        root = os.path.join(WORK, "pick-" + row["id"])
        copy_tree(tree, root)
        if apply(row, root):
            return suite, "line gone"
        for test in tests:
            verdict, took = judge(root, test)
            print(f"pick: mutant {row['id']:>3} {test}: {verdict} ({took:.0f} s)", flush=True)
            if verdict == "no build":
                return suite, verdict
            if verdict == "killed":
                passed, clean_took = baseline.result(test)
                print(f"pick: {test} on the unmodified design: "
                      f"{'pass' if passed else 'FAIL'} ({clean_took:.0f} s)", flush=True)
                if passed:
                    return test, verdict
        return suite, "survived"

    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        picked = list(pool.map(pick_one, chosen))
    rows, removed = read_table()
    by_id = {row["id"]: row for row in rows}
    for row, (test, verdict) in zip(chosen, picked):
        print(f"pick: mutant {row['id']:>3} {row['file']}:{row['line']}: {row['test']} -> {test} "
              f"({verdict})")
        by_id[row["id"]]["test"] = test
        by_id[row["id"]]["verdict"] = verdict
    write_table(rows, removed)
    return 0


def main():
    if len(sys.argv) >= 4 and sys.argv[1] == "draw":
        draw(int(sys.argv[2]), sys.argv[3], sys.argv[4] if len(sys.argv) > 4 else None)
        return 0
    if len(sys.argv) == 2 and sys.argv[1] == "locate":
        return locate()
    if len(sys.argv) >= 2 and sys.argv[1] == "pick":
        return pick(set(sys.argv[2:]))
    if len(sys.argv) >= 2 and sys.argv[1] == "run":
        record = "--record" in sys.argv[2:]
        return run({arg for arg in sys.argv[2:] if arg != "--record"}, record)
    print(__doc__)
    return 2


if __name__ == "__main__":
    sys.exit(main())
