#!/usr/bin/env python3
"""Draw, run and check the RTL mutant table."""

import argparse
import concurrent.futures
import csv
import hashlib
import os
import random
import re
import shutil
import signal
import subprocess
import sys
import tempfile
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants.csv"
SEED_FILE = ROOT / "dv" / "mutants.seed"
WORK = Path(os.environ.get("MUTANT_WORK", ROOT / "build" / "mutants")).resolve()
COLUMNS = ["id", "file", "line", "operator", "control", "test", "old", "new", "waiver"]
NOTE = [
    "# Deliberate test bugs. Each row is a one-line fault that scripts/mutants.py applies to a copy",
    "# of the RTL under build/mutants/ to show that the named test catches it. The RTL never holds them.",
    "# A row is removed only when it does not build or its line is gone. A survivor needs a new test",
    "# or a proof of equivalence, and at most two rows may carry a waiver with its reason.",
]
MAX_WAIVERS = 2
PROVED = "proved equivalent"
PER_FILE_CAP = 3
TIMEOUT_S = 900

# Tests by name, each a command run from the root of the copy
UNIT_RUN = "PYTHONPATH=dv/unit/{unit} tools/run_cocotb.sh tb_{unit} test_{unit} {build} dv/unit/{unit}/files.f"
TESTS = {
    "ecc": UNIT_RUN.format(unit="ecc", build="{build}"),
    "map": UNIT_RUN.format(unit="map", build="{build}"),
    "timing": UNIT_RUN.format(unit="timing", build="{build}"),
    "refresh": UNIT_RUN.format(unit="refresh", build="{build}"),
    "policy": "make --no-print-directory BUILD={build} top-test_top_policy",
    "top": "make --no-print-directory -j4 BUILD={build} top-test_top_basic top-test_top_ordering "
    "top-test_top_ecc top-test_top_hammer",
    "replay": UNIT_RUN.format(unit="replay", build="{build}"),
    "errors": "make --no-print-directory BUILD={build} top-test_top_errors",
    "scrub": "make --no-print-directory BUILD={build} top-test_top_scrub",
    "power": "make --no-print-directory -j3 BUILD={build} top-test_top_power top-test_top_init top-test_top_regs",
    "perf": "make --no-print-directory -j2 BUILD={build} top-test_top_regs perf-latency",
}

# Units with a testbench of their own; every other file is caught by the top-level tests
UNIT_OF_FILE = {
    "rtl/subch/mdc_ecc_enc.sv": "ecc",
    "rtl/subch/mdc_ecc_dec.sv": "ecc",
    "rtl/map/mdc_addr_map.sv": "map",
    "rtl/subch/mdc_timing.sv": "timing",
    "rtl/subch/mdc_timing_rank.sv": "timing",
    "rtl/subch/mdc_timing_bank.sv": "timing",
    "rtl/subch/mdc_timing_counter.sv": "timing",
    "rtl/subch/mdc_refresh.sv": "refresh",
    "rtl/subch/mdc_refresh_raa.sv": "refresh",
    "rtl/subch/mdc_refresh_limiter.sv": "refresh",
    "rtl/subch/mdc_replay.sv": "replay",
    "rtl/subch/mdc_replay_ack.sv": "replay",
    "rtl/subch/mdc_replay_ctrl.sv": "replay",
    "rtl/subch/mdc_err_mgr.sv": "errors",
    "rtl/subch/mdc_err_mgr_action.sv": "errors",
    "rtl/subch/mdc_err_mgr_addr.sv": "errors",
    "rtl/subch/mdc_err_mgr_dev.sv": "errors",
    "rtl/subch/mdc_err_mgr_log.sv": "errors",
    "rtl/subch/mdc_scrub.sv": "scrub",
    "rtl/subch/mdc_power.sv": "power",
    "rtl/regs/mdc_init_seq.sv": "power",
    "rtl/regs/mdc_perf.sv": "perf",
    "rtl/regs/mdc_perf_counter.sv": "perf",
    "rtl/regs/mdc_perf_latency.sv": "perf",
    "rtl/regs/mdc_perf_probe.sv": "perf",
}

