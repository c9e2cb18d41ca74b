#!/usr/bin/env python3
"""Merge the runs' coverage data per build and in total, print line and branch coverage
of rtl/ per unit and the cover points; exit 1 under target or with a point never hit."""
import argparse
import collections
import glob
import os
import re
import subprocess
import sys

LINE_TARGET = 90.0
BRANCH_TARGET = 90.0

ap = argparse.ArgumentParser()
ap.add_argument("--dat-dir", required=True)
ap.add_argument("--out", required=True)
ap.add_argument("--exclusions", required=True)
ap.add_argument("--cover-src", required=True, help="file declaring the cover points")
ap.add_argument("--builds", nargs="+", required=True)
ap.add_argument("--known-unhit", required=True,
                help="cover points listed in the known issues as not yet hit: <point> <reason>")
args = ap.parse_args()


def fail(msg):
    sys.exit(f"coverage: {msg}")


def read_exclusions(path):
    """<file> "<code text of exactly one line>" <reason>: line numbers follow the code."""
    lines = collections.defaultdict(set)
    for n, raw in enumerate(open(path), 1):
        entry = raw.strip()
        if not entry or entry.startswith("#"):
            continue
        m = re.match(r'(\S+)\s+"(.+?)"\s+(\S.*)$', entry)
        if not m or not os.path.isfile(m[1]):
            fail(f"{path}:{n}: expected '<existing file> \"<code text>\" <reason>'")
        text = open(m[1]).read().split("\n")
        hits = [k for k, t in enumerate(text, 1) if t.strip() == m[2]]
        hits = hits or [k for k, t in enumerate(text, 1) if m[2] in t]
        if len(hits) != 1:
            fail(f"{path}:{n}: code text found on {len(hits)} lines of {m[1]}, expected 1")
        lines[m[1]].add(hits[0])
    return lines


def excluded(excl, f, line):
    return line in excl.get(f, ())


def merge(dats, name):
    dat = os.path.join(args.out, f"{name}.dat")
    info = os.path.join(args.out, f"{name}.info")
    subprocess.run(["verilator_coverage", "-write", dat, *dats], check=True,
                   stdout=subprocess.DEVNULL)
    subprocess.run(["verilator_coverage", "-write-info", info, dat], check=True,
                   stdout=subprocess.DEVNULL)
    return dat, info


def points(dat):
    for n, raw in enumerate(open(dat), 1):
        if raw.startswith("#"):
            continue
        if not raw.startswith("C '"):
            fail(f"{dat}:{n}: not a coverage point")
        body, count = raw.rstrip("\n").rsplit("' ", 1)
        yield dict(kv.split("\x02", 1) for kv in body[3:].split("\x01") if kv), int(count)


def unit(f):
    return os.path.splitext(os.path.basename(f))[0]


def figures(dat, info, excl):
    """Per unit: [lines hit, lines, branches hit, branches]."""
    per = collections.defaultdict(lambda: [0, 0, 0, 0])
    src = None
    for raw in open(info):
        if raw.startswith("SF:"):
            src = os.path.relpath(raw[3:].strip())
        elif raw.startswith("DA:") and src.startswith("rtl/"):
            line, count = (int(x) for x in raw[3:].split(",")[:2])
            if not excluded(excl, src, line):
                per[unit(src)][0] += count > 0
                per[unit(src)][1] += 1
    # Branches: if/else and ?: arms, and case items; one per source arm, hit in any instance
    arms = {}
    for kv, count in points(dat):
        f = kv["f"]
        if not f.startswith("rtl/") or excluded(excl, f, int(kv["l"])):
            continue
        if kv["t"] == "branch" or (kv["t"] == "line" and kv["o"] == "case"):
            key = (f, kv["l"], kv["n"], kv["o"])
            arms[key] = arms.get(key, 0) + count
    for (f, *_), count in arms.items():
        per[unit(f)][2] += count > 0
        per[unit(f)][3] += 1
    return per


