#!/usr/bin/env python3
"""Line and branch coverage of the RTL under Verilator."""

import argparse
import os
import re
import subprocess
import sys
import time
import xml.etree.ElementTree as ET
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

import cocotb_tools.runner
from cocotb_tools.runner import get_runner

ROOT = Path(__file__).resolve().parent.parent
TARGET = 90.0
EXCLUDED_DIRS = ("rtl/models/", "rtl/sva/")
PERF_CASES = ("perf_latency", "perf_random", "perf_tile")
RANDOM_INIT = ["+verilator+rand+reset+2", "+verilator+seed+7"]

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


def benches():
    top_modules = sorted(path.stem for path in (ROOT / "dv/tests").glob("test_top_*.py"))
    top_jobs = [{"name": module, "module": module} for module in top_modules]
    top_jobs += [{"name": case, "module": "test_perf", "testcase": case} for case in PERF_CASES]
    top_jobs.append({"name": "random_init", "module": "test_top_basic", "plusargs": RANDOM_INIT})
    units = [
        {
            "name": unit.name,
            "toplevel": f"tb_{unit.name}",
            "filelist": f"dv/unit/{unit.name}/files.f",
            "jobs": [{"name": f"test_{unit.name}", "module": f"test_{unit.name}"}],
        }
        for unit in sorted((ROOT / "dv/unit").iterdir())
        if (unit / f"test_{unit.name}.py").exists()
    ]
    top = {"name": "top", "toplevel": "mdc_top", "filelist": "rtl/mdc_sim.f", "jobs": top_jobs}
    return [top] + units


def build(bench, out):
    started = time.time()
    build_dir = out / bench["name"] / "sim_build"
    build_dir.mkdir(parents=True, exist_ok=True)
    get_runner("verilator").build(
        sources=read_filelist(bench["filelist"]),
        hdl_toplevel=bench["toplevel"],
        build_args=BUILD_ARGS,
        build_dir=build_dir,
        timescale=("1ns", "1ps"),
        log_file=build_dir / "build.log",
    )
    say(f"coverage: built {bench['name']} in {time.time() - started:.0f} s")


def run(bench, job, out, deadline=None):
    started = time.time()
    test_dir = out / bench["name"] / job["name"]
    test_dir.mkdir(parents=True, exist_ok=True)
    data = test_dir / "coverage.dat"
    results = test_dir / "results.xml"
    data.unlink(missing_ok=True)
    if deadline is not None and started > deadline:
        say(f"coverage: NOT RUN {bench['name']}/{job['name']}, the time budget is spent")
        return [f"{job['name']}: not run, the time budget is spent"], data

    # Catch the exit that the runner raises when the simulator stops early
    try:
        get_runner("verilator").test(
            test_module=job["module"],
            testcase=job.get("testcase"),
            hdl_toplevel=bench["toplevel"],
            hdl_toplevel_lang="verilog",
            build_dir=out / bench["name"] / "sim_build",
            test_dir=test_dir,
            results_xml=str(results),
            plusargs=[f"+verilator+coverage+file+{data}"] + job.get("plusargs", []),
            log_file=test_dir / "sim.log",
        )
    except (SystemExit, RuntimeError) as err:
        say(f"coverage: {job['name']} simulator exited with {err}")

    failed = read_results(job["name"], results)
    if not data.exists():
        failed.append(f"{job['name']}: no coverage data")
    state = "FAIL" if failed else "pass"
    say(f"coverage: {state} {bench['name']}/{job['name']} in {time.time() - started:.0f} s")
    return failed, data


def known_failures():
    names = set()
    for line in (ROOT / "dv/known_failures.txt").read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            names.add(line.split()[0])
    return names


