#!/usr/bin/env python3
"""Line and branch coverage of the RTL under Verilator."""

import argparse
import os
import re
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TARGET = 90.0
EXCLUSIONS = ROOT / "dv/coverage_exclusions.txt"

# Leave warnings to the lint target, which runs with -Wall
BUILD_ARGS = ["--assert", "--coverage-line", "--coverage-user", "-Wno-fatal"]


def read_filelist(path):
    sources = []
    for line in (ROOT / path).read_text().splitlines():
        line = line.split("//")[0].strip()
        if line.startswith("-f "):
            sources += read_filelist(line[3:].strip())
        elif line:
            sources.append(ROOT / line)
    return sources


def build(args):
    started = time.time()
    out = Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)
    share = Path(subprocess.check_output(["cocotb-config", "--share"], text=True).strip())
    libs = subprocess.check_output(["cocotb-config", "--lib-dir"], text=True).strip()
    verilate = [
        "verilator", "-cc", "--exe", "-Mdir", str(out), "--top-module", args.top, "--vpi", *args.public.split(),
        "--prefix", "Vtop", "-o", args.top, "--timescale", "1ns/1ps",
        "-LDFLAGS", f"-Wl,-rpath,{libs} -L{libs} -lcocotbvpi_verilator",
        *BUILD_ARGS, str(share / "lib/verilator/verilator.cpp"), *map(str, read_filelist(args.files)),
    ]
    say(f"coverage: verilating {args.top} from {args.files}")
    with open(out / "build.log", "w") as log:
        subprocess.run(verilate, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT, check=True)

        # Compile at -O1, in the caller's job pool unless given jobs of its own.
        # At the default -Os some instrumented timing-engine files take over a
        # quarter of an hour, and at -O0 the top level runs far slower.
        jobs = args.jobs or (0 if "jobserver" in os.environ.get("MAKEFLAGS", "") else os.cpu_count())
        subprocess.run(["make", *([f"-j{jobs}"] if jobs else []), "-C", str(out), "-f", "Vtop.mk", "OPT_FAST=-O1"],
                       stdout=log, stderr=subprocess.STDOUT, check=True)
    say(f"coverage: built {args.top} in {time.time() - started:.0f} s")


def run(args):
    from cocotb_tools.runner import get_runner

    started = time.time()
    out = Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)
    data = out / "coverage.dat"
    results = out / "results.xml"
    data.unlink(missing_ok=True)
    results.unlink(missing_ok=True)

    # Drop this folder from the path, because the tests would import this
    # script in place of the coverage package that numba needs
    sys.path = [path for path in sys.path if Path(path or ".").resolve() != ROOT / "scripts"]
    sys.path[0:0] = [str(ROOT / "dv"), str(ROOT / "dv/tests")] + [str(ROOT / path) for path in args.path]
    os.environ.pop("PYTHONPATH", None)
    if args.filter:
        os.environ["COCOTB_TEST_FILTER"] = args.filter

    # Catch the exit that the runner raises when the simulator stops early
    say(f"coverage: running {args.module} on {args.top}" + (f" ({args.filter})" if args.filter else ""))
    try:
        get_runner("verilator").test(
            test_module=args.module,
            hdl_toplevel=args.top,
            hdl_toplevel_lang="verilog",
            build_dir=Path(args.build).resolve(),
            test_dir=out,
            results_xml=str(results),
            plusargs=[f"+verilator+coverage+file+{data}"] + args.plusarg,
            log_file=out / "sim.log",
        )
    except (SystemExit, RuntimeError) as err:
        say(f"coverage: the simulator of {args.module} stopped with {err}, see {out / 'sim.log'}")
    status = subprocess.run([sys.executable, str(ROOT / "tools/cocotb_results.py"), str(results)]).returncode
    if not data.exists():
        say(f"coverage: FAIL no coverage data from {args.module}")
        status = 1
    say(f"coverage: {'FAIL' if status else 'pass'} {out.name} in {time.time() - started:.0f} s")
    return status


def read_exclusions():
    """Return {(file, line): reason} from the committed list."""
    exclusions = {}
    for text in EXCLUSIONS.read_text().splitlines():
        text = text.split("#", 1)[0].strip()
        if text:
            name, line, reason = text.split(None, 2)
            exclusions[(name, int(line))] = reason
    return exclusions


def parse_points(merged, shipped):
    """Return the line and branch points of each shipped file, and every cover point's count."""
    files = {}
    covers = {}
    field = re.compile("\x01([^\x02]*)\x02([^\x01]*)")
    for text in merged.read_text().splitlines():
        if not text.startswith("C '"):
            continue
        body, count = text[3:].rsplit("' ", 1)
        keys = dict(field.findall(body))
        name = os.path.relpath(keys["f"], ROOT)
        if keys.get("t") == "user" and name.startswith("rtl/sva/"):
            label = f"{name}:{keys['l']} {keys.get('o', '')}"
            covers[label] = covers.get(label, 0) + int(count)
        elif name in shipped and keys.get("t") in ("line", "branch"):
            entry = files.setdefault(name, {"line": {}, "branch": {}})

            # Count a line as run when any block over it ran
            for span in keys.get("S", keys["l"]).split(","):
                first, _, last = span.partition("-")
                for line in range(int(first), int(last or first) + 1):
                    entry["line"][line] = entry["line"].get(line, False) or int(count) > 0

            # Count each if, else, case and ternary arm once
            if keys["t"] == "branch":
                point = (int(keys["l"]), keys["n"], keys["o"])
                entry["branch"][point] = entry["branch"].get(point, False) or int(count) > 0
    return files, covers


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def row(name, counts):
    line_hit, line_total, branch_hit, branch_total = counts
    return (f"{name:40} {line_hit:5}/{line_total:<5} {percent(line_hit, line_total):6.1f}"
            f"  {branch_hit:5}/{branch_total:<5} {percent(branch_hit, branch_total):6.1f}")


