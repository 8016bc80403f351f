#!/usr/bin/env python3
import argparse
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


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("logs", nargs="*", help="top_trace run logs")
    parser.add_argument("--latency", nargs="*", default=None,
                        help="logs holding 'CPF_RESULT test=latency trigger=KIND ... latency=N' lines")
    args = parser.parse_args()
    if not args.logs:
        parser.error("no run log")

    runs = {}
    missing = []
    failed = False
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
            result = verdict(max(latency[kind] for kind in LATENCY_TRIGGERS) <= LATENCY_MAX)
        else:
            result = "FAILED"
            failed = True
        print(f"{'latency':<10} {'<= 12 cycles (worst)':<22} {figures:<28} {result}")
    else:
        print(f"{'latency':<10} {'<= 12 cycles (worst)':<22} {'measured by the directed tests':<28} -")

    failed |= bool(missing) or not coverage or not noise
    for path in missing:
        print(f"no result line in {path}", file=sys.stderr)
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
