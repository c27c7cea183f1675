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


def read_table(path):
    """Rows of the table as dicts, with its comment lines kept in place as strings."""
    entries, header = [], None
    for line in open(path).read().splitlines():
        if line.startswith("#"):
            entries.append(line)
        elif header is None:
            header = line.split("\t")
        else:
            entries.append(dict(zip(header, next(csv.reader([line], delimiter="\t")))))
    return entries


def write_table(path, entries):
    """The header goes after the leading comment lines, the rest stay in their order."""
    with open(path, "w") as handle:
        writer = csv.writer(handle, delimiter="\t", lineterminator="\n")
        header = False
        for entry in entries:
            if isinstance(entry, dict) and not header:
                writer.writerow(FIELDS)
                header = True
            if isinstance(entry, dict):
                writer.writerow([entry[field] for field in FIELDS])
            else:
                handle.write(entry + "\n")
        if not header:
            writer.writerow(FIELDS)


def table_rows(path):
    return [entry for entry in read_table(path) if isinstance(entry, dict)]


def shifted(path, number, since):
    """Line number in the working tree of line number of path at revision since, or None if changed."""
    offset = 0
    diff = subprocess.run(["git", "diff", "-U0", since, "--", path], stdout=subprocess.PIPE,
                          text=True, check=True).stdout
    for match in re.finditer(r"^@@ -(\d+)(?:,(\d+))? \+\d+(?:,(\d+))? @@", diff, re.M):
        start, old, new = int(match.group(1)), int(match.group(2) or 1), int(match.group(3) or 1)
        if number < start or (old == 0 and number == start):
            break
        if old and number < start + old:
            return None
        offset += new - old
    return number + offset


def locate(row, files, since=None):
    """File and line that hold the row's old text: its recorded line, that line followed through
    the edits since the table's last commit, or else the one place in the design that holds it."""
    def holds(path, number):
        lines = open(path).read().split("\n") if os.path.exists(path) else []
        return number is not None and 0 < number <= len(lines) and lines[number - 1].strip() == row["old"]

    number = int(row["line"])
    if holds(row["file"], number):
        return row["file"], number
    moved = shifted(row["file"], number, since) if since else None
    if holds(row["file"], moved):
        return row["file"], moved
    places = [(path, index) for path in files
              for index, text in enumerate(open(path).read().split("\n"), 1) if text.strip() == row["old"]]
    if len(places) > 1:
        raise SystemExit(f"{row['id']}: its text is in {len(places)} places, set its file and line by hand: "
                         + ", ".join(f"{path}:{index}" for path, index in places[:8]))
    return places[0] if places else None


def design_files(rtl_list):
    return [line.strip() for line in open(rtl_list) if line.strip().startswith("rtl/")]


def table_commit(table):
    return subprocess.run(["git", "log", "-1", "--format=%H", "--", table], stdout=subprocess.PIPE,
                          text=True).stdout.strip() or None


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


def read_units(path):
    """Unit name to its RTL files and its test."""
    units = {}
    for line in open(path):
        words = line.split("#", 1)[0].split()
        if words:
            units[words[0]] = (words[1].split(","), words[2])
    return units


def draw(args):
    units = read_units(args.units)
    entries = read_table(args.table) if os.path.exists(args.table) else [
        "# Deliberate test bugs: one-line faults applied to a copy of the RTL, never to the product."]
    rows = [entry for entry in entries if isinstance(entry, dict)]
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
            entries.append({"id": f"M{next_id:02d}", "unit": unit, "file": path, "line": number,
                         "class": kind, "operator": name, "old": text.strip(), "new": mutated.strip(),
                         "test": units[unit][1]})
            next_id += 1
            wanted -= 1
    write_table(args.table, entries)
    print(f"{sum(isinstance(entry, dict) for entry in entries)} rows in {args.table}")
    return 0