CONTROL_NAMES = re.compile(
    r"valid|ready|state|busy|full|empty|stall|grant|req|ack|done|enable|count|wait|ptr|credit|hit|sel|"
    r"pick|free|alloc|err|flag|start|stop|last|first|head|tail|pending|hold|block|issue|replay|retry"
)
SKIP_LINE = re.compile(
    r"^\s*(//|/\*|\*|`|module\b|endmodule|import\b|input\b|output\b|inout\b|logic\b|wire\b|reg\b|"
    r"localparam\b|parameter\b|typedef\b|genvar\b|function\b|endfunction|task\b|initial\b|"
    r"always|assert|cover|assume|\$|\.|\)|begin\b|end\b(?!\s+else\s+if)|else\s*$|else\s+begin|case\b|unique\b|"
    r"priority\b|default\b|endcase|for\s*\(|generate|endgenerate|[a-z_0-9]+\s*#?\s*\(?\s*$)"
)


def relative(path):
    return str(Path(path).resolve().relative_to(ROOT))


def eligible_files():
    files = []
    for path in sorted((ROOT / "rtl").rglob("*.sv")):
        name = relative(path)
        if name.endswith("_pkg.sv") or name.startswith(("rtl/if/", "rtl/models/", "rtl/sva/")):
            continue
        files.append(name)
    return files


def strip_comment(text):
    return text.split("//", 1)[0].rstrip()


def assignment_split(code):
    """Split a statement into its target and its expression at the assignment operator."""
    match = re.match(r"^(\s*(?:assign\s+)?[\w\.\[\]:\s'+-]*?[\w\]\}])\s*(<=|=)(?!=)\s*(.*)$", code)
    if not match or match.group(1).strip().startswith(("if", "else")):
        return None
    return match.group(1), match.group(2), match.group(3)


def condition_span(code):
    """Start and end of the condition of an if on this line."""
    match = re.search(r"\bif\s*\(", code)
    if not match:
        return None
    depth = 0
    for index in range(match.end() - 1, len(code)):
        if code[index] == "(":
            depth += 1
        elif code[index] == ")":
            depth -= 1
            if depth == 0:
                return match.end(), index
    return None


def expression_spans(code):
    """Parts of the line that are expressions, never declarations or assignment targets."""
    spans = []
    condition = condition_span(code)
    if condition:
        spans.append(condition)
        tail = code[condition[1] + 1:]
        split = assignment_split(tail)
        if split:
            start = condition[1] + 1 + len(tail) - len(split[2])
            spans.append((start, len(code)))
        return spans
    split = assignment_split(code)
    if split:
        spans.append((len(code) - len(split[2]), len(code)))
    return spans


def outside_brackets(code, index):
    return code[:index].count("[") == code[:index].count("]")


def replace_in_spans(code, spans, pattern, make):
    for start, end in spans:
        for match in re.finditer(pattern, code[start:end]):
            position = start + match.start()
            if not outside_brackets(code, position):
                continue
            replacement = make(match)
            if replacement is None:
                continue
            return code[:position] + replacement + code[start + match.end():]
    return None


def op_invert_condition(code):
    span = condition_span(code)
    if not span:
        return None
    start, end = span
    return code[:start] + "!(" + code[start:end] + ")" + code[end:]


def op_swap_equality(code):
    swap = {"==": "!=", "!=": "=="}
    return replace_in_spans(code, expression_spans(code), r"(?<![<>=!])(==|!=)(?!=)", lambda m: swap[m.group(1)])


def op_swap_less(code):
    swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}
    return replace_in_spans(code, expression_spans(code), r"(?<![<>=!-])(<=|>=|<|>)(?![<>=])", lambda m: swap[m.group(1)])


def op_swap_and_or(code):
    swap = {"&&": "||", "||": "&&", "&": "|", "|": "&"}

    def make(match):
        return swap[match.group(1)]

    return replace_in_spans(code, expression_spans(code), r"(?<=[\w\)\]\s])(&&|\|\||&|\|)(?=\s*[\w\(!~])", make)


