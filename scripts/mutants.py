#!/usr/bin/env python3
"""Draw one-line RTL faults once, and run each on a copy of the design against its test."""
import argparse
import concurrent.futures
import csv
import os
import re
import shlex
import shutil
import subprocess
import sys
import zlib

from run_capped import run_capped

# Fault operators, tried in this order on a drawn line
OPERATORS = [
    ("eq-to-ne", r" == ", " != "),
    ("ne-to-eq", r" != ", " == "),
    ("and-to-or", r" && ", " || "),
    ("or-to-and", r" \|\| ", " && "),
    ("lt-to-ge", r" < ", " >= "),
    ("gt-to-le", r" > ", " <= "),
    ("plus-one-to-minus", r" \+ 1\b", " - 1"),
    ("minus-one-to-plus", r" - 1\b", " + 1"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?!=)", ""),
    ("drop-invert", r"~", ""),
    ("bitand-to-bitor", r" & ", " | "),
    ("bitor-to-bitand", r" \| ", " & "),
    ("xor-to-or", r" \^ ", " | "),
]

# A line that steers a decision or a handshake counts as control logic
CONTROL_WORDS = re.compile(
    r"\bif\b|\bcase\b|valid|ready|state|lock|free|hold|park|credit|wake|busy|pending|count|done|grant|pick")

FIELDS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test"]


def candidate_lines(path):
    """Yield (number, text) of logic lines outside assertions, comments and declarations."""
    in_check = False
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            stripped = text.strip()
            if stripped.startswith("`ifndef SYNTHESIS"):
                in_check = True
            elif in_check and stripped.startswith("`endif"):
                in_check = False
                continue
            if in_check or not stripped or stripped.startswith("//") or stripped.startswith("`"):
                continue
            if re.match(r"(input|output|logic|localparam|parameter|typedef|import|module|function|"
                        r"return|for|generate|genvar|assert|cover|\.)", stripped):
                continue
            yield number, text.rstrip("\n")



def added_lines(path, since):
    """Numbers of the lines of path that were added or changed after revision since."""
    diff = subprocess.run(["git", "diff", "-U0", since, "--", path], stdout=subprocess.PIPE,
                          text=True, check=True).stdout
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        first, count = int(match.group(1)), int(match.group(2) or 1)
        numbers.update(range(first, first + count))
    return numbers


def drawn_context(path, index, reach=3):
    """Lines around a drawn line in the file as it stood when the table was first committed."""
    first = subprocess.run(["git", "log", "--format=%H", "--diff-filter=A", "--", "dv/mutants/table.tsv"],
                           stdout=subprocess.PIPE, text=True).stdout.split()
    if not first:
        return []
    text = subprocess.run(["git", "show", first[-1] + ":" + path], stdout=subprocess.PIPE,
                          stderr=subprocess.DEVNULL, text=True).stdout.split("\n")
    return [(offset, text[index + offset].strip()) for offset in range(-reach, reach + 1)
            if offset and 0 <= index + offset < len(text)]


def context_score(lines, index, drawn):
    return sum(1 for offset, text in drawn
               if 0 <= index + offset < len(lines) and lines[index + offset].strip() == text)

def first_operator(text, rng_word):
    code = text.split("//", 1)[0]
    fits = [(name, pattern, new) for name, pattern, new in OPERATORS if re.search(pattern, code)]
    if not fits:
        return None
    name, pattern, new = fits[int(rng_word, 16) % len(fits)]
    mutated = re.sub(pattern, new, code, count=1) + (text[len(code):] if "//" in text else "")
    return name, mutated


