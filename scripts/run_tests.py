#!/usr/bin/env python3
"""Run the self-checking tests of a test list and summarize them."""
import argparse
import concurrent.futures
import os
import shlex
import sys
import time

from run_capped import run_capped


def read_rows(path):
    rows = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            words = line.split("#", 1)[0].split()
            if words:
                rows.append((number, words))
    return rows


def read_known(path):
    known = {}
    if path and os.path.exists(path):
        for _, words in read_rows(path):
            known[words[0]] = " ".join(words[1:])
    return known


def run_one(job, out_dir, timeout):
    label, command, marker = job
    log_path = os.path.join(out_dir, label + ".log")
    started = time.time()
    text, code, _ = run_capped(command, timeout=timeout)
    with open(log_path, "w") as handle:
        handle.write(" ".join(shlex.quote(word) for word in command) + "\n" + text)
    passed = code == 0 and ("TEST PASSED " + marker) in text and "TEST FAILED" not in text
    figures = [line for line in text.splitlines() if line.startswith("MEASURED")]
    return label, passed, time.time() - started, log_path, figures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top-list", help="name seed plusargs.. per line")
    parser.add_argument("--top-command", help="simulator command for the top-level testbench")
    parser.add_argument("--unit-list", help="name top file-list seed per line")
    parser.add_argument("--unit-command", help="simulator command prefix for unit testbenches")
    parser.add_argument("--known", help="known issues: test label and reason per line")
    parser.add_argument("--simulator", help="also take known issues labelled SIMULATOR:label")
    parser.add_argument("--out", required=True)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=1800)
    args = parser.parse_args()

    os.makedirs(args.out, exist_ok=True)
    jobs = []
    if args.top_list:
        prefix = shlex.split(args.top_command)
        for _, words in read_rows(args.top_list):
            name, seed, extra = words[0], words[1], words[2:]
            command = prefix + ["--seed", seed, "+TEST=" + name, "+SEED=" + seed] + extra
            jobs.append((name + "_" + seed, command, name))
    unit_jobs = []
    if args.unit_list:
        prefix = shlex.split(args.unit_command)
        for _, words in read_rows(args.unit_list):
            name, top, file_list, seed = words[0], words[1], words[2], words[3]
            command = prefix + ["-f", file_list, "--top", top, "--seed", seed, "+SEED=" + seed]
            # A second run of a unit on another seed is named unit.label and passes on the unit's marker
            unit_jobs.append(("unit_" + name, command, name.split(".")[0]))

    # The first top-level test goes ahead of the unit tests, so a simulator that builds once per
    # file list starts its longest build first
    jobs = jobs[:1] + unit_jobs + jobs[1:]
    if not jobs:
        print("no test in the lists")
        return 1

    known = read_known(args.known)
    if args.simulator:
        tag = args.simulator + ":"
        known.update({label[len(tag):]: reason for label, reason in known.items() if label.startswith(tag)})
    failed = passed = known_failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = pool.map(lambda job: run_one(job, args.out, args.timeout), jobs)
        for label, ok, seconds, log_path, figures in results:
            if ok:
                passed += 1
                state = "PASS" if label not in known else "PASS (listed as a known issue)"
            elif label in known:
                known_failed += 1
                state = "KNOWN ISSUE: " + known[label]
            else:
                failed += 1
                state = "FAIL, see " + log_path
            print(f"{label:40s} {seconds:7.1f} s  {state}")
            for line in figures:
                print("    " + line)
    print(f"known issues still failing: {known_failed}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
