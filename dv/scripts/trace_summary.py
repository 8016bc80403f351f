#!/usr/bin/env python3
"""Print the stated targets from top_trace result lines (and a latency line)."""

import argparse
import bisect
import statistics
import sys

COVERAGE_MIN = 40.0
ACCURACY_MIN = 60.0
NOISE_MAX = 1.0
LATENCY_MAX = 12
LATENCY_TRIGGERS = ("demand", "baseline", "hop")


def result_lines(path):
    with open(path) as log:
        for line in log:
            if line.startswith("CPF_RESULT "):
                yield dict(field.split("=", 1) for field in line.split()[1:] if "=" in field)


def mode(result):
    if result.get("noise") == "random_values":
        return "noise"
    return "off" if result.get("corr") == "0" else "on"


def verdict(met):
    return "MET" if met else "MISSED"


class SplitError(Exception):
    pass


SPLIT_ROWS = {
    "outside": "right, loaded after the window",
    "other_load": "wrong, loaded by another load only",
    "no_load": "wrong, loaded by no later load",
}


def trace_loads(path, target_pcs):
    """Record indices of the replayed loads, by virtual line, as the testbench numbers them."""
    markers = {}
    loads = []
    index = 0
    with open(path) as trace:
        for number, line in enumerate(trace, 1):
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.split()
            if len(fields) != 9:
                raise SplitError(f"{path}:{number}: unparsed trace line")
            kind, pc, _, _, _, value, addr = fields[:7]
            if kind == "R" and value != "-" and int(value, 16) < 4:
                markers[int(value, 16)] = index
            elif kind in ("L", "A"):
                loads.append((index, int(pc, 16), int(addr, 16) >> 6))
            index += 1
    if any(m not in markers for m in (1, 2, 3)):
        raise SplitError(f"{path}: a region marker is missing")
    any_load = {}
    target = {}
    target_runs = []
    for index, pc, vline in loads:
        if not markers[1] < index < markers[3]:
            continue
        any_load.setdefault(vline, []).append(index)
        if pc in target_pcs:
            target.setdefault(vline, []).append(index)
            target_runs.append(index)
    return any_load, target, target_runs


def first_at(positions, start):
    """First record index at or after start, or None."""
    if not positions:
        return None
    k = bisect.bisect_left(positions, start)
    return positions[k] if k < len(positions) else None


def score_split(run_log, pf_log, trace):
    """Split the unscored correlation requests of one run by where their line is loaded."""
    results = [r for r in result_lines(run_log) if r.get("test") == "top_trace"]
    if not results:
        raise SplitError(f"{run_log}: no result line")
    result = results[-1]
    window = int(result["score_window"])
    target_pcs = set()
    with open(run_log) as log:
        for line in log:
            if line.startswith("CPF_TARGET "):
                fields = dict(f.split("=", 1) for f in line.split()[1:] if "=" in f)
                target_pcs.add(int(fields["pc"], 16))
    if not target_pcs:
        raise SplitError(f"{run_log}: no target load")
    any_load, target, target_runs = trace_loads(trace, target_pcs)

    counts = {"issued": 0, "scored": 0}
    rows = {kind: {"requests": 0, "behind": 0, "distance": [], "records": [], "back": []}
            for kind in SPLIT_ROWS}
    with open(pf_log) as requests:
        for number, line in enumerate(requests, 1):
            if line.startswith("#") or not line.strip():
                continue
            fields = line.split()
            if len(fields) != 12:
                raise SplitError(f"{pf_log}:{number}: unparsed request line")
            head, engine = int(fields[1]), int(fields[2])
            vline = int(fields[5], 16)
            measured, scored = int(fields[9]), int(fields[10])
            if engine != 0 or not measured:
                continue
            counts["issued"] += 1
            if scored:
                counts["scored"] += 1
                continue
            positions = target.get(vline, [])
            later = first_at(positions, head)
            if later is not None and later < head + window:
                raise SplitError(f"{pf_log}:{number}: unscored request that the trace scores")
            if later is not None:
                row = rows["outside"]
                row["distance"].append(bisect.bisect_left(target_runs, later) -
                                       bisect.bisect_left(target_runs, head))
                row["records"].append(later - head)
            elif first_at(any_load.get(vline), head) is not None:
                row = rows["other_load"]
            else:
                row = rows["no_load"]
            row["requests"] += 1

            # a line that the target load read shortly before the request came too late
            k = bisect.bisect_left(positions, head)
            if k > 0 and positions[k - 1] >= head - window:
                row["behind"] += 1
                row["back"].append(bisect.bisect_left(target_runs, head) -
                                   bisect.bisect_left(target_runs, positions[k - 1]))
    if counts["issued"] != int(result["corr_issued"]) or \
            counts["scored"] != int(result["corr_scored"]):
        raise SplitError(f"{pf_log}: {counts['issued']} requests and {counts['scored']} scored, "
                         f"the result line gives {result['corr_issued']} and "
                         f"{result['corr_scored']}")
    return result, window, counts, rows


