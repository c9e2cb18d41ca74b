#!/usr/bin/env python3
# make formal: runs every SymbiYosys task and the Verilator runs of the same harnesses,
# prints one line per property and fails unless every expected result is met.
import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
# The harnesses' C++ at -O0: compile and run of the qm harness 62 ... 70 s, against 87 s
# at -Os and 127 s at -O1 (its 200,000 cycles run in 21 s, 3 s and 2 s)
VERILATOR_FLAGS = ["--binary", "--assert", "--timing", "-Wno-fatal", "--x-assign", "unique",
                   "--x-initial", "unique", "-MAKEFLAGS", "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0",
                   "--build-jobs", "2"]

FCM_PROVE = "formal/fcm/fl_prove.sby"
FCM_BMC = "formal/fcm/fl_bmc.sby"
RC_SBY = "formal/rc/rc_prove.sby"
QM_SBY = "formal/qm/qm_bmc.sby"
SCH_SBY = "formal/sch/sch_prove.sby"

# (name, sby file, task, kind, properties, expected: "pass" or the failing property);
# kind "bmc" and "cover" read their depth from the .sby file, "prove" its k
SBY_RUNS = [
    ("fl_prove", FCM_PROVE, "prove", "prove", None, "pass"),
    ("fl_owned_free", FCM_PROVE, "owned_free", "prove",
     ["p_fl_* (unit's own cells freed)"], "pass"),
    ("fl_stack", FCM_PROVE, "stack", "prove", ["p_fl_* (RAM stacks in use)"], "pass"),
    ("fl_cover", FCM_PROVE, "cover", "cover", None, "pass"),
    ("fl_stack_cover", FCM_PROVE, "stack_cover", "cover",
     ["c_fl_traffic (RAM stacks in use)", "c_fl_reuse (through a RAM stack)"], "pass"),
    ("fl_bmc32", FCM_BMC, "bmc", "bmc", ["p_fl_* but p_fl_inv_* (32 cells)"], "pass"),
    ("rc_prove", RC_SBY, "prove", "prove", None, "pass"),
    ("rc_cover", RC_SBY, "cover", "cover", None, "pass"),
    ("qm_order", QM_SBY, "order", "bmc", None, "pass"),
    ("qm_cover", QM_SBY, "cover", "cover", None, "pass"),
    ("sch_pause", SCH_SBY, "pause", "prove", ["p_sch_pause_bound", "p_sch_deq_ready"], "pass"),
    ("sch_progress", SCH_SBY, "progress", "bmc", ["p_sch_progress"], "pass"),
    ("sch_cover", SCH_SBY, "cover", "cover", None, "pass"),
]

UNIT_OF = {FCM_PROVE: "stf_fcm", FCM_BMC: "stf_fcm", RC_SBY: "stf_mcr_rc", QM_SBY: "stf_qm", SCH_SBY: "stf_sch"}


def sby_unit(sby):
    return UNIT_OF[sby]


def task_depth(sby, task, kind):
    """The task's depth from its .sby file: "<task>: depth N" or "~<other task>: depth N",
    else a plain "depth N"."""
    with open(os.path.join(ROOT, sby)) as f:
        text = f.read()
    depth = None
    for neg, tasks, value in re.findall(r"^(~?)([\w ]+): depth (\d+)$", text, re.M):
        if (task in tasks.split()) != bool(neg):
            depth = value
    if depth is None:
        plain = re.search(r"^depth (\d+)$", text, re.M)
        depth = plain.group(1) if plain else "unknown"
    if kind == "prove":
        return "proof (k-induction %s)" % depth
    return ("cover, " if kind == "cover" else "") + "bounded, depth " + depth

# (name, harness, testbench, top, unit, plusargs, file list and sources beyond it)
SIM_RUNS = [
    ("fcm", "formal/fcm/stf_fcm_fv.sv", "formal/fcm/tb_stf_fcm_fv.sv", "tb_stf_fcm_fv", "stf_fcm",
     ["+CYCLES=200000"], ["-f", "rtl/stf_formal_fcm.f"]),
    ("rc", "formal/rc/stf_mcr_rc_fv.sv", "formal/rc/tb_stf_mcr_rc_fv.sv", "tb_stf_mcr_rc_fv",
     "stf_mcr_rc", ["+CYCLES=20000"], ["-f", "rtl/stf_formal.f", "rtl/common/stf_ram_tp.sv"]),
    ("qm", "formal/qm/stf_qm_fv.sv", "formal/qm/tb_stf_qm_fv.sv", "tb_stf_qm_fv", "stf_qm",
     ["+CYCLES=200000"], ["-f", "rtl/stf_formal_qm.f"]),
    ("sch", "formal/sch/stf_sch_fv.sv", "formal/sch/tb_stf_sch_fv.sv", "tb_stf_sch_fv", "stf_sch",
     ["+CYCLES=200000"], ["-f", "rtl/stf_formal_sch.f"]),
]


# Core seconds of each run in make formal alone (Formal checks, "Run time"): the order
# the runs start in
COST_S = {
    "sim_qm": 105, "sch_progress": 93, "fl_stack": 88, "fl_owned_free": 85, "fl_prove": 81,
    "fl_stack_cover": 73, "fl_bmc32": 49, "qm_cover": 43, "qm_order": 39, "sim_fcm": 37,
    "rc_prove": 33, "sim_sch": 25, "sch_cover": 22, "fl_cover": 21, "sim_rc": 5, "rc_cover": 4,
    "sch_pause": 3,
}


