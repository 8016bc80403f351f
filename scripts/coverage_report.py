#!/usr/bin/env python3
"""Summarize a merged Verilator coverage file for the RTL under rtl/."""

import argparse
import collections
import os
import re
import sys

TARGET_PERCENT = 90.0
KEY_FIELD = re.compile("\x01([^\x02]*)\x02([^\x01]*)")
KNOWN_ISSUES = "dv/known_issues.txt"
MIN_REASON_WORDS = 4

# cover points of the verification plan's table, by their names in cpf_cover
PLAN_COVERS = [
    "cover_window_write_held",
    "cover_cancel_after_flush",
    "cover_cancel_after_context_switch",
    "cover_cancel_after_priv_change",
    "cover_queue_full_ready_low",
    "cover_physical_duplicate",
    "cover_probation_restore",
    "cover_tracker_full",
    "cover_tracker_aged_out",
    "cover_hop_demoted",
    "cover_chain_budget_end",
    "cover_later_target_trigger",
    "cover_apb_at_reset_release",
]

# A pattern may hold spaces, so it ends at the first slash followed by blank space.
PATTERN_RULE = re.compile(r"(\S+)\s+/(.+?)/(?:@(\w+))?\s+(\S.*)")
RANGE_RULE = re.compile(r"(\S+)\s+(\d+)(?:-(\d+))?(?:@(\w+))?\s+(\S.*)")


def read_points(path):
    """Points of a merged file, and the lines that could not be read."""
    points = []
    unparsed = []
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            if line.startswith("#") or not line.strip():
                continue
            try:
                if not line.startswith("C '"):
                    raise ValueError
                key, count = line.rstrip("\n").rsplit(" ", 1)
                fields = dict(KEY_FIELD.findall(key[3:-1]))
                fields["count"] = int(count)
                if "f" not in fields or "t" not in fields:
                    raise ValueError
            except ValueError:
                unparsed.append(number)
                continue
            points.append(fields)
    return points, unparsed


def known_targets(path):
    targets = set()
    if os.path.isfile(path):
        with open(path, encoding="utf-8") as handle:
            for line in handle:
                if line.strip() and not line.startswith("#"):
                    targets.add(line.split()[0])
    return targets


def design_files(root):
    """The shipped rtl files, from the file list of the top level."""
    path = os.path.join(root, "rtl", "cpf_top.f")
    if not os.path.isfile(path):
        return []
    with open(path, encoding="utf-8") as handle:
        names = [line.split("//")[0].strip() for line in handle]
    return [os.path.normpath(name) for name in names if name.endswith(".sv")]


def has_statements(path):
    """A file that only instantiates units, as the top level does, has no points."""
    with open(path, encoding="utf-8") as handle:
        text = handle.read()
    return re.search(r"\b(always_ff|always_comb|always|assign|function)\b", text) is not None


def repo_path(path, root):
    if os.path.isabs(path):
        path = os.path.relpath(path, root)
    return os.path.normpath(path)


def read_exclusions(path, root):
    rules = []
    errors = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            by_pattern = PATTERN_RULE.fullmatch(text)
            by_lines = RANGE_RULE.fullmatch(text)
            if by_pattern:
                file_name, pattern, construct, reason = by_pattern.groups()
                rule = {"pattern": re.compile(pattern)}
                where = f"/{pattern}/"
            elif by_lines:
                file_name, first, last, construct, reason = by_lines.groups()
                rule = {"lines": (int(first), int(last or first))}
                where = f"{first}-{last}" if last else first
            else:
                errors.append(f"{path}:{number}: needs a file, a line range or /pattern/ "
                              "and a reason")
                continue
            if len(reason.split()) < MIN_REASON_WORDS:
                errors.append(f"{path}:{number}: the reason \"{reason}\" does not say why")
                continue
            construct = construct or ""
            if construct:
                where += "@" + construct
            rule["construct"] = construct
            if not os.path.isfile(os.path.join(root, file_name)):
                errors.append(f"{path}:{number}: no file {file_name}")
                continue
            rule.update(file=os.path.normpath(file_name), reason=reason, where=where, used=0,
                        line=number)
            rules.append(rule)
    return rules, errors