def spread(values):
    if not values:
        return "-"
    middle = statistics.median(values)
    return f"{min(values)} / {middle:.0f} / {max(values)}"


def print_split(run_log, pf_log, trace):
    result, window, counts, rows = score_split(run_log, pf_log, trace)
    unscored = counts["issued"] - counts["scored"]
    print(f"score split of {result['kernel']} (seed {result['seed']}, window {window}): "
          f"{counts['issued']} correlation requests, {counts['scored']} scored, "
          f"{unscored} not scored")
    print(f"  {'unscored line':<34} {'requests':>8} {'ahead min/median/max':>24} "
          f"{'read before':>11} {'behind min/median/max':>22}")
    for kind, text in SPLIT_ROWS.items():
        row = rows[kind]
        print(f"  {text:<34} {row['requests']:>8} {spread(row['distance']):>24} "
              f"{row['behind']:>11} {spread(row['back']):>22}")
    print("  ahead and behind count executions of the target loads from the request to the next "
          "and from the last read before it, within the window")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("logs", nargs="*", help="top_trace run logs")
    parser.add_argument("--latency", nargs="*", default=None,
                        help="logs holding 'CPF_RESULT test=latency trigger=KIND ... latency=N' lines")
    parser.add_argument("--score-split", nargs=3, action="append", default=[],
                        metavar=("RUN_LOG", "PF_LOG", "TRACE"),
                        help="split the unscored correlation requests of one run, from its "
                             "+pf_log request log and its trace")
    args = parser.parse_args()
    if not args.logs and not args.score_split:
        parser.error("no run log")

    # the split reads the request log and the trace, and never changes the score
    for run_log, pf_log, trace in args.score_split:
        try:
            print_split(run_log, pf_log, trace)
        except (OSError, KeyError, ValueError, SplitError) as error:
            print(f"score split of {run_log}: {error}", file=sys.stderr)
            sys.exit(1)
    if not args.logs:
        sys.exit(0)

    runs = {}
    missing = []
    for path in args.logs:
        try:
            found = [r for r in result_lines(path) if r.get("test") == "top_trace"]
        except OSError:
            found = []
        if not found:
            missing.append(path)
            continue
        result = found[-1]
        runs[(result["kernel"], mode(result))] = result

    kernels = sorted({kernel for kernel, _ in runs})
    coverage = {}
    used = issued = 0
    noise = {}
    # late: target misses that merged into a prefetch's MSHR, counted as
    # covered in the 'with late' column only; speedup is of the measured region
    print(f"{'kernel':<12} {'off miss':>9} {'on miss':>9} {'coverage':>9} {'with late':>9} "
          f"{'speedup':>8} {'issued':>7} {'used':>7} {'accuracy':>9} {'score':>7} {'noise/1k':>9}")
    for kernel in kernels:
        off = runs.get((kernel, "off"))
        on = runs.get((kernel, "on"))
        noisy = runs.get((kernel, "noise"))
        row = [kernel] + ["-"] * 10
        if off and on and int(off["target_misses"]) > 0:
            base = int(off["target_misses"])
            coverage[kernel] = 100.0 * (1.0 - int(on["target_misses"]) / base)
            with_late = 100.0 * (1.0 - (int(on["target_misses"]) - int(on.get("target_late", 0))) / base)
            speedup = int(off["measured_cycles"]) / max(1, int(on["measured_cycles"]))
            row[1:6] = [off["target_misses"], on["target_misses"], f"{coverage[kernel]:.1f}%",
                        f"{with_late:.1f}%", f"{speedup:.3f}"]
        if on:
            used += int(on["corr_used"])
            issued += int(on["corr_issued"])
            row[6:10] = [on["corr_issued"], on["corr_used"], on["corr_accuracy"] + "%",
                         on["corr_score"] + "%"]
        if noisy:
            noise[kernel] = float(noisy["corr_per_kilo_after_50k"])
            row[10] = f"{noise[kernel]:.3f}"
        print(f"{row[0]:<12} {row[1]:>9} {row[2]:>9} {row[3]:>9} {row[4]:>9} {row[5]:>8} "
              f"{row[6]:>7} {row[7]:>7} {row[8]:>9} {row[9]:>7} {row[10]:>9}")

    print()
    print(f"{'target':<10} {'figure':<22} {'measured':<28} result")
    if coverage:
        mean = sum(coverage.values()) / len(coverage)
        print(f"{'coverage':<10} {'>= 40% (mean)':<22} {f'{mean:.1f}% over {len(coverage)} kernels':<28} "
              f"{verdict(mean >= COVERAGE_MIN)}")
    else:
        print(f"{'coverage':<10} {'>= 40% (mean)':<22} {'no figure':<28} FAILED")
    if issued:
        accuracy = 100.0 * used / issued
        print(f"{'accuracy':<10} {'>= 60%':<22} {f'{accuracy:.1f}% of {issued} requests':<28} "
              f"{verdict(accuracy >= ACCURACY_MIN)}")
    else:
        print(f"{'accuracy':<10} {'>= 60%':<22} {'no correlation request':<28} MISSED")
    if noise:
        worst = max(noise, key=noise.get)
        print(f"{'noise':<10} {'< 1 per 1,000 (worst)':<22} "
              f"{f'{noise[worst]:.3f} per 1,000 ({worst})':<28} {verdict(noise[worst] < NOISE_MAX)}")
    else:
        print(f"{'noise':<10} {'< 1 per 1,000 (worst)':<22} {'no figure':<28} FAILED")

    # one figure per trigger kind, the worst of them against the target
    if args.latency is not None:
        latency = {}
        for path in args.latency:
            try:
                for r in result_lines(path):
                    if r.get("test") == "latency" and "latency" in r and "trigger" in r:
                        latency[r["trigger"]] = int(r["latency"])
            except OSError:
                pass
        figures = ", ".join(f"{kind} {latency[kind]}" if kind in latency else f"{kind} -"
                            for kind in LATENCY_TRIGGERS)
        if all(kind in latency for kind in LATENCY_TRIGGERS):
            worst = max(latency[kind] for kind in LATENCY_TRIGGERS)
            result = verdict(worst <= LATENCY_MAX)
        else:
            result = "FAILED"
        print(f"{'latency':<10} {'<= 12 cycles (worst)':<22} {figures:<28} {result}")
    else:
        print(f"{'latency':<10} {'<= 12 cycles (worst)':<22} {'measured by the directed tests':<28} -")

    failed = bool(missing) or not coverage or not noise
    for path in missing:
        print(f"no result line in {path}", file=sys.stderr)
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
