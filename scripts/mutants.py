#!/usr/bin/env python3
# ============================================================================
# mutants.py : draw and run one-line RTL mutants
# ============================================================================

import argparse
import hashlib
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "table.tsv"
COLUMNS = ["id", "file", "line", "unit", "class", "old", "new", "test", "status"]
RESULT_COLUMNS = ["id", "unit", "class", "test", "result", "seconds", "build_cpu", "test_cpu",
                  "status"]

# ----------------------------------------------------------------------------
# Line scanner
# ----------------------------------------------------------------------------
DECLARATION = re.compile(
    r"^(input|output|inout|wire|reg|integer|genvar|localparam|parameter|"
    r"real|time|event|signed|supply0|supply1|tri)\b")
STRUCTURE = re.compile(
    r"^(always|initial|begin|end|endcase|endfunction|endtask|endgenerate|"
    r"generate|function|task|for|while|repeat|forever|else)\b")
IF_HEADER = re.compile(r"^(end\s+)?(else\s+)?if\s*\(")
CASE_HEADER = re.compile(r"^(unique\s+|priority\s+)?case[zx]?\s*\(")
CASE_LABEL = re.compile(r"^(default|[\w`']+(\s*,\s*[\w`']+)*)\s*:(?!:)\s*")
ASSIGNMENT = re.compile(
    r"^(assign\s+)?(?P<lhs>\{[^}]*\}|[A-Za-z_][\w.]*(\s*\[[^\]]*\])*)\s*"
    r"(<=|=)(?!=)\s*")
NET_ASSIGNMENT = re.compile(
    r"^wire\s+(signed\s+)?(\[[^\]]*\]\s*)?(?P<lhs>[A-Za-z_]\w*)\s*=(?!=)\s*")
INSTANCE = re.compile(r"^[A-Za-z_]\w*\s*(#\s*\(|[A-Za-z_]\w*\s*\()")

CONTROL_NAME = re.compile(
    r"state|fsm|_st\b|_en\b|_en_|enable|valid|ready|busy|done|start|stop|"
    r"count|cnt|ptr|idx|index|_we\b|_ce\b|_re\b|req|ack|grant|hold|abort|"
    r"lock|pend|freeze|frozen|pause|sel|last|first|wait|run|active|release|"
    r"invoke|clear|load|step|pass|phase|mode|finish|_end\b|loop|taken|emit|"
    r"init|pop|push|full|empty|wrap|_inc\b|\bgo\b|_go\b|_pc\b|_pc_", re.IGNORECASE)


def split_comment(line):
    position = line.find("//")
    if position < 0:
        return line, ""
    return line[:position], line[position:]


class Statement:
    def __init__(self, cls, depth, terminator):
        self.cls = cls
        self.depth = depth
        self.terminator = terminator