def shuffled(items, seed):
    """Shuffle with shuf, seeded, so the draw can be repeated."""
    source = f"/tmp/fel_mutant_seed_{seed}"
    with open(source, "wb") as handle:
        handle.write((str(seed) * 4096).encode())
    result = subprocess.run(["shuf", "--random-source=" + source], input="\n".join(items) + "\n",
                            stdout=subprocess.PIPE, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def draw(args):
    units = {}
    with open(args.units) as handle:
        for line in handle:
            words = line.split("#", 1)[0].split()
            if words:
                units[words[0]] = (words[1].split(","), words[2])
    rows = []
    if os.path.exists(args.table):
        with open(args.table) as handle:
            rows = [row for row in csv.DictReader(filter(lambda l: not l.startswith("#"), handle),
                                                   delimiter="\t")]
    taken = {(row["file"], row["line"]) for row in rows}
    pools = {"control": [], "data": []}
    for unit, (files, _) in units.items():
        for path in files:
            fresh = added_lines(path, args.since) if args.since else None
            for number, text in candidate_lines(path):
                if (path, str(number)) in taken or (fresh is not None and number not in fresh):
                    continue
                kind = "control" if CONTROL_WORDS.search(text) else "data"
                pools[kind].append(f"{unit}\t{path}\t{number}")
    # Rows that left the table keep their ids retired
    next_id = max((int(row["id"][1:]) for row in rows), default=0) + 1
    for kind in ("control", "data"):
        wanted = args.count // 2
        for entry in shuffled(pools[kind], args.seed):
            if wanted == 0:
                break
            unit, path, number = entry.split("\t")
            with open(path) as handle:
                text = handle.read().splitlines()[int(number) - 1]
            word = f"{zlib.crc32(f'{path}:{number}:{args.seed}'.encode()) & 0xffff:04x}"
            fault = first_operator(text, word)
            if fault is None:
                continue
            name, mutated = fault
            rows.append({"id": f"M{next_id:02d}", "unit": unit, "file": path, "line": number,
                         "class": kind, "operator": name, "old": text.strip(), "new": mutated.strip(),
                         "test": units[unit][1]})
            next_id += 1
            wanted -= 1
    with open(args.table, "w") as handle:
        handle.write("# Deliberate test bugs: one-line faults applied to a copy of the RTL, never to the product.\n")
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)
    print(f"{len(rows)} rows in {args.table}")
    return 0


def run(args):
    with open(args.table) as handle:
        rows = list(csv.DictReader(filter(lambda l: not l.startswith("#"), handle), delimiter="\t"))
    enabled = set(args.units.split(",")) if args.units else None
    tests = {}
    for line in open(args.tests):
        words = line.split("#", 1)[0].split()
        if words:
            tests[words[0]] = words[1:]
    def one(row):
        copy = os.path.join(args.out, row["id"])
        shutil.rmtree(copy, ignore_errors=True)
        shutil.copytree("rtl", os.path.join(copy, "rtl"))
        os.symlink(os.path.abspath("dv"), os.path.join(copy, "dv"))
        target = os.path.join(copy, row["file"])
        lines = open(target).read().split("\n")
        # A line that moved since the draw is found by its text and, where the text repeats, by the
        # lines around it in the file as drawn
        recorded = int(row["line"]) - 1
        places = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
        if not places:
            return row, "line gone, the row must leave the table"
        drawn = drawn_context(row["file"], recorded)
        index = max(places, key=lambda i: (context_score(lines, i, drawn), -abs(i - recorded)))
        lines[index] = lines[index].replace(row["old"], row["new"])
        open(target, "w").write("\n".join(lines))
        command = shlex.split(args.command) + tests[row["test"]] + ["+TEST=" + row["test"]]
        log, code, _ = run_capped(command, cwd=copy, timeout=args.timeout)
        open(copy + ".log", "w").write(log)
        if "TEST PASSED" in log and code == 0:
            return row, "SURVIVED"
        # A failed check, a failed assertion or the cycle watchdog of the testbench is a kill;
        # a build error or a wall-clock time-out is not
        if "TEST FAILED" in log or (code != 0 and re.search(r"^\s*Time: \d+", log, re.M)):
            return row, "killed"
        return row, "no verdict (build error, crash or time-out), see " + copy + ".log"

    waived = {}
    if args.waived and os.path.exists(args.waived):
        for line in open(args.waived):
            words = line.split("#", 1)[0].split(None, 1)
            if words:
                waived[words[0]] = words[1].strip()
    equivalent = read_equivalent(args.equivalent) if args.equivalent else {}
    selected = [row for row in rows if enabled is None or row["unit"] in enabled]
    killed = survived = 0
    failures = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, state in pool.map(one, selected):
            if state == "killed":
                killed += 1
            elif state == "SURVIVED" and row["id"] in waived:
                state = "survived, waived: " + waived[row["id"]]
            elif state == "SURVIVED" and row["id"] in equivalent:
                state = "survived, proved equivalent by make mutant-equivalence: " + equivalent[row["id"]][1]
            else:
                failures.append(row["id"])
                survived += state == "SURVIVED"
            print(f"{row['id']} {row['unit']:8s} {row['operator']:18s} {state}", flush=True)
    print(f"mutants: {killed} killed, {survived} survived, {len(failures) - survived} without verdict")
    print(f"{killed} passed, {len(failures)} failed")
    return 1 if failures else 0