def run(args):
    rows = table_rows(args.table)
    files = design_files(args.rtl_list)
    since = table_commit(args.table)
    enabled = set(args.units.split(",")) if args.units else None
    wanted = set(args.ids.split(",")) if args.ids else None
    tests = {}
    for line in open(args.tests):
        words = line.split("#", 1)[0].split()
        if words:
            tests[words[0]] = words[1:]
    def one(row):
        place = places[row["id"]]
        if place is None:
            return row, "line gone, the row must leave the table"
        copy = os.path.join(args.out, row["id"])
        shutil.rmtree(copy, ignore_errors=True)
        shutil.copytree("rtl", os.path.join(copy, "rtl"))
        os.symlink(os.path.abspath("dv"), os.path.join(copy, "dv"))
        target, number = os.path.join(copy, place[0]), place[1]
        lines = open(target).read().split("\n")
        lines[number - 1] = lines[number - 1].replace(row["old"], row["new"])
        open(target, "w").write("\n".join(lines))
        moved = "" if place == (row["file"], int(row["line"])) else f" (moved to {place[0]}:{number})"
        command = shlex.split(args.command) + tests[row["test"]] + ["+TEST=" + row["test"]]
        log, code, _ = run_capped(command, cwd=copy, timeout=args.timeout)
        open(copy + ".log", "w").write(log)
        if "TEST PASSED" in log and code == 0:
            return row, "SURVIVED" + moved
        # A failed check, a failed assertion or the cycle watchdog of the testbench is a kill;
        # a build error or a wall-clock time-out is not
        if "TEST FAILED" in log or (code != 0 and re.search(r"^\s*Time: \d+", log, re.M)):
            return row, "killed" + moved
        return row, "no verdict (build error, crash or time-out), see " + copy + ".log" + moved

    waived = {}
    if args.waived and os.path.exists(args.waived):
        for line in open(args.waived):
            words = line.split("#", 1)[0].split(None, 1)
            if words:
                waived[words[0]] = words[1].strip()
    equivalent = read_equivalent(args.equivalent) if args.equivalent else {}
    selected = [row for row in rows if (enabled is None or row["unit"] in enabled)
                and (wanted is None or row["id"] in wanted)]
    # Every row is placed before the first run starts, so a row whose text repeats stops them all
    places = {row["id"]: locate(row, files, since) for row in selected}
    killed = survived = excused = proved = 0
    failures = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, state in pool.map(one, selected):
            if state.startswith("killed"):
                killed += 1
            elif state.startswith("SURVIVED") and row["id"] in waived:
                state = "survived, waived: " + waived[row["id"]]
                excused += 1
            elif state.startswith("SURVIVED") and row["id"] in equivalent:
                state = "survived, proved equivalent by make mutant-equivalence: " + equivalent[row["id"]][1]
                proved += 1
            else:
                failures.append(row["id"])
                survived += state.startswith("SURVIVED")
            print(f"{row['id']} {row['unit']:8s} {row['operator']:18s} {state}", flush=True)
    print(f"mutants: {len(selected)} rows, {killed} killed, {excused} waived, {proved} proved equivalent, "
          f"{survived} survived, {len(failures) - survived} without verdict")
    print(f"{killed} passed, {len(failures)} failed")
    return 1 if failures else 0


def read_equivalent(path):
    """Mutant id, the registers it changes (comma separated), and the reason, per line."""
    equivalent = {}
    for line in open(path):
        words = line.split("#", 1)[0].split(None, 2)
        if words:
            equivalent[words[0]] = (words[1], words[2].strip())
    return equivalent


