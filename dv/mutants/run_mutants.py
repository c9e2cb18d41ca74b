#!/usr/bin/env python3
"""make mutants: plant each one-line fault of dv/mutants/mutants.tsv in a copy of the
tree, build the copy's binary of the mutant's test, and run that test on it.

A mutant is killed when its test fails on the copy: an error or assertion message, a
missing 'TEST PASS' line, a non-zero exit or the test bench's cycle watchdog. The same
test must also pass on the unmutated tree's binary. A build error, a wall-clock
time-out, an old text that is not in the file, or a test that does not pass without the
fault is an error of the run, never a kill. A mutant with verdict 'eqy' is not
simulated: the eqy script named in its reason (dv/mutants/eqy/) must prove the unmutated
tree (gold) and the copy (gate) equivalent; @GOLD_F:<build>@ and @GATE_F:<build>@ in the
script stand for the two trees' file lists of that build (synthesis view). A mutant with
verdict 'waive' (at most two, each with its reason) is applied to its copy but not built
or run (--run-waived runs it, and then fails if it is killed). Exit status 1 on any
error, any survivor not proved or waived, or more than two waivers.
"""
import argparse
import concurrent.futures as cf
import os
import re
import shutil
import subprocess
import sys
import tempfile
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.normpath(os.path.join(HERE, "..", ".."))
COPY = ["Makefile", "rtl", "dv", "sw", "lint"]
MAX_WAIVED = 2

ap = argparse.ArgumentParser()
ap.add_argument("--table", default=os.path.join(HERE, "mutants.tsv"))
ap.add_argument("--build-dir", default="build", help="the unmutated tree's build folder")
ap.add_argument("--jobs", type=int, default=3, help="mutants built and run at once")
ap.add_argument("--build-jobs", type=int, default=3, help="C++ jobs per mutant build")
ap.add_argument("--groups", type=int, default=8,
                help="groups a copy's generated files are joined into (0: each alone)")
ap.add_argument("--timeout", type=int, default=1200, help="wall-clock limit of one test run")
ap.add_argument("--only", default="", help="regex on the mutant id")
ap.add_argument("--run-waived", action="store_true", help="build and run the waived ones too")
args = ap.parse_args()
out_dir = os.path.join(args.build_dir, "mutants")


def read_table(path):
    rows, ids = [], set()
    with open(path) as f:
        header = None
        for n, line in enumerate(f, 1):
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.rstrip("\n").split("\t")
            if header is None:
                header = fields
                continue
            if len(fields) != len(header):
                sys.exit(f"{path}:{n}: {len(fields)} fields, header has {len(header)}")
            row = dict(zip(header, fields))
            if row["verdict"] not in ("kill", "eqy", "waive"):
                sys.exit(f"{path}:{n}: verdict must be kill, eqy or waive")
            if row["verdict"] != "kill" and not row["reason"].strip():
                sys.exit(f"{path}:{n}: verdict {row['verdict']} needs a reason")
            if len(row["test"].split()) != 3:
                sys.exit(f"{path}:{n}: test must be '<build> <test> <seed>'")
            if row["id"] in ids:
                sys.exit(f"{path}:{n}: id {row['id']} twice")
            ids.add(row["id"])
            row["n"] = n
            rows.append(row)
    return rows


def listed_pass(test):
    """The mutant's test must be one that make test runs and expects to pass."""
    build, name, seed = test.split()
    with open(os.path.join(ROOT, "dv", "tests", "tests.list")) as f:
        for line in f:
            fields = line.split("#", 1)[0].split()
            if fields[:4] == [build, name, seed, "pass"]:
                return True
    return False


def binary(test):
    build, name, _ = test.split()
    if build == "unit":
        return os.path.join("unit", name.partition(":")[0], "Vtb")
    return os.path.join("dv", build, "Vtb_top")


def run_test(test, build_dir, tag):
    """Run one test through dv/run_tests.py; ('pass'|'fail'|'error', its line)."""
    with tempfile.NamedTemporaryFile("w", suffix=".list", delete=False) as f:
        f.write(f"{test} pass\n")
        lst = f.name
    try:
        res = subprocess.run([sys.executable, os.path.join(ROOT, "dv", "run_tests.py"),
                              "--list", lst, "--build-dir", build_dir, "--jobs", "1",
                              "--timeout", str(args.timeout)],
                             capture_output=True, text=True)
    finally:
        os.unlink(lst)
    line = next((l for l in res.stdout.splitlines() if " seed " in l), "")
    if re.search(r"\bPASS$", line) and res.returncode == 0:
        return "pass", line
    if "FAIL (" in line and not re.search(r"wall-clock time-out|missing binary", line):
        return "fail", line
    return "error", f"{tag}: {line or res.stdout[-300:] + res.stderr[-300:]}"