def read_equivalent(path):
    """Mutant id, the register it changes, and the reason, per line."""
    equivalent = {}
    for line in open(path):
        words = line.split("#", 1)[0].split(None, 2)
        if words:
            equivalent[words[0]] = (words[1], words[2].strip())
    return equivalent


def prove(args):
    """Prove each listed survivor equal to the RTL at every signal but the register it changes."""
    rows = {row["id"]: row for row in csv.DictReader(
        filter(lambda l: not l.startswith("#"), open(args.table)), delimiter="\t")}
    files = [line.strip() for line in open(args.rtl_list) if line.strip().startswith("rtl/")]
    os.makedirs(args.out, exist_ok=True)
    def one(mutant, register):
        row = rows[mutant]
        text = open(row["file"]).read().split("\n")
        places = [i for i, line in enumerate(text) if line.strip() == row["old"]]
        if int(row["line"]) - 1 in places:
            places = [int(row["line"]) - 1]
        if len(places) != 1:
            return mutant, f"NOT PROVED, its line is not found once in {row['file']}"
        text[places[0]] = text[places[0]].replace(row["old"], row["new"])
        module = re.search(r"^module (\w+)", "\n".join(text), re.M).group(1)
        copy = os.path.join(args.out, mutant + ".sv")
        open(copy, "w").write(re.sub(r"^module " + module + r"\b", "module " + module + "_mutant",
                                     "\n".join(text), count=1, flags=re.M))
        open(os.path.join(args.out, mutant + ".blacklist"), "w").write(register + "\n")
        script = (f"read_slang {' '.join(files)} {copy} -DSYNTHESIS --top {module} --top {module}_mutant; "
                  f"proc; setattr -mod -unset top; flatten {module} {module}_mutant; "
                  f"opt_clean {module} {module}_mutant; async2sync; "
                  f"equiv_make -blacklist {args.out}/{mutant}.blacklist {module} {module}_mutant equiv; "
                  f"hierarchy -top equiv; equiv_simple -seq 3; equiv_induct -seq 3; equiv_status -assert")
        log, code, _ = run_capped(["yosys", "-q", "-p", script], cwd=".", timeout=args.timeout)
        open(os.path.join(args.out, mutant + ".log"), "w").write(log)
        return mutant, "proved equivalent" if code == 0 else "NOT PROVED, see " + args.out

    listed = read_equivalent(args.equivalent)
    failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=len(listed) or 1) as pool:
        for mutant, state in pool.map(lambda item: one(item[0], item[1][0]), listed.items()):
            print(f"{mutant} {state}", flush=True)
            failed += state != "proved equivalent"
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="step", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--units", required=True, help="unit, its files, its test per line")
    draw_parser.add_argument("--table", required=True)
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", type=int, default=1)
    draw_parser.add_argument("--since", help="draw only lines added after this git revision")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--table", required=True)
    run_parser.add_argument("--tests", required=True, help="test name and simulator words per line")
    run_parser.add_argument("--command", required=True)
    run_parser.add_argument("--units", default="")
    run_parser.add_argument("--waived", help="mutant id and the reason it may survive, per line")
    run_parser.add_argument("--equivalent", help="mutant id, register and reason of a proved survivor")
    run_parser.add_argument("--out", required=True)
    run_parser.add_argument("--timeout", type=int, default=900)
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    prove_parser = sub.add_parser("prove")
    prove_parser.add_argument("--table", required=True)
    prove_parser.add_argument("--equivalent", required=True)
    prove_parser.add_argument("--rtl-list", required=True)
    prove_parser.add_argument("--out", required=True)
    prove_parser.add_argument("--timeout", type=int, default=1800)
    args = parser.parse_args()
    return {"draw": draw, "run": run, "prove": prove}[args.step](args)


if __name__ == "__main__":
    sys.exit(main())