def read_results(name, results):
    try:
        cases = list(ET.parse(results).getroot().iter("testcase"))
    except (OSError, ET.ParseError) as err:
        return [f"{name}: no results ({err.__class__.__name__})"]
    if not cases:
        return [f"{name}: no test ran"]
    failed = []
    known = known_failures()
    for case in cases:
        if case.find("failure") is None and case.find("error") is None:
            continue
        test = f"{case.get('classname')}.{case.get('name')}"
        if test in known:
            say(f"coverage: known failure {test}")
        else:
            failed.append(test)
    return failed


def last_duration(test_dir):
    """Return the seconds of the previous run, so the longest runs start first."""
    try:
        return sum(float(case.get("time", 0)) for case in ET.parse(test_dir / "results.xml").iter("testcase"))
    except (OSError, ET.ParseError):
        return float("inf")


def source_lines(keys):
    lines = []
    for span in keys.get("S", keys["l"]).split(","):
        first, _, last = span.partition("-")
        lines += range(int(first), int(last or first) + 1)
    return lines


def parse_points(merged):
    """Return the line and branch points of each RTL file, and the cover points."""
    files = {}
    covers = {}
    field = re.compile("\x01([^\x02]*)\x02([^\x01]*)")
    for text in merged.read_text().splitlines():
        if not text.startswith("C '"):
            continue
        body, count = text[3:].rsplit("' ", 1)
        keys = dict(field.findall(body))
        name = os.path.relpath(keys["f"], ROOT)
        hit = int(count) > 0

        # Keep the cover properties of the checkers apart
        if keys.get("t") == "user":
            label = f"{name}:{keys['l']} {keys.get('o', '')}"
            covers[label] = covers.get(label, 0) + int(count)
            continue
        if not name.startswith("rtl/") or name.startswith(EXCLUDED_DIRS):
            continue
        if keys.get("t") not in ("line", "branch"):
            continue
        entry = files.setdefault(name, {"line": {}, "branch": {}})

        # Count a line as run when any block over it ran
        for line in source_lines(keys):
            entry["line"][line] = entry["line"].get(line, False) or hit

        # Count each if, else, case and ternary arm once
        if keys["t"] == "branch":
            point = (int(keys["l"]), keys["n"], keys["o"])
            entry["branch"][point] = entry["branch"].get(point, False) or hit
    return files, covers


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def row(name, counts):
    line_hit, line_total, branch_hit, branch_total = counts
    return (
        f"{name:40} {line_hit:5}/{line_total:<5} {percent(line_hit, line_total):6.1f}"
        f"  {branch_hit:5}/{branch_total:<5} {percent(branch_hit, branch_total):6.1f}"
    )


def summarize(files, covers, report):
    rows = [f"{'file':40} {'lines':>11} {'%':>6}  {'branches':>11} {'%':>6}"]
    totals = [0, 0, 0, 0]
    missed = []
    rtl = [str(path.relative_to(ROOT)) for path in read_filelist("rtl/mdc.f")]
    for name in rtl:
        if name.startswith(EXCLUDED_DIRS):
            continue
        if name not in files:
            rows.append(f"{name:40} {'no points':>11}")
            continue
        lines = files[name]["line"]
        branches = files[name]["branch"]
        counts = [sum(lines.values()), len(lines), sum(branches.values()), len(branches)]
        totals = [a + b for a, b in zip(totals, counts)]
        rows.append(row(name, counts))

        # List what no test reached
        lines_missed = [str(line) for line, hit in sorted(lines.items()) if not hit]
        arms_missed = [f"{line} {arm}" for (line, _, arm), hit in sorted(branches.items()) if not hit]
        if lines_missed or arms_missed:
            missed.append(f"{name}: lines {', '.join(lines_missed) or '-'}; arms {', '.join(arms_missed) or '-'}")
    rows.append(row("total", totals))
    rows += ["", "Cover properties"] + [f"{label}: {count}" for label, count in sorted(covers.items())]

    text = "\n".join(rows)
    say(text)
    report.write_text(text + "\n\nNot reached\n" + "\n".join(missed) + "\n")
    return percent(totals[0], totals[1]), percent(totals[2], totals[3])