def op_swap_plus_minus(code):
    swap = {"+": "-", "-": "+"}
    return replace_in_spans(code, expression_spans(code), r"(?<=[\w\)\]]\s)([+-])(?=\s[\w\(])", lambda m: swap[m.group(1)])


def op_constant_off_by_one(code):
    def make(match):
        if match.group(4) is not None:
            return str(int(match.group(4)) + 1)
        size, base, digits = match.group(1), match.group(2).lower(), match.group(3).replace("_", "")
        radix = {"d": 10, "h": 16, "b": 2}[base]
        value = int(digits, radix) + 1
        if size and value >= 1 << int(size):
            value -= 2
        text = {"d": str(value), "h": format(value, "x"), "b": format(value, "b")}[base]
        return f"{size or ''}'{match.group(2)}{text}"

    pattern = r"(\d+)?'([dDhHbB])([0-9a-fA-F_]+)|(?<![\w'])(\d+)(?![\w'])"
    return replace_in_spans(code, expression_spans(code), pattern, make)


def op_flip_reset_value(code):
    split = assignment_split(code)
    if not split or split[1] != "<=":
        return None
    flips = {"'0": "'1", "'1": "'0", "1'b0": "1'b1", "1'b1": "1'b0", "0": "1", "1": "0"}
    value = split[2].rstrip(";").strip()
    if value not in flips:
        return None
    return f"{split[0]} {split[1]} {flips[value]};"


def stuck(value):
    def operator(code):
        split = assignment_split(code)
        if not split or not split[2].endswith(";"):
            return None
        if split[2].rstrip(";").strip() in ("'0", "'1", "1'b0", "1'b1", "0", "1"):
            return None
        return f"{split[0]} {split[1]} {value};"

    return operator


OPERATORS = {
    "invert-condition": op_invert_condition,
    "swap-equality": op_swap_equality,
    "swap-less": op_swap_less,
    "swap-and-or": op_swap_and_or,
    "swap-plus-minus": op_swap_plus_minus,
    "constant-off-by-one": op_constant_off_by_one,
    "flip-reset-value": op_flip_reset_value,
    "stuck-at-0": stuck("'0"),
    "stuck-at-1": stuck("'1"),
}


def mutations(text):
    """Every operator that applies to a line, with the mutated line."""
    code = strip_comment(text)
    if not code.strip() or SKIP_LINE.match(code) or "'{" in code:
        return {}
    found = {}
    for name, operator in OPERATORS.items():
        new = operator(code)
        if new is not None and new != code:
            found[name] = new
    return found


def pick_operator(choices, picker):
    """Pick an operator; a stuck-at fault, which fits nearly every assignment, only one time in four."""
    others = sorted(name for name in choices if not name.startswith("stuck-at"))
    stuck_ones = sorted(name for name in choices if name.startswith("stuck-at"))
    if others and (not stuck_ones or picker.random() < 0.75):
        return picker.choice(others)
    return picker.choice(stuck_ones)


def is_control(text, operator):
    code = strip_comment(text)
    if operator in ("invert-condition", "swap-equality", "swap-less", "flip-reset-value"):
        return True
    split = assignment_split(code)
    target = split[0] if split else code
    return bool(CONTROL_NAMES.search(target)) or "?" in code


def seed_text():
    return SEED_FILE.read_text().strip()


def random_stream(path, size):
    """Expand the seed file into a fixed byte stream for shuf."""
    seed = seed_text().encode()
    with open(path, "wb") as stream:
        block = 0
        while stream.tell() < size:
            stream.write(hashlib.sha256(seed + block.to_bytes(8, "little")).digest())
            block += 1


def read_table():
    if not TABLE.exists():
        return []
    with open(TABLE, newline="") as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(lines))


def write_table(rows):
    with open(TABLE, "w", newline="") as handle:
        for line in NOTE:
            handle.write(line + "\n")
        writer = csv.DictWriter(handle, fieldnames=COLUMNS, lineterminator="\n")
        writer.writeheader()
        for row in rows:
            writer.writerow({key: row.get(key, "") for key in COLUMNS})