def scan(path):
    """Yield (line number, class, kind, code, region start) for mutable lines."""
    pending = None
    skipping = None
    in_block = False
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        line = raw
        if in_block:
            end = line.find("*/")
            if end < 0:
                continue
            line = " " * (end + 2) + line[end + 2:]
            in_block = False
        if "/*" in line:
            start = line.find("/*")
            end = line.find("*/", start + 2)
            if end < 0:
                in_block = True
                line = line[:start]
            else:
                line = line[:start] + " " * (end + 2 - start) + line[end + 2:]
        code, _ = split_comment(line)
        text = code.strip()
        if not text or "\t" in raw:
            continue
        depth_change = text.count("(") - text.count(")")

        # Declarations, headers and instances run until their semicolon
        if skipping is not None:
            skipping += depth_change
            if ";" in text and skipping <= 0:
                skipping = None
            continue

        # Continuation of a multi-line statement
        if pending is not None:
            yield number, pending.cls, "continuation", code, len(code) - len(code.lstrip())
            pending.depth += depth_change
            if pending.terminator == ";" and text.endswith(";"):
                pending = None
            elif pending.terminator == ")" and pending.depth <= 0:
                pending = None
            continue

        if text.startswith("`"):
            continue
        net = NET_ASSIGNMENT.match(text)
        if net:
            cls = "control" if CONTROL_NAME.search(net.group("lhs")) else "data"
            yield number, cls, "assignment", code, len(code) - len(code.lstrip()) + net.end()
            if not text.endswith(";"):
                pending = Statement(cls, depth_change, ";")
            continue
        if DECLARATION.match(text) or re.match(r"module\b", text):
            if not text.endswith(";") or depth_change > 0:
                skipping = depth_change
            continue

        header = IF_HEADER.match(text) or CASE_HEADER.match(text)
        if header:
            kind = "if" if IF_HEADER.match(text) else "case"
            yield number, "control", kind, code, code.index("(")
            if depth_change > 0:
                pending = Statement("control", depth_change, ")")
            continue
        if STRUCTURE.match(text):
            continue

        label = CASE_LABEL.match(text)
        body = text[label.end():] if label else text
        offset = len(code) - len(code.lstrip()) + (label.end() if label else 0)
        if label and (not body or body.startswith("begin")):
            continue

        assignment = ASSIGNMENT.match(body)
        if assignment:
            names = re.sub(r"\[[^\]]*\]", "", assignment.group("lhs"))
            cls = "control" if CONTROL_NAME.search(names) else "data"
            yield number, cls, "assignment", code, offset + assignment.end()
            if not body.endswith(";"):
                pending = Statement(cls, depth_change, ";")
            continue

        if INSTANCE.match(text) and not text.endswith(";"):
            skipping = depth_change
            continue


# ----------------------------------------------------------------------------
# Operators, tried in this order
# ----------------------------------------------------------------------------
INDEX = r"\[(?:[^\[\]]|\[[^\[\]]*\])+\]"
TERM = r"~?(?:\d+'[sS]?[bBdDhHoO][0-9a-fA-FxXzZ_]+|`?[A-Za-z_][\w$]*(?:" + INDEX + r")*)"


def op_equality(region, kind):
    match = re.search(r"(?<![=!<>])(==|!=)(?!=)", region)
    if not match:
        return None
    swapped = "!=" if match.group(1) == "==" else "=="
    return region[:match.start()] + swapped + region[match.end():]


def op_logical(region, kind):
    match = re.search(r"&&|\|\|", region)
    if not match:
        return None
    swapped = "||" if match.group(0) == "&&" else "&&"
    return region[:match.start()] + swapped + region[match.end():]


def op_invert_condition(region, kind):
    if kind != "if" or not region.endswith(")"):
        return None
    return "(!" + region + ")"


def op_increment(region, kind):
    # Widths such as [W-1:0] or {(W - 1) {1'b0}} are left alone
    for match in re.finditer(r"([+-])\s*(1|\d+'[dDbBhH]0*1)\b", region):
        before = region[:match.start()]
        operand = re.search(r"(\w+)\s*$", before)
        if before.count("[") > before.count("]"):
            continue
        if operand and re.fullmatch(r"[A-Z][A-Z0-9_]*", operand.group(1)):
            continue
        swapped = "-" if match.group(1) == "+" else "+"
        return before + swapped + region[match.start() + 1:]
    return None


def op_relational(region, kind):
    match = re.search(r"(?<![<>=!])(<=|>=|<|>)(?![<>=])", region)
    if not match:
        return None
    swapped = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[match.group(1)]
    return region[:match.start()] + swapped + region[match.end():]


def op_constant(region, kind):
    match = re.search(r"1'b[01]\b", region)
    if not match:
        return None
    swapped = "1'b1" if match.group(0) == "1'b0" else "1'b0"
    return region[:match.start()] + swapped + region[match.end():]