def source_lines(root, file_name, cache):
    if file_name not in cache:
        with open(os.path.join(root, file_name), encoding="utf-8", errors="replace") as handle:
            cache[file_name] = handle.read().split("\n")
    return cache[file_name]


def excluded(point_file, line, construct, rules, root, cache):
    for rule in rules:
        if rule["file"] != point_file or rule["construct"] not in ("", construct):
            continue
        if "lines" in rule:
            hit = rule["lines"][0] <= line <= rule["lines"][1]
        else:
            text = source_lines(root, point_file, cache)
            hit = 0 < line <= len(text) and rule["pattern"].search(text[line - 1]) is not None
        if hit:
            rule["used"] += 1
            return True
    return False


def percent(covered, total):
    return 100.0 * covered / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--merged", required=True)
    parser.add_argument("--data", required=True)
    parser.add_argument("--status", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--report", required=True)
    parser.add_argument("runs", nargs="+")
    args = parser.parse_args()
    root = os.getcwd()
    failed = False
    out = []

    # runs
    missing = []
    test_failures = []
    known_failures = []
    known = known_targets(KNOWN_ISSUES)
    for run in args.runs:
        data = os.path.join(args.data, run + ".dat")
        if not os.path.isfile(data) or os.path.getsize(data) == 0:
            missing.append(run)
        status = os.path.join(args.status, run + ".txt")
        if os.path.isfile(status):
            with open(status, encoding="utf-8") as handle:
                fields = handle.read().split()
            target, result = (fields + ["?", "?"])[:2] if len(fields) != 2 else fields
            if result == "PASS":
                pass
            elif result == "FAIL" and target in known:
                known_failures.append(f"{run} ({target})")
            else:
                test_failures.append(f"{run} ({target})")
        else:
            test_failures.append(f"{run} (did not run)")
    # a test that stops on a listed failure writes no data, and the other runs still count
    known_runs = {entry.split(" (")[0] for entry in known_failures}
    missing_known = [run for run in missing if run in known_runs]
    missing = [run for run in missing if run not in known_runs]
    for run in missing:
        out.append(f"coverage: {run} produced no coverage data")
    for run in test_failures:
        out.append(f"coverage: test failed in {run}")
    for run in known_failures:
        note = "it wrote no coverage data" if run.split(" (")[0] in missing_known else "its data counts"
        out.append(f"coverage: test failed in {run}, listed in {KNOWN_ISSUES}; {note}")
    failed |= bool(missing) or bool(test_failures)

    # exclusions
    rules, errors = read_exclusions(args.exclusions, root)
    out.extend("coverage: " + error for error in errors)
    failed |= bool(errors)

    # Points are merged over instances, parameter sets and testbenches: a
    # statement counts as covered when any run reached it in any instance.
    code = collections.defaultdict(int)
    covers = collections.defaultdict(int)
    cache = {}
    excluded_points = set()
    points, unparsed = read_points(args.merged)
    if unparsed:
        out.append(f"coverage: {len(unparsed)} lines of {args.merged} could not be read "
                   f"(first at line {unparsed[0]})")
        failed = True
    for point in points:
        point_file = repo_path(point.get("f", ""), root)
        kind = point.get("t", "")
        if kind == "user":
            key = (point_file, point.get("o", ""))
            covers[key] += point["count"]
            continue
        if not point_file.startswith("rtl" + os.sep) or kind not in ("line", "branch"):
            continue
        line = int(point.get("l", "0"))
        key = (point_file, line, point.get("n", ""), kind, point.get("o", ""))
        if key in excluded_points or excluded(point_file, line, key[4], rules, root, cache):
            excluded_points.add(key)
            continue
        code[key] += point["count"]

    for rule in rules:
        if rule["used"] == 0:
            out.append(f"coverage: exclusion {rule['file']} {rule['where']} "
                       f"({args.exclusions}:{rule['line']}) matches nothing")
            failed = True

    per_file = collections.defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    misses = collections.defaultdict(list)
    for (file_name, line, _, kind, comment), count in code.items():
        per_file[file_name][kind][1] += 1
        if count:
            per_file[file_name][kind][0] += 1
        else:
            misses[file_name].append((line, kind, comment))

    table = [f"{'file':<36} {'lines':^13} {'%':>6} {'branches':^13} {'%':>6}"]
    totals = {"line": [0, 0], "branch": [0, 0]}
    for file_name in sorted(per_file):
        row = per_file[file_name]
        for kind in totals:
            totals[kind][0] += row[kind][0]
            totals[kind][1] += row[kind][1]
        lines, branches = row["line"], row["branch"]
        table.append(f"{file_name:<36} {lines[0]:>6}/{lines[1]:<6} "
                     f"{percent(*lines):>6.1f} {branches[0]:>6}/{branches[1]:<6} "
                     f"{percent(*branches):>6.1f}")
    line_percent = percent(*totals["line"])
    branch_percent = percent(*totals["branch"])
    table.append(f"{'total':<36} {totals['line'][0]:>6}/{totals['line'][1]:<6} "
                 f"{line_percent:>6.1f} {totals['branch'][0]:>6}/{totals['branch'][1]:<6} "
                 f"{branch_percent:>6.1f}")

    # the plan's cover points by name, plus any other cover statement compiled in
    by_name = collections.defaultdict(int)
    for (file_name, name), count in covers.items():
        by_name[name.split(".")[-1]] += count
    absent = [name for name in PLAN_COVERS if name not in by_name]
    for name in absent:
        out.append(f"coverage: cover point {name} of the verification plan is not in the data")
    failed |= bool(absent)
    cover_table = [f"{'cover point':<44} {'hits':>10}"]
    cover_hit = 0
    for name in PLAN_COVERS + sorted(set(by_name) - set(PLAN_COVERS)):
        count = by_name.get(name, 0)
        cover_table.append(f"{name:<44} {count:>10}")
        cover_hit += count > 0
    cover_total = len(set(PLAN_COVERS) | set(by_name))

    # every shipped file and every kind of point must be in the data
    for kind, name in (("line", "line"), ("branch", "branch")):
        if not any(row[kind][1] for row in per_file.values()):
            out.append(f"coverage: no {name} points of rtl/ in the data")
            failed = True
    for file_name in design_files(root):
        if file_name not in per_file and not file_name.endswith("_pkg.sv") and \
                has_statements(os.path.join(root, file_name)):
            out.append(f"coverage: no points of {file_name} in the data")
            failed = True

    with open(args.report, "w", encoding="utf-8") as handle:
        handle.write("\n".join(table) + "\n\n" + "\n".join(cover_table) + "\n\n")
        handle.write(f"runs {len(args.runs)}, without data {len(missing)}, "
                     f"failed tests {len(test_failures)}, failed as known issues "
                     f"{len(known_failures)}\n")
        for rule in rules:
            handle.write(f"excluded {rule['used']:>4} points: {rule['file']} {rule['where']}: "
                         f"{rule['reason']}\n")
        handle.write("\nuncovered points (file, line, type, construct)\n")
        for file_name in sorted(misses):
            for line, kind, comment in sorted(misses[file_name]):
                handle.write(f"{file_name}:{line} {kind} {comment}\n")

    print("\n".join(table))
    print()
    print("\n".join(cover_table))
    print()
    for line in out:
        print(line)
    for name, kind in (("lines", "line"), ("branches", "branch")):
        value = percent(*totals[kind])
        verdict = "met" if value >= TARGET_PERCENT else "MISSED"
        print(f"coverage {name}: {totals[kind][0]}/{totals[kind][1]} = {value:.1f}% "
              f"(target {TARGET_PERCENT:.0f}%, {verdict})")
        if value < TARGET_PERCENT:
            below = [f for f in sorted(per_file) if percent(*per_file[f][kind]) < TARGET_PERCENT]
            print(f"coverage {name}: files under target: {' '.join(below)}")
    cover_verdict = "met" if cover_total and cover_hit == cover_total else "MISSED"
    print(f"coverage cover points: {cover_hit}/{cover_total} hit ({cover_verdict})")
    if cover_verdict != "met":
        never = [name for (_, name), count in sorted(covers.items()) if count == 0]
        print(f"coverage cover points: never hit: {' '.join(never) if never else 'none found'}")
    print(f"coverage: full report in {args.report}, annotated sources next to it")
    print(f"coverage: lines {line_percent:.1f}% branches {branch_percent:.1f}% "
          f"cover points {cover_hit}/{cover_total}")
    # a missed figure is reported, and only an incomplete run fails
    if failed:
        print("coverage: FAILED, the run is incomplete (see the lines above)")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