def prove(args):
    """Prove each listed survivor equal to the RTL at every signal but the registers it changes."""
    rows = {row["id"]: row for row in table_rows(args.table)}
    files = design_files(args.rtl_list)
    since = table_commit(args.table)
    os.makedirs(args.out, exist_ok=True)
    def one(mutant, register):
        place = locate(rows[mutant], files, since)
        if place is None:
            return mutant, "NOT PROVED, its line is gone"
        text = open(place[0]).read().split("\n")
        text[place[1] - 1] = text[place[1] - 1].replace(rows[mutant]["old"], rows[mutant]["new"])
        module = re.search(r"^module (\w+)", "\n".join(text), re.M).group(1)
        copy = os.path.join(args.out, mutant + ".sv")
        open(copy, "w").write(re.sub(r"^module " + module + r"\b", "module " + module + "_mutant",
                                     "\n".join(text), count=1, flags=re.M))
        open(os.path.join(args.out, mutant + ".blacklist"), "w").write(register.replace(",", "\n") + "\n")
        script = (f"read_slang {' '.join(files)} {copy} -DSYNTHESIS --top {module} --top {module}_mutant; "
                  f"proc; setattr -mod -unset top; flatten {module} {module}_mutant; "
                  f"opt_clean {module} {module}_mutant; async2sync; "
                  f"equiv_make -blacklist {args.out}/{mutant}.blacklist {module} {module}_mutant equiv; "
                  f"hierarchy -top equiv; equiv_simple -seq 3; equiv_induct -seq 3; equiv_status -assert")
        log, code, _ = run_capped(["yosys", "-q", "-p", script], cwd=".", timeout=args.timeout)
        open(os.path.join(args.out, mutant + ".log"), "w").write(log)
        return mutant, "proved equivalent" if code == 0 else "NOT PROVED, see " + args.out

    listed = {mutant: entry for mutant, entry in read_equivalent(args.equivalent).items()
              if not args.ids or mutant in args.ids.split(",")}
    failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs or len(listed) or 1) as pool:
        for mutant, state in pool.map(lambda item: one(item[0], item[1][0]), listed.items()):
            print(f"{mutant} {state}", flush=True)
            failed += state != "proved equivalent"
    return 1 if failed else 0


def relocate(args):
    """Point every row at the place that holds its text now, and name the rows whose text is gone."""
    entries = read_table(args.table)
    files = design_files(args.rtl_list)
    since = args.since or table_commit(args.table)
    owners = {path: (unit, test) for unit, (paths, test) in read_units(args.units).items() for path in paths}
    gone = []
    for row in [entry for entry in entries if isinstance(entry, dict)]:
        place = locate(row, files, since)
        if place is None:
            gone.append(row["id"])
        elif place != (row["file"], int(row["line"])):
            print(f"{row['id']} {row['file']}:{row['line']} moved to {place[0]}:{place[1]}")
            if place[0] != row["file"] and place[0] in owners:
                row["unit"], row["test"] = owners[place[0]]
            row["file"], row["line"] = place[0], str(place[1])
    write_table(args.table, entries)
    for mutant in gone:
        print(f"{mutant} its text is gone from the design, retire the row with its reason")
    return 1 if gone else 0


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
    run_parser.add_argument("--ids", default="", help="run only these rows, comma separated")
    run_parser.add_argument("--rtl-list", default="rtl/fel_l2.f")
    run_parser.add_argument("--waived", help="mutant id and the reason it may survive, per line")
    run_parser.add_argument("--equivalent", help="mutant id, registers and reason of a proved survivor")
    run_parser.add_argument("--out", required=True)
    run_parser.add_argument("--timeout", type=int, default=900)
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    prove_parser = sub.add_parser("prove")
    prove_parser.add_argument("--table", required=True)
    prove_parser.add_argument("--equivalent", required=True)
    prove_parser.add_argument("--rtl-list", required=True)
    prove_parser.add_argument("--out", required=True)
    prove_parser.add_argument("--timeout", type=int, default=1800)
    prove_parser.add_argument("--ids", default="", help="prove only these rows, comma separated")
    prove_parser.add_argument("--jobs", type=int, default=0, help="proofs side by side, all when 0")
    relocate_parser = sub.add_parser("relocate")
    relocate_parser.add_argument("--table", required=True)
    relocate_parser.add_argument("--units", required=True, help="unit, its files, its test per line")
    relocate_parser.add_argument("--rtl-list", default="rtl/fel_l2.f")
    relocate_parser.add_argument("--since", help="revision whose RTL the table's lines were drawn or last placed on (default: the table's last commit)")
    args = parser.parse_args()
    return {"draw": draw, "run": run, "prove": prove, "relocate": relocate}[args.step](args)


if __name__ == "__main__":
    sys.exit(main())