def say(text):
    print(text, flush=True)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default="build/coverage")
    parser.add_argument("--only", help="comma separated benches to run (top, ecc, map, ...)")
    parser.add_argument("--tests", help="comma separated runs to keep (test_top_regs, perf_tile, test_ecc, ...)")
    parser.add_argument("--budget", type=float, help="minutes after which no further run starts")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1, help="simulations and compile jobs at a time")
    args = parser.parse_args()
    out = (ROOT / args.out).resolve()
    started = time.time()

    # Drop this folder from the path, because the tests would import this
    # script in place of the coverage package that numba needs
    sys.path = [path for path in sys.path if Path(path or ".").resolve() != ROOT / "scripts"]

    # Reach the environment, the top tests and every unit bench
    for path in [ROOT / "dv", ROOT / "dv/tests"] + sorted((ROOT / "dv/unit").iterdir()):
        sys.path.insert(0, str(path))
    os.environ.pop("PYTHONPATH", None)

    selected = benches()
    if args.only:
        selected = [bench for bench in selected if bench["name"] in args.only.split(",")]
    # Keep the named runs, in the order given, and build their benches in that order
    if args.tests:
        wanted = args.tests.split(",")
        for bench in selected:
            bench["jobs"] = sorted((job for job in bench["jobs"] if job["name"] in wanted),
                                   key=lambda job: wanted.index(job["name"]))
        selected = [bench for bench in selected if bench["jobs"]]
        selected.sort(key=lambda bench: wanted.index(bench["jobs"][0]["name"]))
    deadline = started + 60 * args.budget if args.budget else None

    # Compile the models at -O1, because at the default -Os some instrumented
    # timing-engine files take over a quarter of an hour each, and at -O0 the
    # top level runs about twenty times slower than on the simulator
    os.environ["MAKEFLAGS"] = "OPT_FAST=-O1"

    # Build the benches one after another, each on the allowed compile jobs,
    # and start the runs of each bench as soon as it is built
    cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = args.jobs
    say(f"coverage: building {', '.join(bench['name'] for bench in selected)} with {args.jobs} jobs")
    with ThreadPoolExecutor(args.jobs) as run_pool, ThreadPoolExecutor(1) as build_pool:

        def build_then_run(bench):
            build(bench, out)
            jobs = bench["jobs"]
            if not args.tests:
                jobs = sorted(jobs, key=lambda job: -last_duration(out / bench["name"] / job["name"]))
            return [run_pool.submit(run, bench, job, out, deadline) for job in jobs]

        runs = [run for submitted in build_pool.map(build_then_run, selected) for run in submitted]
        outcomes = [run.result() for run in runs]
    failed = [case for cases, _ in outcomes for case in cases]
    data_files = [str(data) for _, data in outcomes if data.exists()]

    # Merge and annotate
    merged = out / "merged.dat"
    merged.unlink(missing_ok=True)
    subprocess.run(["verilator_coverage", "--write", str(merged)] + data_files, check=True)
    subprocess.run(
        ["verilator_coverage", "--annotate", str(out / "annotated"), "--annotate-all", str(merged)],
        check=True,
        stdout=subprocess.DEVNULL,
    )

    # Report per file and in total
    files, covers = parse_points(merged)
    if not files:
        say("coverage: FAIL no RTL points in the merged data")
        return 1
    line_total, branch_total = summarize(files, covers, out / "summary.txt")
    say(f"coverage: lines {line_total:.1f} %, branches {branch_total:.1f} %, target {TARGET:.0f} %")
    say(f"coverage: report in {out / 'summary.txt'}, annotated sources in {out / 'annotated'}")
    say(f"coverage: finished in {time.time() - started:.0f} s")

    # Fail on a test, a target or a cover property never hit
    failed += [f"cover property never hit: {label}" for label, count in covers.items() if not count]
    if line_total < TARGET or branch_total < TARGET:
        failed.append("below the target")
    for case in failed:
        say(f"coverage: FAIL {case}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