def draw(args):
    rows = read_table()
    used = {(row["file"], int(row["line"])) for row in rows}
    wanted = args.total - len(rows)
    if wanted <= 0:
        print(f"draw: the table already has {len(rows)} rows")
        return 0
    control_wanted = (args.total + 1) // 2 - sum(row["control"] == "yes" for row in rows)
    data_wanted = wanted - max(control_wanted, 0)

    # List every line that some operator can change
    candidates = []
    pattern = re.compile(args.files) if args.files else None
    for name in eligible_files():
        if pattern and not pattern.search(name):
            continue
        for number, text in enumerate((ROOT / name).read_text().splitlines(), start=1):
            if (name, number) not in used and mutations(text):
                candidates.append(f"{name}:{number}")
    print(f"draw: {len(candidates)} candidate lines in {len(eligible_files())} files")

    # Shuffle them once with the fixed seed
    with tempfile.TemporaryDirectory() as scratch:
        listing = Path(scratch) / "lines"
        source = Path(scratch) / "random"
        listing.write_text("\n".join(candidates) + "\n")
        random_stream(source, 64 * len(candidates) + 4096)
        order = subprocess.run(
            ["shuf", f"--random-source={source}", str(listing)], check=True, capture_output=True, text=True
        ).stdout.split()

    per_file = {}
    for row in rows:
        per_file[row["file"]] = per_file.get(row["file"], 0) + 1
    next_id = max([int(row["id"]) for row in rows] + [0]) + 1
    added = 0
    for entry in order:
        if added == wanted:
            break
        name, number = entry.rsplit(":", 1)
        number = int(number)
        if per_file.get(name, 0) >= PER_FILE_CAP:
            continue
        text = (ROOT / name).read_text().splitlines()[number - 1]
        choices = mutations(text)
        operator = pick_operator(choices, random.Random(f"{seed_text()}:{name}:{number}"))
        control = is_control(text, operator)
        if control and control_wanted <= 0 or not control and data_wanted <= 0:
            continue
        indent = text[: len(text) - len(text.lstrip())]
        rows.append(
            {
                "id": next_id,
                "file": name,
                "line": number,
                "operator": operator,
                "control": "yes" if control else "no",
                "test": UNIT_OF_FILE.get(name, "top"),
                "old": text.strip(),
                "new": (indent + choices[operator].strip()).strip(),
                "waiver": "",
            }
        )
        print(f"draw: {next_id} {name}:{number} {operator}")
        per_file[name] = per_file.get(name, 0) + 1
        next_id += 1
        added += 1
        if control:
            control_wanted -= 1
        else:
            data_wanted -= 1
    write_table(rows)
    print(f"draw: added {added} rows, the table has {len(rows)}")
    return 0 if added == wanted else 1


def copy_tree(target):
    if target.exists():
        shutil.rmtree(target)
    shutil.copytree(ROOT, target, ignore=shutil.ignore_patterns(".git", "build", "__pycache__", ".pytest_cache"))