def pct(hit, total):
    return 100.0 * hit / total if total else 0.0


def show(name, per):
    tot = [sum(v[i] for v in per.values()) for i in range(4)]
    print(f"{name}: line {pct(tot[0], tot[1]):5.1f}% ({tot[0]}/{tot[1]})  "
          f"branch {pct(tot[2], tot[3]):5.1f}% ({tot[2]}/{tot[3]})")
    return pct(tot[0], tot[1]), pct(tot[2], tot[3]), tot


excl = read_exclusions(args.exclusions)
dats = sorted(glob.glob(os.path.join(args.dat_dir, "*.dat")))
if not dats:
    fail(f"no coverage data in {args.dat_dir}")
os.makedirs(args.out, exist_ok=True)

by_build = {b: [d for d in dats if os.path.basename(d).startswith(b + "_")] for b in args.builds}
stray = set(dats) - {d for v in by_build.values() for d in v}
if stray:
    fail(f"coverage data of no known build: {sorted(stray)}")

for b in args.builds:
    if not by_build[b]:
        fail(f"no coverage data of build {b}")
    dat, info = merge(by_build[b], b)
    show(f"build {b:8s} ({len(by_build[b])} runs)", figures(dat, info, excl))

dat, info = merge(dats, "merged")
per = figures(dat, info, excl)
subprocess.run(["verilator_coverage", "-annotate", os.path.join(args.out, "annotated"), dat],
               check=True, stdout=subprocess.DEVNULL)
print(f"{'unit':16s} {'line %':>7s} {'lines':>11s} {'branch %':>9s} {'branches':>11s}")
for u in sorted(per):
    lh, lt, bh, bt = per[u]
    print(f"{u:16s} {pct(lh, lt):7.1f} {lh:5d}/{lt:<5d} {pct(bh, bt):9.1f} {bh:5d}/{bt:<5d}")
line_pct, branch_pct, _ = show(f"merged ({len(dats)} runs)", per)

# Cover points: every point declared in the cover module must be in the data and hit
declared = re.findall(r"^\s*(c_\w+)\s*:\s*cover\s+property", open(args.cover_src).read(), re.M)
counts = collections.Counter()
for kv, count in points(dat):
    if kv["t"] == "user" and kv["f"] == args.cover_src:
        counts[kv["o"]] += count
missing = [c for c in declared if c not in counts]
never = [c for c in declared if counts.get(c, 0) == 0 and c not in missing]
# A point listed as not yet hit (with its known issue) is reported, as a known test failure
# is, without failing the report; every other point must be hit
known = {}
for line in open(args.known_unhit):
    if line.strip() and not line.startswith("#"):
        name, _, why = line.strip().partition(" ")
        if name not in declared or not why:
            fail(f"{args.known_unhit}: unparsed or undeclared point: {line.strip()}")
        known[name] = why
unhit = [c for c in never if c not in known]
print(f"cover points: {len(declared) - len(missing) - len(never)} of {len(declared)} hit")
for c in never:
    print(f"  never hit: {c}" + (f" (known: {known[c]})" if c in known else ""))
for c in known:
    if c not in never:
        print(f"  listed as not yet hit, now hit: {c}")
for c in missing:
    print(f"  not in the data: {c}")

ok = True
if not declared:
    print("FAIL: no cover points found in", args.cover_src)
    ok = False
if line_pct < LINE_TARGET:
    print(f"FAIL: line coverage {line_pct:.1f}% < {LINE_TARGET}%")
    ok = False
if branch_pct < BRANCH_TARGET:
    print(f"FAIL: branch coverage {branch_pct:.1f}% < {BRANCH_TARGET}%")
    ok = False
if unhit or missing:
    print(f"FAIL: {len(unhit) + len(missing)} cover points not hit")
    ok = False
print("coverage PASS" if ok else "coverage FAIL")
sys.exit(0 if ok else 1)