def labels(path, prefix):
    with open(os.path.join(ROOT, path)) as f:
        return re.findall(r"^\s*(%s_\w+)\s*:\s*$" % prefix, f.read(), re.M)


def run(cmd, log, cwd=ROOT):
    start = time.time()
    with open(os.path.join(ROOT, log), "w") as f:
        rc = subprocess.call(cmd, cwd=cwd, stdout=f, stderr=subprocess.STDOUT)
    return rc, time.time() - start


def sby_job(build, name, sby, task):
    workdir = os.path.join(build, name)
    # [files] paths in a .sby file are relative to its folder
    rc, secs = run(["sby", "-f", "-d", os.path.join(ROOT, workdir), os.path.basename(sby), task],
                   workdir + ".log", cwd=os.path.join(ROOT, os.path.dirname(sby)))
    text = open(os.path.join(ROOT, workdir + ".log")).read()
    done = re.search(r"DONE \((\w+), rc=\d+\)", text)
    status = done.group(1) if done else "ERROR"
    failed = re.findall(r"failed assertion \S+?\.(\w+) at", text)
    if status == "PASS" and rc == 0:
        return "pass", secs
    if status == "FAIL" and failed:
        return "fail:" + failed[0], secs
    return status.lower(), secs


def sim_job(build, name, harness, tb, top, plusargs, extra):
    mdir = os.path.join(build, "sim_" + name)
    cmd = (["verilator"] + VERILATOR_FLAGS + extra +
           [harness, tb, "--top-module", top, "-Mdir", mdir, "-o", "Vtb"])
    rc, build_secs = run(cmd, mdir + ".build.log")
    if rc != 0:
        return "build error", build_secs, ""
    rc, secs = run([os.path.join(mdir, "Vtb"), "+verilator+seed+1", "+verilator+rand+reset+2"] +
                   plusargs, mdir + ".run.log")
    text = open(os.path.join(ROOT, mdir + ".run.log")).read()
    failed = re.findall(r"Assertion failed in \S+\.(\w+)", text)
    summary = re.search(r"^(tb_\w+: .*)$", text, re.M)
    if rc == 0 and summary and not failed and "%Error" not in text:
        return "pass", build_secs + secs, summary.group(1)
    return "fail:" + (failed[0] if failed else "run"), build_secs + secs, text[-400:]


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--build-dir", default="build/formal")
    ap.add_argument("--jobs", type=int, default=4)
    ap.add_argument("--only", choices=sorted(UNIT_OF.values()), help="one unit's runs")
    args = ap.parse_args()
    sby_runs = [r for r in SBY_RUNS if args.only in (None, sby_unit(r[1]))]
    sim_runs = [r for r in SIM_RUNS if args.only in (None, r[4])]
    for tool in ("sby", "yosys", "yosys-abc", "verilator"):
        if shutil.which(tool) is None:
            print("formal: %s not found" % tool)
            return 1
    os.makedirs(os.path.join(ROOT, args.build_dir), exist_ok=True)
    start = time.time()
    # Longest first, so that the runs left at the end are short ones (the k-induction
    # tasks run two solvers each, base case and step)
    jobs = [(COST_S[r[0]], "sby", r) for r in sby_runs] + [(COST_S["sim_" + r[0]], "sim", r) for r in sim_runs]
    jobs.sort(key=lambda j: -j[0])
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        sims, sbys = {}, {}
        for _, kind, r in jobs:
            if kind == "sim":
                sims[r[0]] = pool.submit(sim_job, args.build_dir, *r[:4], r[5], r[6])
            else:
                sbys[r[0]] = pool.submit(sby_job, args.build_dir, r[0], r[1], r[2])
        sim_res = {k: v.result() for k, v in sims.items()}
        sby_res = {k: v.result() for k, v in sbys.items()}

    ok = True
    sim_of = {r[4]: sim_res[r[0]] for r in sim_runs}
    print("%-46s %-11s %-22s %-30s %s" % ("property", "unit", "kind", "formal", "Verilator"))
    harness_of = {r[4]: r[1] for r in SIM_RUNS}
    for name, sby, task, kind, props, expect in sby_runs:
        kind = task_depth(sby, task, kind)
        unit = sby_unit(sby)
        harness = harness_of[unit]
        if props is None:
            props = labels(harness, "c" if task == "cover" else "p")
        result, secs = sby_res[name]
        if expect == "pass":
            met = result == "pass"
            text = "%s (%.0f s)" % (result, secs)
        else:
            met = result == "fail:" + expect
            text = "%s (%.0f s)" % ("fails as expected" if met else result + ", expected fail", secs)
        ok = ok and met
        sim = sim_of[unit]
        for p in props:
            base = p.split()[0]
            if task == "cover" or "(" in p:
                sim_text = "-"
            elif sim[0] == "pass":
                sim_text = "pass"
            elif sim[0] == "fail:" + base:
                sim_text = "FAIL"
            else:
                sim_text = "not run to the end (%s)" % sim[0]
            print("%-46s %-11s %-22s %-30s %s" % (p, unit, kind, text, sim_text))
    for name, res in sim_res.items():
        ok = ok and res[0] == "pass"
        print("Verilator %-4s %s (%.0f s with build): %s" % (name, res[0], res[1], res[2]))
    print("formal: %s in %.0f s" % ("PASS" if ok else "FAIL", time.time() - start))
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