def op_drop_operand(region, kind):
    pattern = r"(?<![\w'$`\]])(" + TERM + r")\s*(?<![&|])([&|])(?![&|])\s*(" + TERM + r")(?![\w$'\[])"
    match = re.search(pattern, region)
    if not match:
        return None
    return region[:match.start()] + match.group(1) + region[match.end():]


def op_bit_index(region, kind):
    match = re.search(r"([A-Za-z_]\w*)\[(\d+)\]", region)
    if not match:
        return None
    index = int(match.group(2))
    replaced = index - 1 if index > 0 else 1
    return region[:match.start(2)] + str(replaced) + region[match.end(2):]


def op_invert(region, kind):
    match = re.search(r"~(?![&|^])|!(?!=)", region)
    if match:
        return region[:match.start()] + region[match.end():]
    if kind in ("assignment", "case"):
        body = region.rstrip()
        if kind == "assignment" and body.endswith(";"):
            return "~(" + body[:-1].rstrip() + ");" + region[len(body):]
        if kind == "case" and body.endswith(")"):
            return "(~" + body + ")"
    return None


OPERATORS = [op_equality, op_logical, op_invert_condition, op_increment,
             op_relational, op_constant, op_drop_operand, op_bit_index,
             op_invert]


def mutate(code, kind, start):
    region = code[start:]
    tail = ""

    # A statement after the condition on the same line is not mutated
    if kind in ("if", "case"):
        depth = 0
        for index, char in enumerate(region):
            depth += {"(": 1, ")": -1}.get(char, 0)
            if depth == 0:
                region, tail = region[:index + 1], region[index + 1:]
                break

    for operator in OPERATORS:
        changed = operator(region, kind)
        if changed is not None and changed != region:
            return code[:start] + changed + tail
    return None


# ----------------------------------------------------------------------------
# Table
# ----------------------------------------------------------------------------
# Lines starting with # are notes kept above the header.
def read_tsv(path, columns):
    if not path.exists():
        return []
    rows = []
    body = [text for text in path.read_text().splitlines() if not text.startswith("#")]
    for text in body[1:]:
        if text.strip():
            rows.append(dict(zip(columns, text.split("\t"))))
    return rows


def write_tsv(path, columns, rows):
    path.parent.mkdir(parents=True, exist_ok=True)
    notes = []
    if path.exists():
        notes = [text for text in path.read_text().splitlines() if text.startswith("#")]
    lines = notes + ["\t".join(columns)] + ["\t".join(str(row[c]) for c in columns) for row in rows]
    path.write_text("\n".join(lines) + "\n")


def unit_of(path):
    return path.stem[len("smb_"):] if path.stem.startswith("smb_") else path.stem


def candidates(units=None):
    found = []
    for path in sorted((ROOT / "rtl").glob("smb_*.v")):
        if units and unit_of(path) not in units:
            continue
        lines = path.read_text().splitlines()
        for number, cls, kind, code, start in scan(path):
            changed = mutate(code, kind, start)
            if changed is None:
                continue
            comment = split_comment(lines[number - 1])[1]
            found.append({
                "file": path.relative_to(ROOT).as_posix(),
                "line": number,
                "unit": unit_of(path),
                "class": cls,
                "old": lines[number - 1].strip(),
                "new": (changed + comment).strip(),
            })
    return found


def changed_lines(revision):
    """Return the (file, line) pairs of rtl/ added or changed since revision."""
    diff = subprocess.run(
        ["git", "diff", "-U0", "--no-color", "--no-ext-diff", "--no-prefix", revision,
         "--", "rtl/"],
        cwd=ROOT, capture_output=True, text=True, check=True).stdout
    found = set()
    path = None
    for text in diff.splitlines():
        if text.startswith("+++ "):
            path = text[4:]
            continue
        hunk = re.match(r"@@ -\S+ \+(\d+)(?:,(\d+))? @@", text)
        if hunk:
            start, count = int(hunk.group(1)), int(hunk.group(2) or 1)
            found.update((path, number) for number in range(start, start + count))
    return found


