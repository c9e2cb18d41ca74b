#!/usr/bin/env python3
"""Core time (user + system) per make target from a .ci/time_shell log: top-level recipes
by target, and each mutant copy's build; prints minutes."""
import collections
import re
import sys

top = collections.OrderedDict((k, [0.0, 0.0]) for k in (
    "lint", "elab", "bench default", "bench reduced", "bench mixed_a", "bench mixed_b",
    "unit benches", "test runs", "mutants", "formal", "coverage report", "other"))
copies = collections.defaultdict(float)


def target(recipe):
    if recipe.startswith("verilator --lint-only") or recipe.startswith("slang"):
        return "lint"
    if "syn/elab" in recipe:
        return "elab"
    # A bench build is told by its file lists: its -Mdir may lie past time_shell's cut
    m = re.search(r"-f rtl/stf_(\w+)\.f -f dv/dv_files\.f", recipe)
    if recipe.startswith("verilator") and m:
        return f"bench {m[1]}"
    if "-Mdir build/unit/" in recipe or re.search(r"dv/unit/\w+/tb_\w+\.(sv|cpp) ", recipe):
        return "unit benches"
    if "dv/run_tests.py" in recipe or recipe.startswith("rm -rf build/cov/dat"):
        return "test runs"
    if "run_mutants.py" in recipe:
        return "mutants"
    if "run_formal.py" in recipe:
        return "formal"
    if "cov_report.py" in recipe:
        return "coverage report"
    return "other"


for line in open(sys.argv[1]):
    f = line.rstrip("\n").split(" ", 5)
    if len(f) < 6 or not re.match(r"[\d.]+$", f[0]):
        continue
    wall, user, sys_s, level, cwd, recipe = float(f[0]), float(f[1]), float(f[2]), int(f[3]), f[4], f[5]
    core = user + sys_s
    if level == 1:
        t = top.setdefault(target(recipe), [0.0, 0.0])
        t[0] += core
        t[1] = max(t[1], wall)
    m = re.search(r"/mutants/(m\d+)/src$", cwd)
    if m and level == 2 and recipe.startswith("verilator"):
        copies[m[1]] += core

print(f"{'target':18s} {'core min':>9s} {'longest recipe, min':>20s}")
total = 0.0
for name, (core, wall) in top.items():
    total += core
    print(f"{name:18s} {core / 60:9.1f} {wall / 60:20.1f}")
print(f"{'total':18s} {total / 60:9.1f}")
benches = sum(c for name, (c, _) in top.items() if name.startswith("bench "))
print(f"bench builds (the bench lines above): {benches / 60:.1f} core min")
if copies:
    builds = sum(copies.values())
    print(f"mutant copies: {len(copies)} builds, {builds / 60:.1f} core min "
          f"({builds / 60 / len(copies):.2f} each); the rest of mutants is runs and eqy")
    for mid in sorted(copies):
        print(f"  {mid} build {copies[mid] / 60:.2f}")