def apply(row, src_root, dst_root):
    """Copy the tree and replace the row's old text by its new text on one line."""
    path, _, want = row["line"].rpartition(":")
    os.makedirs(dst_root)
    for item in COPY:
        s, d = os.path.join(src_root, item), os.path.join(dst_root, item)
        if os.path.isdir(s):
            shutil.copytree(s, d)
        else:
            shutil.copy2(s, d)
    lines = open(os.path.join(src_root, path)).read().split("\n")
    hits = [i for i, l in enumerate(lines) if l.strip() == row["old"].strip()]
    if not hits:
        raise RuntimeError(f"old text not found in {path}: {row['old']}")
    i = min(hits, key=lambda h: abs(h + 1 - int(want)))
    indent = lines[i][:len(lines[i]) - len(lines[i].lstrip())]
    lines[i] = indent + row["new"].strip()
    with open(os.path.join(dst_root, path), "w") as f:
        f.write("\n".join(lines))
    return f"{path}:{i + 1}"


def flat_list(root, flist):
    """A file list with its nested lists expanded and every path made absolute."""
    out = []
    for line in open(os.path.join(root, flist)):
        line = line.split("//", 1)[0].strip()
        if line.startswith("-f "):
            out += flat_list(root, line[3:].strip())
        elif line.startswith("+"):
            out.append(line)
        elif line:
            out.append(os.path.join(root, line))
    return out


def prove(row):
    """Run the row's eqy script on the unmutated tree and the mutant's copy."""
    named = re.search(r"dv/mutants/(eqy/[\w.-]+?\.eqy)", row["reason"])
    script = os.path.join(HERE, named.group(1)) if named else "(none)"
    if not os.path.isfile(script):
        return row, "error", f"no eqy script named in the reason: {script}", 0.0
    work = os.path.abspath(os.path.join(out_dir, row["id"]))
    shutil.rmtree(work, ignore_errors=True)
    start = time.time()
    try:
        where = apply(row, ROOT, os.path.join(work, "src"))
    except (RuntimeError, OSError) as e:
        return row, "error", str(e), 0.0

    def flist(match):
        tree, build = match.group(1), match.group(2)
        root = ROOT if tree == "GOLD" else os.path.join(work, "src")
        path = os.path.join(work, f"{tree.lower()}_{build}.f")
        with open(path, "w") as f:
            f.write("\n".join(flat_list(root, f"rtl/stf_{build}.f") +
                              flat_list(ROOT, "syn/stf_syn.f")) + "\n")
        return path

    text = re.sub(r"@(GOLD|GATE)_F:(\w+)@", flist, open(script).read())
    with open(os.path.join(work, "proof.eqy"), "w") as f:
        f.write(text)
    with open(os.path.join(work, "eqy.log"), "w") as lf:
        rc = subprocess.run(["eqy", "-f", "-j", str(args.build_jobs), "-d",
                             os.path.join(work, "eqy"), os.path.join(work, "proof.eqy")],
                            cwd=work, stdout=lf, stderr=subprocess.STDOUT).returncode
    log = open(os.path.join(work, "eqy.log")).read()
    if rc == 0 and "Successfully proved designs equivalent" in log:
        return row, "proved", f"{where}: eqy proved {os.path.basename(script)}", time.time() - start
    return row, "survived", f"{where}: eqy did not prove it (rc {rc}), log {work}/eqy.log", time.time() - start


def mutant(row):
    mid, test = row["id"], row["test"]
    work = os.path.abspath(os.path.join(out_dir, mid))
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    start = time.time()
    log = os.path.join(work, "build.log")
    try:
        where = apply(row, ROOT, os.path.join(work, "src"))
    except (RuntimeError, OSError) as e:
        return row, "error", str(e), 0.0
    if row["verdict"] == "waive" and not args.run_waived:
        return row, "waived", f"{where}: not run: {row['reason']}", time.time() - start
    target = os.path.join("build", binary(test))
    # Copies are built plain at -O0: a top-level bench with coverage at -O1 takes over 25
    # minutes a copy. The copies share one compiler cache (Makefile); the generated files
    # are joined into --groups groups, so a copy compiles only the groups its fault
    # changes. Each compile loads the 127 MB precompiled header: file by file (0), the first
    # reduced copy took twice the core time it takes in 8 groups (a copy that reuses the
    # cache, the same); asked for 16, Verilator left them ungrouped.
    # Slow code at -Og: with the fast code's flags its precompiled header would be the same
    # cache entry, built twice at once and kept in one version only, so half the objects miss
    env = dict(os.environ)
    env.setdefault("CCACHE_DIR", os.path.join(os.path.abspath(args.build_dir), "ccache"))
    env.setdefault("CCACHE_BASEDIR", ROOT)
    with open(log, "w") as lf:
        rc = subprocess.run(["make", "-C", os.path.join(work, "src"), "B=build", "COPT=-O0",
                             "COPT_SLOW=-Og", "TB_COV=0", f"VGROUPS={args.groups}",
                             f"VJOBS={args.build_jobs}", target],
                            stdout=lf, stderr=subprocess.STDOUT, env=env).returncode
    if rc != 0:
        return row, "error", f"build of the mutant failed (not a kill), log {log}", time.time() - start
    state, line = run_test(test, os.path.join(work, "src", "build"), "mutant run")
    if state == "error":
        return row, "error", line, time.time() - start
    result = "killed" if state == "fail" else "survived"
    detail = line.split("FAIL (", 1)[-1].rstrip(")") if state == "fail" else ""
    if result == "survived" and row["verdict"] == "waive":
        result = "waived"
        detail = row["reason"]
    return row, result, f"{where}: {detail}", time.time() - start