def random_source(seed, size=1 << 22):
    path = ROOT / "build" / "mutants" / f"seed-{seed}.bin"
    path.parent.mkdir(parents=True, exist_ok=True)
    blocks = []
    for counter in range(size // 32):
        blocks.append(hashlib.sha256(f"{seed}:{counter}".encode()).digest())
    path.write_bytes(b"".join(blocks))
    return path


def shuffle_pick(items, count, source):
    if count <= 0 or not items:
        return []
    keys = "\n".join(str(index) for index in range(len(items))) + "\n"
    picked = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input=keys, capture_output=True, text=True, check=True).stdout.split()
    return [items[int(index)] for index in picked]


def command_draw(args):
    rows = read_tsv(TABLE, COLUMNS)
    taken = {(row["file"], row["old"]) for row in rows}
    pool = [c for c in candidates(args.units) if (c["file"], c["old"]) not in taken]
    if args.since:
        changed = changed_lines(args.since)
        pool = [c for c in pool if (c["file"], c["line"]) in changed]
    source = random_source(args.seed)

    control = [c for c in pool if c["class"] == "control"]
    data = [c for c in pool if c["class"] == "data"]
    control_count = (args.count + 1) // 2
    drawn = shuffle_pick(control, control_count, source)
    drawn += shuffle_pick(data, args.count - len(drawn), source)

    next_id = 1 + max((int(row["id"][1:]) for row in rows), default=0)
    for offset, pick in enumerate(drawn):
        pick.update(id=f"M{next_id + offset:03d}", test="-", status="active")
        rows.append(pick)
    write_tsv(TABLE, COLUMNS, rows)
    print(f"drew {len(drawn)} mutants from {len(control)} control and "
          f"{len(data)} data lines into {TABLE.relative_to(ROOT)}")
    for pick in drawn:
        print(f"{pick['id']}  {pick['file']}:{pick['line']}  {pick['class']}")
        print(f"    - {pick['old']}")
        print(f"    + {pick['new']}")
    return 0


# ----------------------------------------------------------------------------
# Run
# ----------------------------------------------------------------------------
def binary_path(binary):
    if binary == "tb_reduced":
        return "build/reduced/tb_reduced"
    if binary == "tb_full":
        return "build/full/tb_full"
    return f"build/unit/{binary[len('tb_'):]}/{binary}"


