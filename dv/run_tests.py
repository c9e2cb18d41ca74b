#!/usr/bin/env python3
"""Run the tests of dv/tests/tests.list in parallel and print one summary line.
A test passes only with exit code 0, its 'TEST PASS' line, and no error or
assertion message; a time-out or a missing binary is a failure. A known row is a
known failure only when the run fails with its listed first error."""
import argparse
import concurrent.futures as cf
import os
import re
import subprocess
import sys
import time

ap = argparse.ArgumentParser()
ap.add_argument("--list", required=True)
ap.add_argument("--build-dir", default="build")
ap.add_argument("--jobs", type=int, default=os.cpu_count())
ap.add_argument("--timeout", type=int, default=900)
ap.add_argument("--only", default="", help="regex on '<build> <test>'")
ap.add_argument("--coverage-dir", default="", help="write each run's coverage data here")
ap.add_argument("--soak", type=int, default=0,
                help="run this many fresh soak seeds per build instead of the list")
ap.add_argument("--soak-builds", default="default reduced mixed_a mixed_b")
ap.add_argument("--soak-base", type=int, default=None,
                help="first fresh seed (default: from the date)")
args = ap.parse_args()

# <build> <test> <seed> pass [plusargs], or <build> <test> <seed> known "<first error>"
# [plusargs]: the quoted text is part of the run's first error line
row = re.compile(r'(\S+)\s+(\S+)\s+(\d+)\s+(pass|known)(?:\s+"([^"]*)")?'
                 r'((?:\s+[^\s"#]+)*)\s*(#.*)?')
tests = []
with open(args.list) as f:
    for n, line in enumerate(f, 1):
        if not line.split("#", 1)[0].strip():
            continue
        m = row.fullmatch(line.strip())
        if not m:
            sys.exit(f"{args.list}:{n}: expected '<build> <test> <seed> pass [plusargs]' or "
                     f"'<build> <test> <seed> known \"<first error>\" [plusargs]'")
        build, test, seed, expect, text, extra = m.groups()[:6]
        if expect == "known" and not text:
            sys.exit(f"{args.list}:{n}: a known row names its expected first error in quotes")
        if expect == "pass" and text is not None:
            sys.exit(f"{args.list}:{n}: quoted text on a pass row")
        if args.only and not re.search(args.only, f"{build} {test}"):
            continue
        tests.append((build, test, int(seed), expect, text, extra.split()))

if args.soak:
    # Fresh seeds: the listed soak seeds are skipped; each build takes the plusargs of its
    # first listed soak line (shorter cycles on the small builds)
    listed = {t[2] for t in tests if t[1] == "soak"}
    extra = {}
    for t in tests:
        if t[1] == "soak":
            extra.setdefault(t[0], t[5])
    base = args.soak_base if args.soak_base is not None else \
        int(time.strftime("%y%m%d")) % 10000 * 100 + 1000
    seeds = []
    s = base
    while len(seeds) < args.soak:
        if s not in listed:
            seeds.append(s)
        s += 1
    print(f"soak: seeds {seeds[0]} ... {seeds[-1]} (base {base}) on {args.soak_builds}", flush=True)
    # seed by seed across the builds, so that a run cut short has covered every build
    tests = [(b, "soak", seed, "pass", None, extra.get(b, [])) for seed in seeds
             for b in args.soak_builds.split()]

# a test run twice with other plusargs gets its own log and coverage file
runs = {}
for i, t in enumerate(tests):
    n = runs.get(t[:3], 0)
    runs[t[:3]] = n + 1
    tests[i] = t + (f"_{n}" if n else "",)

logdir = os.path.join(args.build_dir, "logs")
os.makedirs(logdir, exist_ok=True)
bad_line = re.compile(r"%Error|Assertion failed|TEST FAIL|%Fatal")
# The first error line of a run: its first line that is a bench error (ERROR @, ASSERT,
# a unit bench's FAIL), a simulator error or assertion (%Error, %Fatal, Assertion
# failed) or a TEST FAIL verdict
first_error = re.compile(r"^ERROR @|^ASSERT |^(\d+: )?FAIL |%Error|%Fatal|Assertion failed|"
                         r"TEST FAIL")


def run(t):
    build, test, seed, expect, text, extra, tag = t
    if build == "unit":
        # <unit> runs the testbench's default test, <unit>:<test> a named one
        unit, _, utest = test.partition(":")
        cmd = [os.path.join(args.build_dir, "unit", unit, "Vtb"), f"+seed={seed}"]
        name = f"tb_{unit}"
        if utest:
            cmd.append(f"+TEST={utest}")
            name = f"tb_{unit} {utest}"
    else:
        cmd = [os.path.join(args.build_dir, "dv", build, "Vtb_top"), f"+TEST={test}",
               f"+SEED={seed}"]
        name = test
    cmd += ["+verilator+rand+reset+2", f"+verilator+seed+{seed}"] + extra
    # a bench with coverage writes its data at the end; without a folder it goes nowhere
    if args.coverage_dir:
        cmd.append(f"+verilator+coverage+file+{args.coverage_dir}/{build}_{test.replace(':', '_')}_{seed}{tag}.dat")
    else:
        cmd.append("+verilator+coverage+file+/dev/null")
    log = os.path.join(logdir, f"{build}_{test.replace(':', '_')}_{seed}{tag}.log")
    start = time.time()
    # as_listed: the run failed as its known row says (exit status from the simulator, not
    # a signal, and the expected text in its first error line)
    as_listed = False
    try:
        with open(log, "w") as lf:
            rc = subprocess.run(cmd, stdout=lf, stderr=subprocess.STDOUT,
                                timeout=args.timeout).returncode
        out = open(log, errors="replace").read()
        ok = rc == 0 and f"TEST PASS {name}" in out and not bad_line.search(out)
        first = next((l for l in out.splitlines() if first_error.search(l)), None)
        why = "" if ok else (next((l for l in out.splitlines() if bad_line.search(l)),
                                  f"exit {rc}, no 'TEST PASS {name}' line"))
        if not ok and expect == "known":
            as_listed = rc > 0 and first is not None and text in first
            if as_listed:
                why = first
            else:
                end = f"exit {rc}" if rc >= 0 else f"killed by signal {-rc}"
                seen = f"{end}, first error line: {first}" if first else f"{end}, no error line"
                why = f"expected first error '{text}', seen {seen.strip()[:200]}"
    except FileNotFoundError:
        ok, why = False, f"missing binary {cmd[0]}"
    except subprocess.TimeoutExpired:
        ok, why = False, f"wall-clock time-out after {args.timeout} s"
        if expect == "known":
            why = f"expected first error '{text}', seen a {why}"
    return t, ok, as_listed, why.strip()[:300], time.time() - start, log


passed = failed = known_fail = known_pass = 0
with cf.ThreadPoolExecutor(max_workers=args.jobs) as ex:
    for (build, test, seed, expect, *_), ok, as_listed, why, secs, log in ex.map(run, tests):
        if ok and expect == "pass":
            passed += 1
            state = "PASS"
        elif ok:
            known_pass += 1
            state = "PASS (listed as known issue: update the list)"
        elif as_listed:
            known_fail += 1
            state = f"KNOWN FAIL ({why})"
        else:
            failed += 1
            state = f"FAIL ({why}) log {log}"
        print(f"{build:8s} {test:22s} seed {seed:<6d} {secs:6.1f}s  {state}", flush=True)

print(f"known issues: {known_fail} failing as listed, {known_pass} now passing")
print(f"{passed + known_pass} passed, {failed} failed")
sys.exit(1 if failed or not tests else 0)
