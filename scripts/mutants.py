#!/usr/bin/env python3
"""Draw, run and check the RTL mutant table."""

import argparse
import ast
import concurrent.futures
import csv
import hashlib
import json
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
from xml.etree import ElementTree

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants.csv"
SEED_FILE = ROOT / "dv" / "mutants.seed"
WORK = Path(os.environ.get("MUTANT_WORK", ROOT / "build" / "mutants")).resolve()
COLUMNS = ["id", "file", "line", "occurrence", "operator", "control", "test", "cases", "old", "new", "waiver"]
NOTE = [
    "# Deliberate test bugs. Each row is a one-line fault that scripts/mutants.py applies to a copy",
    "# of the RTL under build/mutants/ to show that the named test cases catch it. The RTL never holds them.",
    "# The test column names the unit whose share the row is. The cases column names, as module.case,",
    "# the test cases that must catch the fault. It is empty only for a unit with a testbench of its own,",
    "# whose whole testbench then runs. A row is removed only when it does not build or its line is gone.",
    "# A row finds its line by the old text, and by the occurrence column, counted from the top of the file,",
    "# when the text is on more than one line. The line column is where the text was when last written.",
    "# A survivor needs a new test or a proof of equivalence, and at most two rows may carry a waiver.",
]
MAX_WAIVERS = 2
PROVED = "proved equivalent"
PER_FILE_CAP = 3
TIMEOUT_S = 900
POLL_S = 0.5
KNOWN_FAILURES = ROOT / "dv" / "known_failures.txt"
UNIT_DIR = ROOT / "dv" / "unit"
TOP_DIR = ROOT / "dv" / "tests"
FAILED_CASE = re.compile(r"cocotb\.regression\s+(\S+) failed")
ASSERTION = re.compile(r"^(?:ERROR|FATAL): .*$", re.M)
ANSI = re.compile(r"\x1b\[[0-9;]*m")
RAN_CASE = re.compile(r"cocotb\.regression\s+running (\S+)")


class TableError(Exception):
    pass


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


def eligible_files():
    files = []
    for path in sorted((ROOT / "rtl").rglob("*.sv")):
        name = str(path.relative_to(ROOT))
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


