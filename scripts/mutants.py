#!/usr/bin/env python3
"""Draw, apply and run the one-line RTL mutants of dv/mutants/mutants.tsv.

draw  picks candidate lines with shuf on a fixed seed and writes the table (with --since, only
      the lines added or changed since a base revision)
dry   applies every row to its own copy of the tree and checks the old text and its context
context  records the context of rows whose old text stands at their line
run   applies every row and runs its target, or its proof where it has one, and prints the
      counts (--record fills the result column)
eqy   proves the rows that have dv/mutants/eqy/<id>.eqy or <id>.sby equivalent to the design
"""

import argparse
import hashlib
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv/mutants/mutants.tsv"
BUILD = ROOT / "build/mut"
LOGS = BUILD / "logs"
WAIVERS = ROOT / "dv/mutants/waivers.tsv"
EQY_DIR = ROOT / "dv/mutants/eqy"
COPY = ["rtl", "dv", "sw", "scripts", "tools", "syn", "Makefile"]
COLUMNS = ["id", "unit", "file", "line", "context", "kind", "operator", "target", "ci", "old", "new", "result",
           "test"]
# a row's context is a hash of the nearest lines of code on either side of its line
CONTEXT_LINES = 2
CONTEXT_DIGITS = 8
SEED = "msm-mutants"
# the copies build under their own build/, so no make variable of the caller reaches them
CLEAN_ENV = {key: value for key, value in os.environ.items()
             if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
MAX_WAIVERS = 2
# a row of the top-level target runs its tests in turn and stops at the first failure,
# the test that killed it last time first
STOP_TARGETS = {"test-sim-all": "test-sim-kill"}
FIRST_FAIL = re.compile(r"^first failing test: (\S+)$", re.M)

# unit, file pattern, target, whether the target passes in CI
UNITS = [
    ("landing", r"msm_landing\w*", "test-landing", True),
    ("onchip", r"msm_(onchip|secded)\w*", "onchip-test", True),
    ("sched", r"msm_sched\w*", "sched-test", True),
    ("fpu", r"msm_fp32_(add|mul|operand)|msm_csa_tree", "fpu-test", True),
    ("frontend", r"msm_(frontend|fe_\w+|row_locate)", "test-sim-all", True),
    ("regs", r"msm_regs\w*", "test-sim-all", True),
    ("placement", r"msm_placement", "test-sim-all", True),
    ("status", r"msm_status", "test-sim-all", True),
    ("output", r"msm_output", "test-sim-all", True),
    ("reducer", r"msm_(reducer\w*|fp_unpack)", "test-sim-all", True),
    ("merger", r"msm_merger\w*", "test-sim-all", True),
    ("rde", r"msm_rde\w*", "test-sim-all", True),
    ("top", r"msm_top", "test-sim-all", True),
    ("optim", r"msm_optim\w*", "optim-test", True),
    ("fpu-opt", r"msm_(fp32_(sqrt|div)|fp_pack|radix4_digit)", "fpu-opt-test", True),
]
# the package holds no unit logic and the reciprocal table is generated
SKIP_FILES = {"msm_pkg.sv", "msm_recip_rom.sv"}

DECL = re.compile(
    r"(logic|wire|reg|bit|int|integer|byte|localparam|parameter|typedef|genvar|input|output"
    r"|inout|import|function|endfunction|task|endtask|module|endmodule|struct|enum)\b"
    r"|\w+_(t|e)\b(\s*\[[^]]*\])*\s+\w+\s*(\[[^]]*\]\s*)*[;,=]"
)
STRUCTURE = re.compile(r"(always_ff|always_comb|always_latch|for\s*\(|assert\b|assume\b|cover\b)|\w+\s*:$")
INSTANCE = re.compile(r"\w+\s+(#\s*\(|u_\w+\s*\()")
BARE = re.compile(r"(end\s+)?(else\s+)?(begin|end|else|endcase)(\s*:\s*\w+)?|[)}]+;?|default:\s*;")
LOWER_OPERATOR = re.compile(r" (\+|-|<<|>>|[<>]=?|[=!]=|&&?|\|\|?|\^) ")
STATEMENT_END = re.compile(r"(;|\bbegin(\s*:\s*\w+)?|\bend(\s*:\s*\w+)?|\belse|\bendcase|\bendgenerate)$")
CONTROL_WORDS = {
    "valid", "ready", "vld", "rdy", "state", "fsm", "count", "cnt", "credit", "credits", "cred",
    "ptr", "head", "tail", "busy", "idle", "done", "last", "first", "full", "empty", "stall",
    "wait", "en", "enable", "take", "taken", "accept", "fire", "go", "start", "stop", "pending",
    "free", "live", "used", "hit", "sel", "grant", "req", "ack", "irq", "push", "pop", "we", "re",
    "level", "blocked", "open", "ids", "seq", "slot", "err", "error", "poison", "flush",
    "readers", "waiters", "outstanding", "inflight", "hold", "drain", "active", "run", "phase",
    "wr", "rd", "ce", "final", "step", "clear", "strobe", "issue", "alloc", "retire",
}


def unit_of(name):
    for unit, pattern, target, in_ci in UNITS:
        if re.fullmatch(pattern, name):
            return unit, target, in_ci
    sys.exit(f"mutants: {name} belongs to no unit")


def strip_comment(text):
    text = re.sub(r"/\*.*?\*/", "", text)
    return text.split("//")[0].rstrip()


def assignment_split(code):
    """Index just after the first assignment operator outside brackets, or -1."""
    depth = 0
    for pos, char in enumerate(code):
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif depth == 0 and char == "=":
            before = code[pos - 1] if pos else ""
            after = code[pos + 1] if pos + 1 < len(code) else ""
            if after == "=" or before in "=!>":
                continue
            if before == "<" and pos > 1 and code[pos - 2] == "<":
                continue
            return pos + 1
    return -1


def fingerprint(lines, index):
    """Context of lines[index]: CONTEXT_LINES lines of code above and below it, comments and
    spacing left out, hashed to CONTEXT_DIGITS hex digits."""
    def code(line):
        return " ".join(strip_comment(line).split())
    above = [code(line) for line in reversed(lines[:index]) if code(line)][:CONTEXT_LINES]
    below = [code(line) for line in lines[index + 1:] if code(line)][:CONTEXT_LINES]
    text = "\n".join(list(reversed(above)) + ["@"] + below)
    return hashlib.sha1(text.encode()).hexdigest()[:CONTEXT_DIGITS]


def locate(row, lines):
    """Line number of the row's old text in lines, where its context also matches, or ValueError.

    The line number alone is not trusted: a text that stands more than once in its file could
    land on a wrong copy once lines move, so a row applies only where both match, exactly once.
    """
    if not row.get("context"):
        raise ValueError("not applicable: the row has no context")
    matches = [index + 1 for index, line in enumerate(lines)
               if strip_comment(line).strip() == row["old"] and fingerprint(lines, index) == row["context"]]
    if len(matches) != 1:
        texts = sum(strip_comment(line).strip() == row["old"] for line in lines)
        raise ValueError(f"not applicable: old text and context match {len(matches)} times in "
                         f"{row['file']} (old text alone {texts} times)")
    return matches[0]


def candidates(text):
    """Yield (line number, code, expression start, kind) for each logic line."""
    header = guard = continued = excluded = typedef = False
    lhs = ""
    for number, raw in enumerate(text.splitlines(), 1):
        code = strip_comment(raw).strip()
        if not code:
            continue
        if code.startswith("`ifndef SYNTHESIS"):
            guard = True
        if guard:
            guard = not code.startswith("`endif")
            continue
        if code.startswith("module "):
            header = True
        if header:
            header = code != ");"
            continue
        if code.startswith("typedef") and "{" in code and "}" not in code:
            typedef = True
        if typedef:
            typedef = "}" not in code
            continue
        start = not continued
        continued = not STATEMENT_END.search(code)
        if start:
            excluded = bool(DECL.match(code) or STRUCTURE.match(code) or INSTANCE.match(code)
                            or code.startswith("`") or re.match(r"if\s*\(.*\bbegin\s*:", code)
                            or re.match(r"if \(!i_rst_n\)", code))
        if excluded or BARE.fullmatch(code):
            continue
        split = -1
        condition = re.match(r"(end\s+)?(else\s+)?(if|unique case|unique0 case|priority case|case)\b", code)
        if start and not condition:
            split = assignment_split(code)
            lhs = code[:split] if split > 0 else ""
        elif start:
            lhs = ""
        words = set(re.findall(r"[a-z]+", re.sub(r"\[[^]]*\]|\bassign\b", "", lhs).lower()))
        target = re.findall(r"\w+", re.sub(r"\bassign\b", "", lhs))[:1]
        counter = target and re.search(rf"\b{target[0]}\b.* [+-] (1'b1|1)\b", code[max(split, 0):])
        handshake = any(word.endswith(("valid", "ready")) for word in words)
        control = condition or (not start and not lhs) or counter or handshake or words & CONTROL_WORDS
        yield number, code, max(split, 0), "control" if control else "datapath"


def closing(code, pos):
    """Index of the bracket that closes the one opened at pos, or -1."""
    depth = 0
    for index in range(pos, len(code)):
        depth += code[index] in "([{"
        depth -= code[index] in ")]}"
        if depth == 0:
            return index
    return -1


def operand_end(code, pos):
    """End of the operand that starts at pos, stopping at a lower-precedence operator."""
    depth = 0
    index = pos
    while index < len(code):
        char = code[index]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            if depth == 0:
                return index
            depth -= 1
        elif depth == 0 and (char in ",;?:" or LOWER_OPERATOR.match(code, index)):
            return index
        index += 1
    return index


def op_invert(code, start):
    match = re.search(r"\bif\s*\(", code)
    end = closing(code, match.end() - 1) if match else -1
    if end < 0:
        return None
    return code[:match.end()] + "!(" + code[match.end():end] + ")" + code[end:]


def op_regex(pattern, swap):
    def operator(code, start):
        match = re.compile(pattern).search(code, start)
        if not match:
            return None
        return code[:match.start()] + swap(match.group(0)) + code[match.end():]
    return operator


def op_mux(code, start):
    ask = code.find(" ? ", start)
    if ask < 0:
        return None
    colon = operand_end(code, ask + 3)
    while colon < len(code) and code[colon] == "?":
        colon = operand_end(code, operand_end(code, colon + 2) + 2)
    if colon >= len(code) or code[colon] != ":":
        return None
    end = operand_end(code, colon + 1)
    while end < len(code) and code[end] in "?:":
        end = operand_end(code, end + 1)
    if end >= len(code) or code[end] not in ",;)}":
        return None
    first, second = code[ask + 3:colon].strip(), code[colon + 1:end].strip()
    return code[:ask] + f" ? {second} : {first}" + code[end:]


def op_drop_term(code, start):
    for match in re.finditer(r" [+-] ", code[start:]):
        begin = start + match.start()
        end = operand_end(code, begin + 3)
        while end > begin + 3 and code[end - 1] == " ":
            end -= 1
        if end > begin + 3:
            return code[:begin] + code[end:]
    return None


def op_bit_index(code, start):
    for match in re.finditer(r"\[(\d+)(?::(\d+))?\]|\[([A-Z]\w*)-(\d+)\]", code[start:]):
        high, low, name, offset = match.groups()
        if name:
            new = f"[{name}-{int(offset) + 1}]"
        elif low is None:
            new = f"[{int(high) - 1}]" if int(high) > 0 else "[1]"
        elif int(low) > 0:
            new = f"[{int(high) - 1}:{int(low) - 1}]"
        else:
            continue
        return code[:start + match.start()] + new + code[start + match.end():]
    return None


# fixed order: the first operator that changes the line is used
OPERATORS = [
    ("invert condition", op_invert),
    ("== <-> !=", op_regex(r"(?<![=!])[=!]=(?!=)", lambda old: "!=" if old == "==" else "==")),
    ("< <-> <=, > <-> >=", op_regex(r"(?<![<>\-=|])[<>]=?(?![<>])",
                                    lambda old: old[0] if len(old) == 2 else old + "=")),
    ("&& <-> ||", op_regex(r"&&|\|\|", lambda old: "||" if old == "&&" else "&&")),
    ("drop +1 or -1", op_regex(r" [+-] (1'[bd]1|\d*'d1|1|\w+'\((1'b)?1\))(?![\w'])", lambda old: "")),
    ("constant 0 <-> 1", op_regex(r"(?<![\w'])(1'b[01]|'[01])(?!\w)",
                                  lambda old: old[:-1] + "10"[int(old[-1])])),
    ("swap mux arms", op_mux),
    ("drop a sum term", op_drop_term),
    ("bit index off by one", op_bit_index),
    ("drop a negation", op_regex(r"[!~](?!=)", lambda old: "")),
]


# a fault in a condition or compare is a control fault whatever the signal
CONDITION_OPERATORS = {name for name, _ in OPERATORS[:4]}


def mutate(code, start):
    for name, operator in OPERATORS:
        new = operator(code, start)
        if new is not None and new != code:
            return name, new
    return None


def changed_lines(base, rev):
    """Line numbers at rev of the lines under rtl/ that were added or changed since base, by file."""
    diff = subprocess.run(["git", "diff", "-U0", "--no-prefix", base, rev, "--", "rtl/"], cwd=ROOT,
                          check=True, capture_output=True, text=True).stdout
    changed, path = {}, None
    for line in diff.splitlines():
        if line.startswith("+++ "):
            path = None if line == "+++ /dev/null" else line[4:]
        elif line.startswith("@@") and path:
            match = re.match(r"@@ -\S+ \+(\d+)(?:,(\d+))? @@", line)
            first, count = int(match.group(1)), int(match.group(2) or 1)
            changed.setdefault(path, set()).update(range(first, first + count))
    return changed


def read_table():
    rows, header = [], []
    for line in TABLE.read_text().splitlines():
        if line.startswith("#") or not line.strip():
            header.append(line)
        elif not line.startswith("id\t"):
            rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return header, rows


def write_table(header, rows):
    lines = header + ["\t".join(COLUMNS)]
    lines += ["\t".join(row.get(column, "") for column in COLUMNS) for row in rows]
    TABLE.write_text("\n".join(lines) + "\n")


def quotas(counts, total, fixed=None):
    """Largest-remainder share of total by line count, or the fixed shares, then each split in half."""
    if fixed:
        share = {unit: fixed.get(unit, 0) for unit in counts}
    else:
        grand = sum(counts.values())
        share = {unit: total * count // grand for unit, count in counts.items()}
        rest = sorted(counts, key=lambda unit: (-(total * counts[unit] % grand), unit))
        for unit in rest[:total - sum(share.values())]:
            share[unit] += 1
    odd = [unit for unit, _, _, _ in UNITS if share.get(unit, 0) % 2]
    control = {unit: share[unit] // 2 + (unit in odd[:len(odd) // 2]) for unit in share}
    return {(unit, "control"): control[unit] for unit in share} | {
        (unit, "datapath"): share[unit] - control[unit] for unit in share}


def draw(args):
    existing = read_table()[1] if TABLE.exists() else []
    if existing and not args.append:
        sys.exit("mutants: the table exists; rows are only added, with --append")
    taken = {(row["file"], row["line"]) for row in existing}
    rev = subprocess.run(["git", "rev-parse", "--short=12", args.rev], cwd=ROOT, check=True,
                         capture_output=True, text=True).stdout.strip()
    pool, counts = {}, {}
    # a draw since a base revision reads the changed files of rtl/ and rtl/common alone
    if args.since:
        base = subprocess.run(["git", "rev-parse", "--short=12", args.since], cwd=ROOT, check=True,
                              capture_output=True, text=True).stdout.strip()
        changed = changed_lines(base, rev)
        listing = [name for name in changed if Path(name).parent.as_posix() in ("rtl", "rtl/common")]
    else:
        listing = subprocess.run(["git", "ls-tree", "--name-only", rev, "rtl/"], cwd=ROOT, check=True,
                                 capture_output=True, text=True).stdout.split()
    for rel in sorted(name for name in listing if name.endswith(".sv")):
        if Path(rel).name in SKIP_FILES:
            continue
        unit, target, in_ci = unit_of(Path(rel).stem)
        text = subprocess.run(["git", "show", f"{rev}:{rel}"], cwd=ROOT, check=True,
                              capture_output=True, text=True).stdout
        for number, code, start, kind in candidates(text):
            if args.since and number not in changed[rel]:
                continue
            found = mutate(code, start)
            if found and found[0] in CONDITION_OPERATORS:
                kind = "control"
            pool[f"{rel}:{number}"] = (unit, target, in_ci, code, found, kind,
                                       fingerprint(text.splitlines(), number - 1))
            counts[unit] = counts.get(unit, 0) + 1
    BUILD.mkdir(parents=True, exist_ok=True)
    (BUILD / "candidates.txt").write_text("\n".join(pool) + "\n")
    command = f"shuf --random-source=<(yes {args.seed}) build/mut/candidates.txt"
    order = subprocess.run(["bash", "-c", command], cwd=ROOT, check=True, capture_output=True,
                           text=True).stdout.split()
    fixed = {}
    for item in filter(None, args.quota.split(",")):
        unit, _, count = item.partition("=")
        if unit not in counts or not count.isdigit():
            sys.exit(f"mutants: bad quota {item}")
        fixed[unit] = int(count)
    left = quotas(counts, args.count, fixed)
    rows = list(existing)
    for key in order:
        unit, target, in_ci, code, found, kind, context = pool[key]
        rel, number = key.split(":")
        if not found or left[(unit, kind)] == 0 or (rel, number) in taken:
            continue
        left[(unit, kind)] -= 1
        drawn = [int(row["id"][1:]) for row in rows if re.fullmatch(r"m\d+", row["id"])]
        rows.append({"id": f"m{max(drawn, default=0) + 1:02d}", "unit": unit, "file": rel, "line": number,
                     "context": context, "kind": kind, "operator": found[0], "target": target,
                     "ci": "yes" if in_ci else "no", "old": code, "new": found[1], "result": ""})
    if any(left.values()):
        sys.exit(f"mutants: quotas not filled: {[key for key, value in left.items() if value]}")
    quota = f" --quota {args.quota}" if args.quota else ""
    since = f" --since {base}" if args.since else ""
    count = f" --count {args.count}" if args.count != 30 and not args.quota else ""
    how = (f"scripts/mutants.py draw --rev {rev}{since} --seed {args.seed}{count}{quota}, "
           f"which runs: {command}")
    if args.since:
        how += f", over the lines that git diff -U0 {base} {rev} -- rtl/ adds or changes"
    header = read_table()[0] if existing else [
        "# Deliberate test bugs, each planted in a copy of the design and never in the product.",
        f"# Drawn with {how}",
        "# Candidates are the statement lines of rtl/*.sv, leaving out msm_pkg.sv, the generated",
        "# msm_recip_rom.sv, `ifndef SYNTHESIS blocks, declarations, instances, loop headers and reset tests.",
        "# Each unit gets a share of the rows by its candidate count, split evenly into control and datapath.",
        "# A fault is control when it hits a condition or compare, or a signal named as control (valid, ready,",
        "# state, count, credit, pointer and the like, listed in scripts/mutants.py), and datapath otherwise.",
        "# The shuffled list is walked in order. A line is skipped when its unit and kind are full or no",
        "# operator changes it, and otherwise takes the first operator that does, in this order:",
        "# " + "; ".join(name for name, _ in OPERATORS) + ".",
        "# The context column is a hash of the two nearest lines of code above and below the row's line,",
        "# comments and spacing left out, taken at the draw. A row applies only where its old text and its",
        "# context both match, exactly once, and otherwise fails as not applicable.",
        "# A row with ci=no is held out of CI and counts as open. A row leaves only if it does not build",
        "# or its logic is gone; a row whose line moves keeps its fault on the line that now does that job.",
    ]
    if len(rows) > len(existing) and existing:
        header.append(f"# Rows from {rows[len(existing)]['id']} on were drawn with {how}")
    write_table(header, rows)
    print(f"mutants: {len(rows) - len(existing)} rows drawn from {len(pool)} candidates {counts}")


def make_copy(copy, names=COPY):
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    for name in names:
        source = ROOT / name
        if source.is_dir():
            shutil.copytree(source, copy / name, ignore=shutil.ignore_patterns("__pycache__"))
        elif source.exists():
            shutil.copy2(source, copy / name)


def plant(row, copy, names=COPY):
    """Copy the tree to copy and plant the row; returns a note or raises ValueError."""
    make_copy(copy, names)
    path = copy / row["file"]
    if not path.exists():
        raise ValueError(f"not applicable: no file {row['file']}")
    lines = path.read_text().splitlines(keepends=True)
    number = locate(row, lines)
    note = "at its line" if str(number) == row["line"] else f"moved to line {number}"
    line = lines[number - 1]
    lines[number - 1] = line.replace(row["old"], row["new"], 1)
    if lines[number - 1] == line:
        raise ValueError("old text is split by a comment")
    path.write_text("".join(lines))
    return note


def prerequisites(tree, target):
    """Build products of a make target, so a build error is told apart from a kill."""
    database = subprocess.run(["make", "-C", str(tree), "-pnq", target], capture_output=True, text=True,
                              env=CLEAN_ENV).stdout
    match = re.search(rf"^{re.escape(target)}:(.*)$", database, re.M)
    return match.group(1).split() if match else []


def run_group(command, log, timeout, cwd=None):
    """Run command in its own process group, so a time-out also stops the simulators and solvers under it."""
    process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT, env=CLEAN_ENV, cwd=cwd,
                               start_new_session=True)
    try:
        return process.wait(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.wait()
        raise


def run_target(tree, target, timeout, log_path, build_jobs, first=""):
    """Build, then run, target in tree; a build error or time-out is never a kill.

    A target whose prerequisites are all its own steps (target-NAME) runs them in turn, the
    step that killed the row last time first, each built just before it runs, and stops at
    the first failure. Returns the result, the log and the step or test that failed first.
    """
    arguments = [f"DV_JOBS={build_jobs}", f"JOBS={build_jobs}"]
    if target in STOP_TARGETS.values() and first:
        arguments.append(f"SIM_FIRST={first}")
    make = ["make", "-C", str(tree)] + arguments
    log_path.parent.mkdir(parents=True, exist_ok=True)
    with open(log_path, "w") as log:
        try:
            parts = prerequisites(tree, target)
            steps = [part for part in parts if part.startswith(f"{target}-")]
            if steps and len(steps) == len(parts):
                steps.sort(key=lambda step: step != first)
            else:
                steps = [target]
            for step in steps:
                build = parts if step == target else prerequisites(tree, step)
                if not build:
                    return "tool error", f"{step} names no build products", ""
                if run_group(make + build, log, timeout):
                    return "build error", str(log_path), ""
                if run_group(make + [step], log, timeout):
                    found = FIRST_FAIL.search(log_path.read_text(errors="replace"))
                    return "killed", str(log_path), found.group(1) if found else step
        except subprocess.TimeoutExpired:
            return "time-out", f"over {timeout} s, see {log_path}", ""
    return "survived", str(log_path), ""


def run_mutant(row, copy, timeout, build_jobs):
    """Plant the row in copy and run its target; the copy goes once the run ends, the log stays."""
    start = time.monotonic()
    try:
        try:
            plant(row, copy)
        except ValueError as error:
            return "not applicable", str(error), ""
        target = STOP_TARGETS.get(row["target"], row["target"])
        result, detail, killer = run_target(copy, target, timeout, LOGS / f"{row['id']}.log", build_jobs,
                                            row.get("test", ""))
        return result, f"{detail} ({time.monotonic() - start:.0f} s)", killer
    finally:
        shutil.rmtree(copy, ignore_errors=True)


def proof_config(row):
    """The proof file of a row, an eqy check or an sby proof, or None."""
    for suffix in (".eqy", ".sby"):
        config = EQY_DIR / f"{row['id']}{suffix}"
        if config.exists():
            return config
    return None


def prove_equivalent(row, work, timeout):
    """Run the row's proof file with gold/rtl the design and gate/rtl the planted copy.

    An eqy check compares the two copies; an sby proof reads the planted copy and shows
    that the planted line agrees with the design's in every reachable state.
    """
    config = proof_config(row)
    if config is None:
        return "no proof", f"no {row['id']}.eqy or {row['id']}.sby in {EQY_DIR.relative_to(ROOT)}"
    make_copy(work / "gold", ["rtl"])
    try:
        plant(row, work / "gate", ["rtl"])
    except ValueError as error:
        return "not applicable", str(error)
    tool = config.suffix[1:]
    log_path = work.parent / f"{row['id']}.{tool}.log"
    start = time.monotonic()
    with open(log_path, "w") as log:
        try:
            code = run_group([tool, "-f", "-d", "proof", str(config)], log, timeout, cwd=work)
        except subprocess.TimeoutExpired:
            return "time-out", f"over {timeout} s, see {log_path}"
    # an undecided partition or induction leaves the tool without its pass line, and counts as not proved
    passed = code == 0 and "DONE (PASS, rc=0)" in log_path.read_text()
    # a failed proof keeps its folder for the counterexample
    if passed:
        shutil.rmtree(work, ignore_errors=True)
    return ("equivalent" if passed else "not proved"), f"{log_path} ({time.monotonic() - start:.0f} s)"


def prove(args):
    _, rows = read_table()
    chosen = [row for row in rows if proof_config(row)
              and (not args.only or row["id"] in args.only)]
    work = ROOT / args.work
    with ThreadPoolExecutor(args.jobs) as pool:
        results = list(pool.map(lambda row: prove_equivalent(row, work / row["id"], args.timeout),
                                chosen))
    failed = []
    for row, (result, detail) in zip(chosen, results):
        if result != "equivalent":
            failed.append(row["id"])
        print(f"{row['id']} {row['file']}:{row['line']} {result} {detail}")
    print(f"mutants-eqy: {len(chosen) - len(failed)} of {len(chosen)} proved equivalent")
    return 1 if failed or not chosen else 0


def record_context(args):
    """Fill the context of the chosen rows, or of every row that has none, from the tree.

    The row's line number names the copy: its old text must stand there.
    """
    header, rows = read_table()
    failures = 0
    for row in rows:
        if args.only and row["id"] not in args.only or not args.only and row.get("context"):
            continue
        path = ROOT / row["file"]
        lines = path.read_text().splitlines() if path.exists() else []
        number = int(row["line"])
        if number > len(lines) or strip_comment(lines[number - 1]).strip() != row["old"]:
            print(f"{row['id']} {row['file']}:{number} FAILED: old text not at its line")
            failures += 1
            continue
        row["context"] = fingerprint(lines, number - 1)
        print(f"{row['id']} {row['file']}:{number} context {row['context']}")
    write_table(header, rows)
    return 1 if failures else 0


def run(args):
    _, rows = read_table()
    if args.dry:
        failures = 0
        for row in rows:
            try:
                note = plant(row, BUILD / row["id"])
            except ValueError as error:
                note, failures = f"FAILED: {error}", failures + 1
            shutil.rmtree(BUILD / row["id"], ignore_errors=True)
            print(f"{row['id']} {row['file']}:{row['line']} ci={row['ci']} {note}")
        print(f"mutants-dry: {len(rows) - failures} of {len(rows)} rows apply")
        return 1 if failures else 0
    waivers = {}
    if WAIVERS.exists():
        for line in WAIVERS.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                ident, _, reason = line.partition("\t")
                if not reason.strip():
                    sys.exit(f"mutants: waiver {ident} has no reason")
                waivers[ident] = reason.strip()
    if len(waivers) > MAX_WAIVERS:
        sys.exit(f"mutants: {len(waivers)} waivers, at most {MAX_WAIVERS} allowed")
    # a row held out of CI is not run and counts as open
    chosen = [row for row in rows if not args.only or row["id"] in args.only]
    held = [row for row in chosen if row["ci"] != "yes"]
    chosen = [row for row in chosen if row["ci"] == "yes"]
    # An equivalent copy cannot fail a test, so a row with a proof runs the proof alone,
    # and stays open unless the proof passes.
    tested = [row for row in chosen if not proof_config(row)]
    # A target that fails unmutated would count every mutant as killed. It runs in the
    # tree itself, one at a time with every job, so it reuses what the tests built there,
    # unless the caller has just passed it in this tree.
    for target in sorted({row["target"] for row in tested} - set(args.passed)):
        result, detail, _ = run_target(ROOT, target, args.timeout, LOGS / f"base-{target}.log", args.jobs)
        if result != "survived":
            sys.exit(f"mutants: unmutated {target} does not pass ({result}, {detail})")

    # One job in each copy, so that the copies together keep to the jobs given. A waived
    # row survives and so runs every test, the longest of all rows: it starts first, with
    # half the jobs, so that it does not run on alone once the others are done. The
    # proofs and the rows of proof targets come next, as they take minutes each.
    waived_jobs = max(1, args.jobs // 2)

    def rank(index):
        row = chosen[index]
        return (row["id"] not in waivers, not row["target"].startswith("prove"), not proof_config(row))

    def one(index):
        row = chosen[index]
        if proof_config(row):
            return prove_equivalent(row, BUILD / "eqy" / row["id"], args.timeout) + ("",)
        jobs = waived_jobs if row["id"] in waivers else 1
        return run_mutant(row, BUILD / row["id"], args.timeout, jobs)

    order = sorted(range(len(chosen)), key=rank)
    with ThreadPoolExecutor(args.jobs) as pool:
        by_index = dict(zip(order, pool.map(one, order)))
    results = [by_index[index] for index in range(len(chosen))]

    counts = {"killed": 0, "equivalent": 0, "waived": 0, "open": len(held)}
    failed = [f"{row['id']} (held out of CI)" for row in held]
    for row, (result, detail, killer) in zip(chosen, results):
        waived = result == "survived" and row["id"] in waivers
        row["result"] = "waived" if waived else result
        row["test"] = killer if result == "killed" else ""
        if waived:
            counts["waived"] += 1
        elif result in ("killed", "equivalent"):
            counts[result] += 1
        else:
            counts["open"] += 1
            failed.append(f"{row['id']} ({result})")
        print(f"{row['id']} {row['target']} {result}{' (waived)' if waived else ''}"
              f"{' by ' + killer if killer else ''} {detail}")
    if args.record:
        header, table = read_table()
        found = {row["id"]: (row["result"], row["test"]) for row in chosen}
        for row in table:
            row["result"], row["test"] = found.get(row["id"], (row["result"], row.get("test", "")))
        write_table(header, table)
    total = len(chosen) + len(held)
    scope = "every row" if total == len(rows) else f"{total} of {len(rows)} rows"
    print(f"mutants: {scope}: {counts['killed']} killed, {counts['equivalent']} proved equivalent, "
          f"{counts['waived']} waived, {counts['open']} open, {total} in all")
    if failed:
        print(f"mutants: open: {' '.join(failed)}")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    sub = parser.add_subparsers(dest="command", required=True)
    drawing = sub.add_parser("draw")
    drawing.add_argument("--rev", default="HEAD")
    drawing.add_argument("--seed", default=SEED)
    drawing.add_argument("--count", type=int, default=30)
    drawing.add_argument("--append", action="store_true")
    drawing.add_argument("--since", default="",
                         help="draw only from the lines added or changed since this revision")
    drawing.add_argument("--quota", default="", help="rows per unit, as unit=N,unit=N, instead of shares")
    dry = sub.add_parser("dry")
    dry.set_defaults(dry=True)
    running = sub.add_parser("run")
    running.set_defaults(dry=False)
    running.add_argument("--timeout", type=int, default=3600, help="wall-clock seconds per make call")
    running.add_argument("--jobs", type=int, default=1)
    running.add_argument("--only", nargs="*")
    running.add_argument("--record", action="store_true", help="write results into the table")
    running.add_argument("--passed", nargs="*", default=[],
                         help="targets that have just passed unmutated in this tree")
    context = sub.add_parser("context")
    context.add_argument("--only", nargs="*", help="record these rows again; by default only rows without one")
    proving = sub.add_parser("eqy")
    proving.add_argument("--timeout", type=int, default=3600, help="wall-clock seconds per proof")
    proving.add_argument("--jobs", type=int, default=1)
    proving.add_argument("--only", nargs="*")
    proving.add_argument("--work", default="build/mut/eqy", help="work folder under the repository")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    if args.command == "eqy":
        return prove(args)
    if args.command == "context":
        return record_context(args)
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
