#!/usr/bin/env python3
import argparse
import collections
import os
import re
import sys

TARGET = 90.0
KNOWN_ISSUES = "dv/known_issues.txt"
COVER_MODULE = "dv/chk/cpf_cover.sv"
KEY_FIELD = re.compile("\x01([^\x02]*)\x02([^\x01]*)")

# file, then a line range or a /pattern/ (which may hold spaces), an optional
# @construct and the reason
EXCLUSION = re.compile(r"(\S+)\s+(?:/(.+?)/|(\d+)(?:-(\d+))?)(?:@(\w+))?\s+(\S.*)")


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def declared_covers(path):
    """Cover properties by label, and covergroup coverpoints and crosses as group.label."""
    with open(path, encoding="utf-8") as handle:
        text = re.sub(r"//[^\n]*", "", handle.read())
    # a macro whose first argument labels a cover property declares one per use
    text = text.replace("\\\n", " ")
    macros = re.findall(r"`define\s+(\w+)\((\w+)[^)]*\)\s*\2\s*:\s*cover\s+property", text)
    text = re.sub(r"`define[^\n]*", "", text)
    names = []
    for macro, _ in macros:
        names += re.findall(r"`" + macro + r"\(\s*(\w+)", text)
    names += re.findall(r"(\w+)\s*:\s*cover\s+property\b", text)
    errors = []
    for group, body in re.findall(r"\bcovergroup\s+(\w+)(.*?)\bendgroup\b", text, re.S):
        labels = re.findall(r"(\w+)\s*:\s*(?:coverpoint|cross)\b", body)
        if len(labels) != len(re.findall(r"\b(?:coverpoint|cross)\b", body)):
            errors.append(f"{path}: covergroup {group} has a coverpoint or cross without a label")
        names += [f"{group}.{label}" for label in labels]
    return names, errors


def read_exclusions(path):
    rules, errors = [], []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            match = EXCLUSION.fullmatch(text)
            if not match:
                errors.append(f"{path}:{number}: needs a file, lines or /pattern/, and a reason")
                continue
            file_name, pattern, first, last, construct, reason = match.groups()
            if len(reason.split()) < 4:
                errors.append(f"{path}:{number}: the reason \"{reason}\" does not say why")
                continue
            if not os.path.isfile(file_name):
                errors.append(f"{path}:{number}: no file {file_name}")
                continue
            with open(file_name, encoding="utf-8", errors="replace") as source:
                lines = source.read().split("\n")
            if pattern:
                hits = {n for n, code in enumerate(lines, 1) if re.search(pattern, code)}
            else:
                hits = set(range(int(first), int(last or first) + 1))
            rules.append({"file": os.path.normpath(file_name), "lines": hits, "used": 0,
                          "construct": construct, "text": text[len(file_name):].strip(),
                          "line": number})
    return rules, errors