def replace_in_spans(code, spans, pattern, make):
    for start, end in spans:
        for match in re.finditer(pattern, code[start:end]):
            position = start + match.start()
            if code[:position].count("[") != code[:position].count("]"):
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

    # Skip the lines that rows already hold, found by their text since lines move
    # A row whose text repeats without an occurrence holds no single line, so every copy is skipped.
    used = set()
    for row in rows:
        path = ROOT / row["file"]
        lines = path.read_text().splitlines() if path.exists() else []
        index = locate(row, lines)
        if index is not None:
            used.add((row["file"], index + 1))
        elif not row.get("occurrence"):
            used.update((row["file"], number) for number, line in enumerate(lines, start=1)
                        if line.strip() == row["old"])
    held = {(row["file"], row["old"], str(row.get("occurrence") or "")) for row in rows}
    wanted = args.total - len(rows)
    if wanted <= 0:
        print(f"draw: the table already has {len(rows)} rows")
        return 0
    control_wanted = (args.total + 1) // 2 - sum(row["control"] == "yes" for row in rows)
    data_wanted = wanted - max(control_wanted, 0)

    # List every line that some operator can change
    candidates = []
    pattern = re.compile(args.files) if args.files else None
    text_pattern = re.compile(args.match) if args.match else None
    for name in eligible_files():
        if pattern and not pattern.search(name):
            continue
        for number, text in enumerate((ROOT / name).read_text().splitlines(), start=1):
            if text_pattern and not text_pattern.search(text):
                continue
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
        if per_file.get(name, 0) >= args.per_file:
            continue
        lines = (ROOT / name).read_text().splitlines()
        text = lines[number - 1]
        repeats = [index + 1 for index, line in enumerate(lines) if line.strip() == text.strip()]
        choices = mutations(text)
        operator = pick_operator(choices, random.Random(f"{seed_text()}:{name}:{number}"))
        control = is_control(text, operator)
        if control and control_wanted <= 0 or not control and data_wanted <= 0:
            continue
        occurrence = repeats.index(number) + 1 if len(repeats) > 1 else ""
        if (name, text.strip(), str(occurrence)) in held:
            continue
        indent = text[: len(text) - len(text.lstrip())]
        rows.append(
            {
                "id": next_id,
                "file": name,
                "line": number,
                "occurrence": occurrence,
                "operator": operator,
                "control": "yes" if control else "no",
                "test": UNIT_OF_FILE.get(name, "top"),
                "cases": "",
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


def locate(row, lines):
    """Index of the row's line in lines, or None when it is gone."""
    matches = [index for index, line in enumerate(lines) if line.strip() == row["old"]]
    occurrence = int(row.get("occurrence") or 0)
    if occurrence:
        return matches[occurrence - 1] if occurrence <= len(matches) else None
    return matches[0] if len(matches) == 1 else None


def apply(row, tree):
    """Apply one row to a copy; return None or the reason it cannot be applied."""
    path = tree / row["file"]
    lines = path.read_text().splitlines(keepends=True) if path.exists() else []
    index = locate(row, lines)
    if index is None:
        return "line gone"
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return None


def units():
    return sorted(path.name for path in UNIT_DIR.iterdir() if (path / f"test_{path.name}.py").exists())


def case_names(module):
    """Names of the cocotb tests of one module, read from its source."""
    unit = module[len("test_"):]
    path = UNIT_DIR / unit / f"{module}.py" if unit in units() else TOP_DIR / f"{module}.py"
    if not path.exists():
        return None
    names = []
    for node in ast.parse(path.read_text()).body:
        if not isinstance(node, (ast.FunctionDef, ast.AsyncFunctionDef)):
            continue
        for decorator in node.decorator_list:
            target = decorator.func if isinstance(decorator, ast.Call) else decorator
            if isinstance(target, ast.Attribute) and target.attr == "test":
                names.append(node.name)
    return names


def known_failures():
    if not KNOWN_FAILURES.exists():
        return set()
    names = set()
    for line in KNOWN_FAILURES.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            names.add(line.split()[0])
    return names


def plan(row):
    """Testbench, modules and case filter of one row; raise TableError for a row that names none."""
    cases = row.get("cases", "").split()
    if not cases:
        if row["test"] not in units():
            raise TableError(f"row {row['id']} names no test case and {row['test']} has no testbench of its own")
        unit = row["test"]

        # Leave out the known failures, which would otherwise count as kills
        listed = sorted(case.partition(".")[2] for case in known_failures() if case.startswith(f"test_{unit}."))
        case_filter = f"^test_{unit}\\.(?!({'|'.join(map(re.escape, listed))})$)" if listed else None
        return {"top": f"tb_{unit}", "modules": [f"test_{unit}"], "filelist": f"dv/unit/{unit}/files.f",
                "path": f"dv/unit/{unit}", "cases": [], "filter": case_filter}

    modules = []
    known = known_failures()
    for case in cases:
        module, _, name = case.partition(".")
        names = case_names(module)
        if names is None:
            raise TableError(f"row {row['id']}: no test module {module}")
        if name not in names:
            raise TableError(f"row {row['id']}: {module} has no test case {name}")
        if case in known:
            raise TableError(f"row {row['id']}: {case} is a known failure and cannot catch a fault")
        if module not in modules:
            modules.append(module)
    unit_modules = [module for module in modules if module[len("test_"):] in units()]
    if unit_modules and len(modules) > 1:
        raise TableError(f"row {row['id']}: a unit testbench cannot share a run with other modules")
    case_filter = "^(" + "|".join(re.escape(case) for case in cases) + ")$"
    if unit_modules:
        unit = unit_modules[0][len("test_"):]
        return {"top": f"tb_{unit}", "modules": modules, "filelist": f"dv/unit/{unit}/files.f",
                "path": f"dv/unit/{unit}", "cases": cases, "filter": case_filter}
    return {"top": "mdc_top", "modules": modules, "filelist": "rtl/mdc_sim.f", "path": "",
            "cases": cases, "filter": case_filter}


def results_cases(path):
    """Each case of a cocotb results file with True when it passed."""
    if not path.exists():
        return None
    try:
        root = ElementTree.parse(path).getroot()
    except ElementTree.ParseError:
        return None
    outcome = {}
    for case in root.iter("testcase"):
        name = f"{case.get('classname')}.{case.get('name')}"
        outcome[name] = case.find("failure") is None and case.find("error") is None
    return outcome


def first_failure(text):
    """The first failed case or assertion in a simulation log, or None."""
    text = ANSI.sub("", text)
    found = []
    match = FAILED_CASE.search(text)
    if match:
        found.append((match.start(), f"failed {match.group(1)}"))
    # An error line before the first case is the simulator's, so only later ones are assertions
    first_case = RAN_CASE.search(text)
    match = ASSERTION.search(text, first_case.start()) if first_case else None
    if match:
        running = [case.group(1) for case in RAN_CASE.finditer(text, 0, match.start())]
        found.append((match.start(), f"assertion in {running[-1]}: {match.group(0)[:120]}"))
    return min(found)[1] if found else None


def stop(process):
    try:
        os.killpg(process.pid, signal.SIGTERM)
        process.wait(timeout=10)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.wait()
    except ProcessLookupError:
        process.wait()


def status_path(mutant):
    return WORK / "status" / f"m{int(mutant):03d}.json"


def run_one(row, timeout):
    """Run one row on its own copy; stop at the first failed case or assertion."""
    start = time.time()
    mutant = row["id"]
    result = {"id": mutant, "status": "", "detail": "", "seconds": 0.0}
    try:
        setup = plan(row)
    except TableError as err:
        result.update(status="table error", detail=str(err))
        return result
    tree = WORK / f"m{int(mutant):03d}"
    copy_tree(tree)
    reason = apply(row, tree)
    if reason:
        result.update(status=reason)
        return result

    # Start the testbench on the copy
    build = tree / "build" / "test"
    build.mkdir(parents=True, exist_ok=True)
    log_path = build / "sim.log"
    environment = dict(os.environ)
    environment.pop("COCOTB_TESTCASE", None)
    environment.pop("COCOTB_TEST_FILTER", None)
    if setup["filter"]:
        environment["COCOTB_TEST_FILTER"] = setup["filter"]
    if setup["path"]:
        environment["PYTHONPATH"] = str(tree / setup["path"]) + os.pathsep + environment.get("PYTHONPATH", "")
    command = ["tools/run_cocotb.sh", setup["top"], ",".join(setup["modules"]), "build/test", setup["filelist"]]
    with open(tree / "mutant.log", "w") as log:
        process = subprocess.Popen(command, cwd=tree, env=environment, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True)

        # Watch the log and stop at the first failure
        failure = None
        reader = None
        seen = ""
        while process.poll() is None:
            time.sleep(POLL_S)
            if reader is None and log_path.exists():
                reader = open(log_path, errors="replace")
            chunk = reader.read() if reader else ""
            seen += chunk
            recent = seen[-len(chunk) - 16:] if chunk else ""
            if "failed" in recent or "ERROR" in recent or "FATAL" in recent:
                failure = first_failure(seen)
            if failure:
                stop(process)
                break
            if time.time() - start > timeout:
                stop(process)
                result.update(status="timeout", detail=f"no failure within {timeout} s",
                              seconds=time.time() - start)
                return result

    if reader:
        reader.close()

    # Judge the finished run
    text = log_path.read_text(errors="replace") if log_path.exists() else ""
    failure = failure or first_failure(text)
    outcome = results_cases(build / "results.xml")
    if failure:
        result.update(status="killed", detail=failure)
    elif outcome and not all(outcome.values()):
        failed = sorted(name for name, passed in outcome.items() if not passed)
        result.update(status="killed", detail=f"failed {failed[0]}")
    elif not RAN_CASE.search(ANSI.sub("", text)):
        result.update(status="build error", detail="no test case started, see mutant.log")
    elif outcome is None:
        result.update(status="error", detail="the run ended without a results file, see mutant.log")
    else:
        missing = [case for case in setup["cases"] if case not in outcome]
        if missing:
            result.update(status="error", detail=f"case did not run: {missing[0]}")
        elif process.returncode != 0:
            result.update(status="error", detail=f"the run ended with code {process.returncode}, see mutant.log")
        else:
            result.update(status="survived", detail=f"{len(outcome)} cases passed")
    result["seconds"] = time.time() - start
    return result


def read_status(mutant):
    path = status_path(mutant)
    if not path.exists():
        return None
    return json.loads(path.read_text())


def selected_rows(args):
    rows = read_table()
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids.split(",")]
    if args.test:
        rows = [row for row in rows if row["test"] in args.test.split(",")]
    return rows


def run(args):
    rows = selected_rows(args)
    (WORK / "status").mkdir(parents=True, exist_ok=True)
    print(f"run: {len(rows)} mutants, {args.jobs} at a time", flush=True)
    for row in rows:
        status_path(row["id"]).unlink(missing_ok=True)
    counts = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, row, args.timeout) for row in rows]
        for future in concurrent.futures.as_completed(futures):
            result = future.result()
            status_path(result["id"]).write_text(json.dumps(result) + "\n")
            counts[result["status"]] = counts.get(result["status"], 0) + 1
            print(f"run: mutant {result['id']}: {result['status']} ({result['seconds']:.0f} s) {result['detail']}",
                  flush=True)
    print("run: " + ", ".join(f"{count} {status}" for status, count in sorted(counts.items())))
    return 0