def main():
    rows = [r for r in read_table(args.table) if re.search(args.only, r["id"])]
    if not rows:
        sys.exit("no mutants selected")
    errors = []
    for r in rows:
        if r["verdict"] == "kill" and not listed_pass(r["test"]):
            errors.append(f"{r['id']}: test '{r['test']}' is not a 'pass' test of tests.list")
    os.makedirs(out_dir, exist_ok=True)
    counts = {"killed": 0, "proved": 0, "waived": 0, "survived": 0, "error": 0}
    per_unit = {}
    # Each test also runs on the unmutated tree's binaries (those of make test), alongside
    # the mutant builds; a test that does not pass there makes its kills void
    tests = sorted({r["test"] for r in rows
                    if r["verdict"] == "kill" or (r["verdict"] == "waive" and args.run_waived)})
    with cf.ThreadPoolExecutor(max_workers=2) as plain, \
            cf.ThreadPoolExecutor(max_workers=args.jobs) as ex:
        unmutated = {t: plain.submit(run_test, t, args.build_dir, "unmutated run") for t in tests}

        def job(r):
            return prove(r) if r["verdict"] == "eqy" else mutant(r)

        # Top-level builds of the default build are the longest: start them first
        def cost(r):
            build = r["test"].split()[0]
            return 0 if build == "default" else 1 if build != "unit" else 2

        def builds(r):
            return r["verdict"] == "kill" or (r["verdict"] == "waive" and args.run_waived)

        # The first copy of each binary fills the cache alone; the other copies of that
        # binary start when it is done and compile only what their fault changes
        followers, leads, pending = {}, {}, set()
        for r in sorted(rows, key=cost):
            key = binary(r["test"]) if builds(r) else None
            if key in followers:
                followers[key].append(r)
                continue
            fut = ex.submit(job, r)
            pending.add(fut)
            if key:
                followers[key] = []
                leads[fut] = key
        while pending:
            done, pending = cf.wait(pending, return_when=cf.FIRST_COMPLETED)
            for fut in done:
                for r in followers.pop(leads.get(fut), []):
                    pending.add(ex.submit(job, r))
                row, result, detail, secs = fut.result()
                counts[result] += 1
                u = per_unit.setdefault(row["unit"], {"killed": 0, "other": 0})
                u["killed" if result == "killed" else "other"] += 1
                if result == "killed" and row["verdict"] == "waive":
                    errors.append(f"{row['id']}: killed but listed as {row['verdict']}")
                if result == "error":
                    errors.append(f"{row['id']}: {detail}")
                print(f"{row['id']:4s} {row['unit']:8s} {row['class']:7s} {row['test']:34s} "
                      f"{secs:6.0f}s  {result.upper():8s} {detail[:150]}", flush=True)
        for test, fut in unmutated.items():
            state, line = fut.result()
            if state != "pass":
                errors.append(f"test '{test}' does not pass without a fault: {line}")
    # The copies' share of cached objects: low when a copy rebuilds what it should reuse
    cache = os.environ.get("CCACHE_DIR", os.path.join(os.path.abspath(args.build_dir), "ccache"))
    if shutil.which("ccache") and os.path.isdir(cache):
        stats = subprocess.run(["ccache", "-s"], capture_output=True, text=True,
                               env=dict(os.environ, CCACHE_DIR=cache)).stdout
        hits = next((l.strip() for l in stats.splitlines() if l.strip().startswith("Hits:")), "")
        print(f"compiler cache {cache}: {hits or 'no statistics'}")
    if counts["waived"] > MAX_WAIVED:
        errors.append(f"{counts['waived']} mutants waived, at most {MAX_WAIVED} allowed")
    print("per unit (killed / not killed): " +
          ", ".join(f"{u} {c['killed']}/{c['other']}" for u, c in sorted(per_unit.items())))
    print(f"mutants: {len(rows)}: {counts['killed']} killed, {counts['proved']} proved "
          f"equivalent, {counts['waived']} waived, {counts['survived']} survived, "
          f"{counts['error']} errors")
    for e in errors:
        print(f"ERROR {e}")
    sys.exit(1 if errors or counts["survived"] or counts["error"] else 0)


if __name__ == "__main__":
    main()