def report(args):
    out = Path(args.out).resolve()
    missing = [data for data in args.data if not Path(data).exists()]
    for data in missing:
        say(f"coverage: FAIL no data file {data}")
    if missing or not args.data:
        return 1

    # Merge, then annotate the sources and write the lcov file for other viewers
    merged = out / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged), *args.data], check=True)
    subprocess.run(["verilator_coverage", "--write-info", str(out / "merged.info"), str(merged)], check=True)
    subprocess.run(["verilator_coverage", "--annotate", str(out / "annotated"), "--annotate-all", str(merged)],
                   check=True, stdout=subprocess.DEVNULL)

    shipped = [str(path.relative_to(ROOT)) for path in read_filelist("rtl/mdc.f")]
    files, covers = parse_points(merged, shipped)
    exclusions = read_exclusions()
    failed = [f"excluded line {name}:{line} is not a coverage point" for name, line in exclusions
              if line not in files.get(name, {}).get("line", {})]

    # Sum per file, leaving out the listed lines and the arms on them
    rows = [f"{'file':40} {'lines':>11} {'%':>6}  {'branches':>11} {'%':>6}"]
    totals = [0, 0, 0, 0]
    missed = []
    for name in shipped:
        if name not in files:
            rows.append(f"{name:40} {'no points':>11}")
            continue
        lines = {line: hit for line, hit in files[name]["line"].items() if (name, line) not in exclusions}
        arms = {arm: hit for arm, hit in files[name]["branch"].items() if (name, arm[0]) not in exclusions}
        counts = [sum(lines.values()), len(lines), sum(arms.values()), len(arms)]
        totals = [a + b for a, b in zip(totals, counts)]
        rows.append(row(name, counts))
        lines_missed = [str(line) for line, hit in sorted(lines.items()) if not hit]
        arms_missed = [f"{line} {arm}" for (line, _, arm), hit in sorted(arms.items()) if not hit]
        if lines_missed or arms_missed:
            missed.append(f"{name}: lines {', '.join(lines_missed) or '-'}; arms {', '.join(arms_missed) or '-'}")
    rows.append(row("total", totals))
    rows += ["", f"Excluded lines ({len(exclusions)})"] + [f"{name}:{line} {reason}"
                                                          for (name, line), reason in sorted(exclusions.items())]
    rows += ["", f"Cover points ({len(covers)})"] + [f"{count:8} {label}" for label, count in sorted(covers.items())]
    say("\n".join(rows))
    (out / "summary.txt").write_text("\n".join(rows + ["", "Not reached"] + missed) + "\n")

    # Fail below the target, on a cover point never hit, or on no cover points at all
    line_total, branch_total = percent(totals[0], totals[1]), percent(totals[2], totals[3])
    say(f"coverage: lines {line_total:.1f} %, branches {branch_total:.1f} %, target {TARGET:.0f} %, "
        f"{sum(1 for count in covers.values() if count)} of {len(covers)} cover points hit")
    say(f"coverage: report in {out / 'summary.txt'}, annotated sources in {out / 'annotated'}")
    failed += [f"cover point never hit: {label}" for label, count in sorted(covers.items()) if not count]
    if not covers:
        failed.append("no cover points in the merged data")
    if not totals[1] or line_total < TARGET or branch_total < TARGET:
        failed.append("below the target")
    for reason in failed:
        say(f"coverage: FAIL {reason}")
    return 1 if failed else 0


def say(text):
    print(text, flush=True)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    steps = parser.add_subparsers(dest="step", required=True)
    step = steps.add_parser("build", help="build one testbench with coverage")
    step.add_argument("--top", required=True)
    step.add_argument("--files", required=True, help="file list")
    step.add_argument("--public", default="--public-flat-rw", help="what the tests can reach (default everything)")
    step.add_argument("--jobs", type=int, help="compile jobs outside the caller's pool")
    step.add_argument("--out", required=True)
    step = steps.add_parser("run", help="run one test module against a build")
    step.add_argument("--build", required=True)
    step.add_argument("--top", required=True)
    step.add_argument("--module", required=True)
    step.add_argument("--filter", help="cocotb test filter")
    step.add_argument("--path", action="append", default=[], help="extra Python path")
    step.add_argument("--plusarg", action="append", default=[])
    step.add_argument("--out", required=True)
    step = steps.add_parser("report", help="merge the data files and check the targets")
    step.add_argument("--out", required=True)
    step.add_argument("data", nargs="*")
    args = parser.parse_args()
    return {"build": build, "run": run, "report": report}[args.step](args) or 0


if __name__ == "__main__":
    sys.exit(main())