def ids(args):
    print(" ".join(row["id"] for row in selected_rows(args)))
    return 0


def check(args):
    if not args.no_run and not args.lines:
        run(args)
    rows = selected_rows(args)

    # Check the table itself
    failures = 0
    for row in rows:
        try:
            plan(row)
        except TableError as err:
            print(f"check: {err}")
            failures += 1
    waivers = [row for row in read_table() if row["waiver"].strip() and not row["waiver"].startswith(PROVED)]
    if len(waivers) > MAX_WAIVERS:
        print(f"check: {len(waivers)} waivers, at most {MAX_WAIVERS} allowed")
        failures += 1

    # Find each row's line in the RTL, without running anything
    if args.lines:
        for row in rows:
            path = ROOT / row["file"]
            index = locate(row, path.read_text().splitlines()) if path.exists() else None
            if index is None:
                print(f"check: mutant {row['id']} line gone: {row['file']}: {row['old']}")
                failures += 1
            elif index + 1 != int(row["line"]):
                print(f"check: mutant {row['id']} found at {row['file']}:{index + 1}, written as line {row['line']}")
        print(f"check: {len(rows)} rows, {len(rows) - failures} found")
        return 1 if failures else 0

    # Check each row's last run
    killed = 0
    seconds = 0.0
    for row in rows:
        result = read_status(row["id"]) or {"status": "not run", "detail": "", "seconds": 0.0}
        seconds += result["seconds"]
        place = f"{row['file']}:{row['line']} {row['operator']}"
        if result["status"] == "killed":
            killed += 1
            print(f"check: mutant {row['id']} killed in {result['seconds']:.0f} s: {result['detail']}")
            continue
        if result["status"] == "survived" and row["waiver"].strip():
            print(f"check: mutant {row['id']} survives, accepted: {row['waiver'].strip()}")
            continue
        print(f"check: mutant {row['id']} {result['status']}: {place}, test {row['test']} {result['detail']}")
        failures += 1
    print(f"check: {len(rows)} rows, {seconds:.0f} s of simulation in all")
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
    draw_parser.add_argument("--match", help="draw only lines whose text matches this regular expression")
    draw_parser.add_argument("--per-file", type=int, default=PER_FILE_CAP,
                             help=f"most rows one file may hold (default {PER_FILE_CAP})")
    for name in ("run", "check"):
        sub = commands.add_parser(name, help=f"{name} the mutants")
        sub.add_argument("--jobs", type=int, default=2)
        sub.add_argument("--timeout", type=int, default=TIMEOUT_S, help="wall-clock limit per mutant in seconds")
        sub.add_argument("--ids", help="comma-separated ids to run")
        sub.add_argument("--test", help="comma-separated tests whose rows are run")
    commands.choices["check"].add_argument("--no-run", action="store_true", help="use the last results")
    commands.choices["check"].add_argument("--lines", action="store_true",
                                           help="only check the table and find each row's line, running nothing")
    ids_parser = commands.add_parser("ids", help="print the ids of the selected rows")
    ids_parser.add_argument("--ids", help="comma-separated ids")
    ids_parser.add_argument("--test", help="comma-separated tests whose rows are printed")
    show_parser = commands.add_parser("show", help="print a file with one row applied")
    show_parser.add_argument("id", type=int)
    args = parser.parse_args()
    return {"draw": draw, "run": run, "check": check, "ids": ids, "show": show}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