def run_logged(command, cwd, timeout, log, env=None):
    """Return the exit code, or None after a time-out, and the CPU seconds used."""
    with open(log, "w") as handle:
        process = subprocess.Popen(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, env=env, start_new_session=True)
    expired = threading.Event()

    # The command runs in its own process group, so a time-out also stops
    # make's children
    def stop():
        expired.set()
        try:
            os.killpg(process.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass

    timer = threading.Timer(timeout, stop)
    timer.start()
    _, status, usage = os.wait4(process.pid, 0)
    timer.cancel()
    process.returncode = os.waitstatus_to_exitcode(status)
    seconds = usage.ru_utime + usage.ru_stime
    return (None if expired.is_set() else process.returncode), seconds


def locate(lines, number, old):
    if 0 < number <= len(lines) and lines[number - 1].strip() == old:
        return number
    matches = [index + 1 for index, text in enumerate(lines) if text.strip() == old]
    if not matches:
        return None
    return min(matches, key=lambda found: abs(found - number))


def copy_tree(destination):
    if destination.exists():
        shutil.rmtree(destination)

    # Every build folder at the top is left out, as in .gitignore
    def ignore(folder, names):
        if Path(folder) == ROOT:
            return [name for name in names
                    if name in ("build", ".git") or name.startswith("build_")]
        return [name for name in names if name.endswith((".fst", ".vcd"))]

    shutil.copytree(ROOT, destination, ignore=ignore, symlinks=True)


def test_verdict(code, output, name):
    if code is None:
        return "timeout"
    if re.search(rf"^X?FAIL {re.escape(name)}\b", output, re.MULTILINE):
        return "killed"
    if re.search(rf"^PASS {re.escape(name)}$", output, re.MULTILINE):
        return "survived"
    return "error"


def build(tree, binary, env, args, log):
    """Return None or the verdict of a failed build, and the CPU seconds."""
    code, seconds = run_logged(["make", f"NPROC={args.build_jobs}", binary_path(binary)], tree,
                               args.build_timeout, log, env)
    if code is None:
        return "build-timeout", seconds
    return ("no-build" if code != 0 else None), seconds


def run_test(tree, binary, name, env, args, log):
    code, seconds = run_logged([str(tree / binary_path(binary)), "--test", name], tree,
                               args.timeout, log, env)
    return test_verdict(code, Path(log).read_text(errors="replace"), name), seconds


def run_mutant(row, env, args, baseline, work):
    started = time.time()
    outcome = {"result": None, "build_cpu": 0.0, "test_cpu": 0.0}
    if row["test"] in ("", "-") or ":" not in row["test"]:
        outcome["result"] = "no-test"
    elif baseline.get(row["test"]) != "survived":
        outcome["result"] = "bad-baseline"
    else:
        binary, name = row["test"].split(":", 1)
        tree = work / row["id"]
        copy_tree(tree)
        source = tree / row["file"]
        lines = source.read_text().splitlines(keepends=True) if source.exists() else []
        found = locate([text.rstrip("\n") for text in lines], int(row["line"]), row["old"])
        if found is None:
            outcome["result"] = "line-gone"
        else:
            indent = lines[found - 1][:len(lines[found - 1]) - len(lines[found - 1].lstrip())]
            lines[found - 1] = indent + row["new"] + "\n"
            source.write_text("".join(lines))
            failed, outcome["build_cpu"] = build(tree, binary, env, args, work / f"{row['id']}.build.log")
            if failed:
                outcome["result"] = failed
            else:
                outcome["result"], outcome["test_cpu"] = run_test(
                    tree, binary, name, env, args, work / f"{row['id']}.run.log")
        if not args.keep or found is None:
            shutil.rmtree(tree)
    outcome["seconds"] = time.time() - started
    return outcome


def command_run(args):
    rows = read_tsv(TABLE, COLUMNS)
    if args.ids:
        unknown = set(args.ids) - {row["id"] for row in rows}
        if unknown:
            print(f"unknown mutant ids: {' '.join(sorted(unknown))}", file=sys.stderr)
            return 2
        rows = [row for row in rows if row["id"] in args.ids]
    if not rows:
        print(f"no mutants in {TABLE.relative_to(ROOT)}", file=sys.stderr)
        return 2

    work = ROOT / "build" / "mutants"
    work.mkdir(parents=True, exist_ok=True)
    env = dict(os.environ, CCACHE_DIR=str(ROOT / "build" / "ccache"))

    # Baseline
    # The catching tests must pass on the unmutated work tree first. The CPU
    # seconds of each test and of its binary's build order the mutants, so
    # that the longest ones start first.
    tests = sorted({row["test"] for row in rows if ":" in row["test"]})
    binaries = sorted({test.split(":", 1)[0] for test in tests})
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        built = dict(zip(binaries, pool.map(
            lambda binary: build(ROOT, binary, env, args, work / f"base-{binary}.build.log"),
            binaries)))

    def check(test):
        binary, name = test.split(":", 1)
        failed, _ = built[binary]
        if failed:
            return failed, 0.0
        return run_test(ROOT, binary, name, env, args, work / f"base-{binary}-{name}.run.log")

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        checked = dict(zip(tests, pool.map(check, tests)))
    baseline = {}
    cost = {}
    for test in tests:
        baseline[test], seconds = checked[test]
        cost[test] = built[test.split(":", 1)[0]][1] + seconds
        shown = {"survived": "passes", "killed": "fails"}.get(baseline[test], baseline[test])
        print(f"baseline {test}: {shown}")

    # Mutants, longest first
    ordered = sorted(rows, key=lambda row: -cost.get(row["test"], 0.0))
    results = []
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [(row, pool.submit(run_mutant, row, env, args, baseline, work)) for row in ordered]
        for row, future in futures:
            outcome = future.result()
            results.append({
                "id": row["id"], "unit": row["unit"], "class": row["class"],
                "test": row["test"], "result": outcome["result"],
                "seconds": f"{outcome['seconds']:.0f}",
                "build_cpu": f"{outcome['build_cpu']:.0f}",
                "test_cpu": f"{outcome['test_cpu']:.0f}",
                "status": row["status"],
            })
            print(f"{row['id']}  {outcome['result']}", flush=True)

    results.sort(key=lambda result: result["id"])
    write_tsv(work / "results.tsv", RESULT_COLUMNS, results)
    widths = {c: max(len(c), *(len(str(r[c])) for r in results)) for c in RESULT_COLUMNS}
    print()
    print("  ".join(c.ljust(widths[c]) for c in RESULT_COLUMNS))
    for result in results:
        print("  ".join(str(result[c]).ljust(widths[c]) for c in RESULT_COLUMNS))

    base_cpu = sum(seconds for _, seconds in built.values()) + sum(s for _, s in checked.values())
    build_cpu = sum(float(r["build_cpu"]) for r in results)
    test_cpu = sum(float(r["test_cpu"]) for r in results)
    print(f"\nCPU seconds: baseline {base_cpu:.0f}, mutant builds {build_cpu:.0f}, "
          f"mutant tests {test_cpu:.0f}")

    open_rows = [r for r in results
                 if r["result"] != "killed" and not r["status"].startswith(("waived", "equivalent"))]
    killed = sum(r["result"] == "killed" for r in results)
    print(f"{killed} killed, {len(open_rows)} open, {len(results)} mutants")
    return 1 if open_rows else 0


def command_prune(args):
    results = read_tsv(ROOT / "build" / "mutants" / "results.tsv", RESULT_COLUMNS)
    gone = {r["id"] for r in results if r["result"] in ("no-build", "line-gone")}
    rows = read_tsv(TABLE, COLUMNS)
    kept = [row for row in rows if row["id"] not in gone]
    write_tsv(TABLE, COLUMNS, kept)
    for row in rows:
        if row["id"] in gone:
            print(f"removed {row['id']}  {row['file']}:{row['line']}")
    return 0


def main():
    parser = argparse.ArgumentParser(description="one-line RTL mutants")
    commands = parser.add_subparsers(dest="command", required=True)

    draw = commands.add_parser("draw", help="append newly drawn mutants to the table")
    draw.add_argument("count", type=int)
    draw.add_argument("--seed", type=int, required=True)
    draw.add_argument("--units", nargs="+", help="draw only from these units (file names less smb_)")
    draw.add_argument("--since", metavar="REV", help="draw only from lines added or changed since REV")
    draw.set_defaults(handler=command_draw)

    run = commands.add_parser("run", help="apply each mutant to a copy and run its test")
    run.add_argument("ids", nargs="*")
    run.add_argument("--timeout", type=int, default=900, help="test wall-clock limit in seconds")
    run.add_argument("--build-timeout", type=int, default=3600)
    run.add_argument("--jobs", type=int, default=1, help="mutants run at once")
    run.add_argument("--build-jobs", type=int, default=os.cpu_count())
    run.add_argument("--keep", action="store_true", help="keep the mutated copies")
    run.set_defaults(handler=command_run)

    prune = commands.add_parser("prune", help="drop rows that did not build or lost their line")
    prune.set_defaults(handler=command_prune)

    args = parser.parse_args()
    return args.handler(args)


if __name__ == "__main__":
    sys.exit(main())
