#!/usr/bin/env python3
"""Mutation runs: draw one-line RTL faults into dv/mutants.tsv, or run the rows of tested units.

  mutants.py draw N SEED [CLASS]   add N rows, half control and half datapath, or all of CLASS
  mutants.py run [ID...]   apply each row to a copy of the tree and run its test
"""
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys

TABLE = "dv/mutants.tsv"
CI_UNITS = "dv/mutants_units.txt"
COLUMNS = ["id", "unit", "file", "line", "class", "old", "new", "test", "note"]
EXCLUDED = {"rtl/cpf_pkg.sv", "rtl/cpf_top.sv"}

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


def read_rows():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        lines = [line.rstrip("\n") for line in handle if line.strip()]
    rows = [dict(zip(COLUMNS, line.split("\t"))) for line in lines[1:]]
    for row in rows:
        row.setdefault("note", "")
    return rows


def write_rows(rows):
    with open(TABLE, "w") as handle:
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(row[column] for column in COLUMNS) + "\n")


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
    rows = read_rows()
    taken = {(row["file"], row["line"]) for row in rows}
    found = candidates()
    next_id = max([int(row["id"]) for row in rows] + [0]) + 1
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
                         "test": test_of(unit_of(path)), "note": ""})
            next_id += 1
    os.remove(seed_file)
    write_rows(rows)


def apply(row, root):
    path = os.path.join(root, row["file"])
    if not os.path.exists(path):
        return "line gone"
    with open(path) as handle:
        lines = handle.readlines()
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return "line gone"
        index = matches[0]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)
    return None


def copy_tree(tree, root):
    shutil.rmtree(root, ignore_errors=True)
    for path in tree:
        os.makedirs(os.path.join(root, os.path.dirname(path)), exist_ok=True)
        shutil.copy2(path, os.path.join(root, path))


def run_baseline(test, tree):
    root = os.path.join("build", "mutants", "baseline-" + test)
    copy_tree(tree, root)
    done = subprocess.run(["make", "--no-print-directory", test], cwd=root,
                          capture_output=True, text=True, timeout=1800)
    return done.returncode == 0


def run_one(row, tree):
    root = os.path.join("build", "mutants", row["id"])
    copy_tree(tree, root)
    problem = apply(row, root)
    if problem:
        return problem
    try:
        done = subprocess.run(["make", "--no-print-directory", row["test"]], cwd=root,
                              capture_output=True, text=True, timeout=1800)
    except subprocess.TimeoutExpired:
        return "time-out"
    log = done.stdout + done.stderr
    with open(os.path.join(root, "mutant.log"), "w") as handle:
        handle.write(log)
    if "Exiting due to" in log or "Build failed" in log or "did not build" in log:
        return "no build"
    return "killed" if done.returncode != 0 else "survived"


def run(selected):
    rows = read_rows()
    if not rows:
        print("mutants: table is empty")
        return 1
    with open(CI_UNITS) as handle:
        units = {line.split()[0] for line in handle if line.strip() and not line.startswith("#")}
    tree = subprocess.run(["git", "ls-files"], capture_output=True, text=True,
                          check=True).stdout.split()
    if selected:
        chosen = [row for row in rows if row["id"] in selected]
    else:
        chosen = [row for row in rows if row["unit"] in units]
    workers = max(1, (os.cpu_count() or 2) // 2)
    tests = sorted({row["test"] for row in chosen})
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        baseline = dict(zip(tests, pool.map(lambda test: run_baseline(test, tree), tests)))
    broken = [test for test in tests if not baseline[test]]
    if broken:
        print("mutants: these tests fail on the unmodified design, so no mutant can be judged: " +
              " ".join(broken))
        return 1
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        verdicts = list(pool.map(lambda row: run_one(row, tree), chosen))
    counts = {}
    failed = False
    for row, verdict in zip(chosen, verdicts):
        counts[verdict] = counts.get(verdict, 0) + 1
        # a row that does not build or whose line is gone leaves the table at the next draw
        excused = verdict in ("no build", "line gone") or (
            verdict == "survived" and row["note"].startswith(("waived:", "known:")))
        failed |= verdict != "killed" and not excused
        note = f" ({row['note']})" if row["note"] else ""
        print(f"mutant {row['id']:>3} {row['unit']:<20} {row['file']}:{row['line']} "
              f"{row['test']}: {verdict}{note}")
    summary = ", ".join(f"{count} {verdict}" for verdict, count in sorted(counts.items()))
    print(f"mutants: {len(chosen)} run: {summary}")
    return 1 if failed else 0


def main():
    if len(sys.argv) >= 4 and sys.argv[1] == "draw":
        draw(int(sys.argv[2]), sys.argv[3], sys.argv[4] if len(sys.argv) > 4 else None)
        return 0
    if len(sys.argv) >= 2 and sys.argv[1] == "run":
        return run(set(sys.argv[2:]))
    print(__doc__)
    return 2


if __name__ == "__main__":
    sys.exit(main())
