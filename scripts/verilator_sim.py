#!/usr/bin/env python3
"""Build a testbench with Verilator once per file list, then run it with the test's plusargs."""
import argparse
import fcntl
import hashlib
import os
import shlex
import subprocess
import sys


def split_command(words):
    """Take the simulator-style words that run_tests.py appends: -f, --top, --seed and +plusargs."""
    lists, top, seed, plusargs = [], None, "1", []
    index = 0
    while index < len(words):
        word = words[index]
        if word == "-f":
            lists.append(words[index + 1])
            index += 2
        elif word == "--top":
            top = words[index + 1]
            index += 2
        elif word == "--seed":
            seed = words[index + 1]
            index += 2
        elif word.startswith("+"):
            plusargs.append(word)
            index += 1
        else:
            sys.exit("verilator_sim: unexpected argument " + word)
    if top is None or not lists:
        sys.exit("verilator_sim: a top module and at least one file list are needed")
    return lists, top, seed, plusargs


def build(build_root, lists, top, flags, jobs):
    key = hashlib.sha1(" ".join(lists + [top] + flags).encode()).hexdigest()[:10]
    folder = os.path.join(build_root, top + "_" + key)
    os.makedirs(folder, exist_ok=True)
    binary = os.path.join(folder, "sim")
    command = ["verilator", "--binary", "-j", str(jobs), "--top-module", top, "--Mdir", folder,
               "-o", "sim"] + flags
    for file_list in lists:
        command += ["-f", file_list]

    # Parallel tests of one list share a build. The first takes the lock and builds, the others
    # wait, and Verilator itself skips the work when no source has changed.
    with open(os.path.join(folder, "lock"), "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        with open(os.path.join(folder, "command"), "w") as handle:
            handle.write(" ".join(shlex.quote(word) for word in command) + "\n")
        built_before = os.path.getmtime(binary) if os.path.exists(binary) else None
        result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT)
        built_now = os.path.getmtime(binary) if os.path.exists(binary) else None
        if result.returncode != 0 or built_now != built_before:
            with open(os.path.join(folder, "build.log"), "wb") as handle:
                handle.write(result.stdout)
        if result.returncode != 0 or not os.path.exists(binary):
            text = result.stdout.decode(errors="replace")
            errors = [line for line in text.splitlines() if line.startswith("%Error")]
            print("\n".join(errors[:20] or text.splitlines()[-20:]))
            sys.exit("verilator_sim: build failed, see " + os.path.join(folder, "build.log"))
    return binary


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True, help="folder of the cached builds")
    parser.add_argument("--flags", default="", help="Verilator options of the build")
    parser.add_argument("--coverage", help="folder for the coverage data of each run")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    args, rest = parser.parse_known_args()
    lists, top, seed, plusargs = split_command(rest)

    flags = shlex.split(args.flags)
    if args.coverage:
        flags += ["--coverage-line", "--coverage-user"]
    binary = build(os.path.abspath(args.build), lists, top, flags, args.jobs)

    run = [binary, "+verilator+seed+" + seed, "+verilator+rand+reset+2"] + plusargs
    if args.coverage:
        os.makedirs(args.coverage, exist_ok=True)
        test = next((word[6:] for word in plusargs if word.startswith("+TEST=")), top)
        run.append("+verilator+coverage+file+" + os.path.join(args.coverage, f"{test}_{seed}.dat"))
    sys.stdout.flush()
    return subprocess.run(run).returncode


if __name__ == "__main__":
    sys.exit(main())