def main():
    parser = argparse.ArgumentParser()
    for option in ("--merged", "--data", "--status", "--exclusions", "--report"):
        parser.add_argument(option, required=True)
    parser.add_argument("runs", nargs="+")
    args = parser.parse_args()
    errors = []

    # A listed failure counts its data, since a test that fails late still ran.
    known = set()
    if os.path.isfile(KNOWN_ISSUES):
        with open(KNOWN_ISSUES, encoding="utf-8") as handle:
            known = {line.split()[0] for line in handle
                     if line.strip() and not line.startswith("#")}
    incomplete = set()
    known_runs = 0
    for run in args.runs:
        status = os.path.join(args.status, run + ".txt")
        fields = open(status, encoding="utf-8").read().split() if os.path.isfile(status) else []
        target, result = fields if len(fields) == 2 else (run, "none")
        data = os.path.join(args.data, run + ".dat")
        if result == "FAIL" and target in known:
            known_runs += 1
            errors.append(f"test failed in {run} ({target}), listed in {KNOWN_ISSUES}")
            continue
        if result != "PASS":
            incomplete.add(run)
            errors.append(f"test failed in {run} ({target}, result {result})")
        if not os.path.isfile(data) or os.path.getsize(data) == 0:
            incomplete.add(run)
            errors.append(f"{run} produced no coverage data")
    failed = bool(incomplete)

    rules, rule_errors = read_exclusions(args.exclusions)
    declared, cover_errors = declared_covers(COVER_MODULE)
    errors += rule_errors + cover_errors
    failed |= bool(rule_errors or cover_errors or not declared)

    # Points are merged over instances, parameter sets and testbenches, so a
    # statement counts as covered when any run reached it in any instance.
    code = collections.defaultdict(int)
    covers = collections.defaultdict(lambda: collections.defaultdict(int))
    unparsed = 0
    with open(args.merged, encoding="utf-8", errors="replace") as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", line.rstrip("\n"))
            fields = dict(KEY_FIELD.findall(match.group(1))) if match else {}
            if "f" not in fields or "t" not in fields:
                unparsed += 1
                continue
            count = int(match.group(2))
            if fields["t"] == "user":
                covers[fields.get("h", "").split(".")[-1]][""] += count
            elif fields["t"] == "covergroup":
                # hierarchy group.point.bin, where a cross bin has no dot
                group = fields.get("page", "").split("/")[-1]
                point, _, bin_name = fields.get("h", "").partition(group + ".")[2].partition(".")
                covers[f"{group}.{point}"][bin_name] += count
            elif fields["t"] in ("line", "branch"):
                file_name = os.path.normpath(os.path.relpath(fields["f"]))
                if file_name.startswith("rtl/"):
                    code[(file_name, int(fields.get("l", 0)), fields.get("n", ""), fields["t"],
                          fields.get("o", ""))] += count
    if unparsed:
        errors.append(f"{unparsed} lines of {args.merged} could not be read")
        failed = True

    per_file = collections.defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    misses = []
    for (file_name, line, _, kind, construct), count in sorted(code.items()):
        rule = next((rule for rule in rules if rule["file"] == file_name and line in rule["lines"]
                     and rule["construct"] in (None, construct)), None)
        if rule:
            rule["used"] += 1
            continue
        per_file[file_name][kind][0] += count > 0
        per_file[file_name][kind][1] += 1
        if not count:
            misses.append(f"{file_name}:{line} {kind} {construct}")
    for rule in rules:
        if not rule["used"]:
            errors.append(f"exclusion {args.exclusions}:{rule['line']} matches nothing")
            failed = True

    # every shipped file with statements must have points
    with open("rtl/cpf_top.f", encoding="utf-8") as handle:
        shipped = [line.split("//")[0].strip() for line in handle]
    for file_name in [os.path.normpath(name) for name in shipped if name.endswith(".sv")]:
        with open(file_name, encoding="utf-8") as handle:
            has_code = re.search(r"\b(always_ff|always_comb|always|assign|function)\b",
                                 handle.read())
        if has_code and file_name not in per_file and not file_name.endswith("_pkg.sv"):
            errors.append(f"no points of {file_name} in the data")
            failed = True

    totals = {kind: [sum(row[kind][i] for row in per_file.values()) for i in (0, 1)]
              for kind in ("line", "branch")}
    table = [f"{'file':<36} {'lines':^13} {'%':>6} {'branches':^13} {'%':>6}"]
    for file_name, row in sorted(per_file.items()) + [("total", totals)]:
        cells = [f"{row[kind][0]:>6}/{row[kind][1]:<6} {percent(*row[kind]):>6.1f}"
                 for kind in totals]
        table.append(f"{file_name:<36} " + " ".join(cells))
    for kind in totals:
        if not totals[kind][1]:
            errors.append(f"no {kind} points of rtl/ in the data")
            failed = True

    # A cover point is hit when all of its bins are. One that is missing from the
    # data was compiled into no run, so the run is incomplete.
    names = declared + sorted(set(covers) - set(declared))
    cover_table = [f"{'cover point':<52} {'bins hit':>9} {'hits':>10}"]
    not_hit = []
    for name in names:
        if name not in covers:
            errors.append(f"cover point {name} of {COVER_MODULE} is not in the data")
            failed = True
            cover_table.append(f"{name:<52} {'no data':>9} {'-':>10}")
            not_hit.append(name)
            continue
        bins = list(covers[name].values())
        hit = sum(1 for count in bins if count)
        cover_table.append(f"{name:<52} {f'{hit}/{len(bins)}':>9} {sum(bins):>10}")
        if hit < len(bins):
            not_hit.append(name)
    cover_hit = len(names) - len(not_hit)

    with open(args.report, "w", encoding="utf-8") as handle:
        handle.write("\n".join(table + [""] + cover_table) + "\n\n")
        handle.write(f"runs {len(args.runs)}, failed or without data {len(incomplete)}, "
                     f"failed as known issues {known_runs}\n")
        handle.writelines(f"excluded {rule['used']:>4} points: {rule['file']} {rule['text']}\n"
                          for rule in rules)
        handle.write("\nuncovered points (file, line, type, construct)\n")
        handle.writelines(miss + "\n" for miss in misses)

    print("\n".join(table + [""] + cover_table + [""] + ["coverage: " + error for error in errors]))
    for name, kind in (("lines", "line"), ("branches", "branch")):
        value = percent(*totals[kind])
        print(f"coverage {name}: {totals[kind][0]}/{totals[kind][1]} = {value:.1f}% "
              f"(target {TARGET:.0f}%, {'met' if value >= TARGET else 'MISSED'})")
    print(f"coverage cover points: {cover_hit}/{len(names)} hit ({'MISSED' if not_hit else 'met'})")
    if not_hit:
        print(f"coverage cover points: not hit: {' '.join(not_hit)}")
    print(f"coverage: full report in {args.report}, annotated sources next to it")
    print(f"coverage: lines {percent(*totals['line']):.1f}% "
          f"branches {percent(*totals['branch']):.1f}% cover points {cover_hit}/{len(names)}")

    # a missed figure is reported, and only an incomplete run fails
    if failed:
        print("coverage: FAILED, the run is incomplete (see the lines above)")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