def apply(row, tree):
    """Apply one row to a copy; return None or the reason it cannot be applied."""
    path = tree / row["file"]
    if not path.exists():
        return "line gone"
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        matches = [i + 1 for i, line in enumerate(lines) if line.strip() == row["old"]]
        if len(matches) != 1:
            return "line gone"
        number = matches[0]
    line = lines[number - 1]
    indent = line[: len(line) - len(line.lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return None


def results_state(path):
    """Read a cocotb results file: 'failed', 'passed' or None when there is none."""
    if not path.exists():
        return None
    text = path.read_text()
    return "failed" if "<failure" in text or "<error" in text else "passed"


def run_one(row, timeout):
    tree = WORK / f"m{int(row['id']):03d}"
    start = time.time()
    copy_tree(tree)
    reason = apply(row, tree)
    if reason:
        return row["id"], reason, 0.0
    build = tree / "build" / "test"
    command = TESTS[row["test"]].format(build="build/test")
    with open(tree / "mutant.log", "w") as log:
        process = subprocess.Popen(
            command, shell=True, cwd=tree, stdout=log, stderr=subprocess.STDOUT, start_new_session=True
        )
        try:
            returncode = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            # End the whole test, the simulator included
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return row["id"], "timeout", time.time() - start
    results = [results_state(path) for path in build.rglob("results.xml")]
    if returncode == 0:
        status = "survived"
    elif "failed" in results:
        status = "killed"
    elif not results:
        status = "build error"
    else:
        status = "killed"
    return row["id"], status, time.time() - start


def read_results():
    path = WORK / "results.csv"
    if not path.exists():
        return {}
    with open(path, newline="") as handle:
        return {row["id"]: row["status"] for row in csv.DictReader(handle)}


def selected_rows(args):
    rows = read_table()
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids.split(",")]
    if args.test:
        rows = [row for row in rows if row["test"] in args.test.split(",")]
    return rows


def run(args):
    rows = selected_rows(args)
    WORK.mkdir(parents=True, exist_ok=True)
    print(f"run: {len(rows)} mutants, {args.jobs} at a time")
    outcome = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, row, args.timeout) for row in rows]
        for future in concurrent.futures.as_completed(futures):
            mutant, status, seconds = future.result()
            outcome[mutant] = status
            print(f"run: mutant {mutant}: {status} ({seconds:.0f} s)", flush=True)

    # Merge into the results of earlier runs
    results = read_results()
    results.update(outcome)
    with open(WORK / "results.csv", "w", newline="") as handle:
        writer = csv.writer(handle, lineterminator="\n")
        writer.writerow(["id", "status"])
        for mutant in sorted(results, key=int):
            writer.writerow([mutant, results[mutant]])
    counts = {}
    for status in outcome.values():
        counts[status] = counts.get(status, 0) + 1
    print("run: " + ", ".join(f"{count} {status}" for status, count in sorted(counts.items())))
    return 0


def check(args):
    if not args.no_run:
        run(args)
    rows = selected_rows(args)
    outcome = read_results()

    failures = 0
    # A row proved equivalent names its proof and does not count as a waiver
    waivers = [row for row in rows if row["waiver"].strip() and not row["waiver"].startswith(PROVED)]
    if len(waivers) > MAX_WAIVERS:
        print(f"check: {len(waivers)} waivers, at most {MAX_WAIVERS} allowed")
        failures += 1
    for row in rows:
        status = outcome.get(row["id"], "not run")
        place = f"{row['file']}:{row['line']} {row['operator']}"
        if status == "killed":
            continue
        if status == "survived" and row["waiver"].strip():
            print(f"check: mutant {row['id']} survives, accepted: {row['waiver'].strip()}")
            continue
        print(f"check: mutant {row['id']} {status}: {place}, test {row['test']}")
        failures += 1
    killed = sum(outcome.get(row["id"]) == "killed" for row in rows)
    print(f"{killed} passed, {failures} failed")
    return 1 if failures else 0


def show(args):
    """Print the file of one row with its fault applied, for an equivalence proof."""
    rows = {row["id"]: row for row in read_table()}
    row = rows[str(args.id)]
    with tempfile.TemporaryDirectory() as folder:
        tree = Path(folder)
        target = tree / row["file"]
        target.parent.mkdir(parents=True)
        shutil.copy(ROOT / row["file"], target)
        reason = apply(row, tree)
        if reason:
            print(f"show: mutant {row['id']}: {reason}", file=sys.stderr)
            return 1
        sys.stdout.write(target.read_text())
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw", help="draw new rows until the table has TOTAL")
    draw_parser.add_argument("--total", type=int, default=30)
    draw_parser.add_argument("--files", help="draw only from files whose path matches this regular expression")
    for name in ("run", "check"):
        sub = commands.add_parser(name, help=f"{name} the mutants")
        sub.add_argument("--jobs", type=int, default=2)
        sub.add_argument("--timeout", type=int, default=TIMEOUT_S, help="wall-clock limit per mutant in seconds")
        sub.add_argument("--ids", help="comma-separated ids to run")
        sub.add_argument("--test", help="comma-separated tests whose rows are run")
    commands.choices["check"].add_argument("--no-run", action="store_true", help="use the last results")
    show_parser = commands.add_parser("show", help="print a file with one row applied")
    show_parser.add_argument("id", type=int)
    args = parser.parse_args()
    return {"draw": draw, "run": run, "check": check, "show": show}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
