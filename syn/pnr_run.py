#!/usr/bin/env python3
"""Layout of each block (make pnr): one OpenROAD flow run per block, floorplan to the final
report, on the netlist that make synth left; runs side by side only while memory allows."""
import argparse
import hashlib
import json
import os
import re
import signal
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
FLOW = os.environ.get("FLOW_HOME", "/opt/orfs/flow")
# the units, then the sub-blocks (microarchitecture, Layout blocks), whose netlists make
# synth cuts from their unit's (syn/synth_units.py, SUB_BLOCKS)
BLOCKS = ["stf_ing_p0", "stf_ing_p1", "stf_fcm", "stf_buf", "stf_lnk", "stf_adm", "stf_qm",
          "stf_mcr", "stf_sch_p0", "stf_sch_p1", "stf_rd_p0", "stf_rd_p1", "stf_cng", "stf_csr",
          "stf_buf_xbar", "stf_buf_bank", "stf_lnk_mem_link", "stf_lnk_mem_next",
          "stf_lnk_mem_info_lo", "stf_lnk_mem_info_hi", "stf_adm_q", "stf_adm_pg",
          "stf_qm_cnt", "stf_qm_node_next", "stf_qm_wq_info", "stf_qm_qstate0",
          "stf_qm_qstate1", "stf_csr_ctr_eq0", "stf_csr_ctr_fq0", "stf_csr_ctr_eq1",
          "stf_csr_ctr_fq1", "stf_csr_cq", "stf_csr_pfc", "stf_csr_sweep", "stf_mcr_rc_tbl0",
          "stf_mcr_rc_tbl1", "stf_mcr_out",
          "stf_buf_glue", "stf_lnk_glue", "stf_adm_glue", "stf_qm_glue", "stf_csr_glue",
          "stf_mcr_glue"]
# A glue block (the unit less its sub-blocks) takes each sub-block, a black box of its
# netlist, as a macro: the abstract (LEF, a timing model at WC and BC) of the sub-block's
# own run, from its final layout if that is clean, else from its last finished stage (a
# floorplan or placement trial; make pnr-report then fails the glue).
GLUE_UNITS = {b: b[:-len("_glue")] for b in BLOCKS if b.endswith("_glue")}
ABSTRACT_STAGES = ["6_final", "5_route", "5_1_grt", "4_cts", "3_place", "2_floorplan"]
INST_RE = re.compile(r"^\s*(\\\S+|[A-Za-z_][\w$]*)\s+(?:\\\S+|[A-Za-z_][\w$]*)\s*\(", re.M)


# the flow's last result of each stage that make pnr can stop after (PNR_STAGE)
STAGE_ODB = {"floorplan": "2_floorplan.odb", "pins": "3_2_place_iop.odb",
             "place": "3_place.odb", "cts": "4_cts.odb", "grt": "5_1_grt.odb",
             "route": "5_route.odb"}
# The config hash of a block covers what its run sees: the flow variables syn/config.mk
# exports, resolved for that block, and the SDC and hook files. A per-block setting thus
# leaves the other blocks' hashes alone. The netlist and RTL hashes cover the sources.
CONFIG_FILES = ["syn/constraints.sdc", "syn/pnr.sdc", "syn/pnr_pins.tcl", "syn/pnr_corners.tcl"]
SOURCE_VARS = {"SYNTH_NETLIST_FILES", "VERILOG_FILES", "VERILOG_DEFINES"}
EXPORT_RE = re.compile(r"^\s*export\s+([A-Za-z_]\w*)", re.M)


def flow_env():
    """The environment for the flow's make: none of the variables given to make pnr."""
    return {k: v for k, v in os.environ.items() if k not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}


def flow_settings(build, block, extra=()):
    """'NAME: value' lines of the variables syn/config.mk exports, as the flow resolves them
    for the block, with the repository path written as '.'."""
    names = sorted(set(EXPORT_RE.findall((ROOT / "syn/config.mk").read_text())) - SOURCE_VARS)
    proc = subprocess.run(["make", "--no-print-directory", "-C", FLOW,
                           f"DESIGN_CONFIG={ROOT}/syn/config.mk", f"STF_BUILD={build}",
                           f"STF_BLOCK={block}", *extra] + [f"print-{n}" for n in names],
                          capture_output=True, text=True, env=flow_env())
    lines = [line for line in proc.stdout.splitlines() if line.split(":")[0] in names]
    if proc.returncode or len(lines) != len(names):
        sys.exit(f"pnr_run: {block}: flow settings not resolved (make print-*, exit "
                 f"{proc.returncode}):\n{proc.stderr[-2000:]}")
    return [line.replace(str(ROOT), ".") for line in lines]


def flow_var(build, block, name):
    proc = subprocess.run(["make", "--no-print-directory", "-C", FLOW,
                           f"DESIGN_CONFIG={ROOT}/syn/config.mk", f"STF_BUILD={build}",
                           f"STF_BLOCK={block}", f"print-{name}"],
                          capture_output=True, text=True, env=flow_env())
    m = re.search(rf"^{name}: (\S+)$", proc.stdout, re.M)
    if not m:
        sys.exit(f"pnr_run: {block}: {name} not resolved")
    return m.group(1)


def config_hash(build, block, extra=()):
    text = "\n".join(flow_settings(build, block, extra)) + "\n"
    files = CONFIG_FILES + (["syn/pnr_glue_pdn.tcl"] if block in GLUE_UNITS else [])
    data = text.encode() + b"".join((ROOT / f).read_bytes() for f in files)
    return hashlib.sha1(data).hexdigest()[:12]


def sha1(path):
    return hashlib.sha1(Path(path).read_bytes()).hexdigest()[:12]


# Yosys writes each cell's source as a path from the flow's folder to the checkout, so a
# netlist's own SHA-1 differs between clones; its hash leaves those attributes out.
SRC_ATTR_RE = re.compile(rb'\(\* src = "[^"]*" \*\)\n?')


def netlist_hash(path):
    return hashlib.sha1(SRC_ATTR_RE.sub(b"", Path(path).read_bytes())).hexdigest()[:12]


def glue_macros(netlist):
    """The sub-blocks of a glue netlist: the instance types that are block names."""
    return sorted({t for t in INST_RE.findall(netlist.read_text()) if t in BLOCKS})


def write_abstracts(block, args, home, macros):
    """Each sub-block's abstract, from its run under args.out, into home/abstracts with the
    macro and its timing model named after the sub-block (its run's top is the RTL module,
    which several sub-blocks share). Returns {sub-block: where it came from}, or an error."""
    out = home / "abstracts"
    out.mkdir(parents=True, exist_ok=True)
    info = {}
    for sub in macros:
        nick = f"stf_{args.build}_{sub}"
        sub_home = Path(args.out).resolve() / sub
        results = sub_home / "results/asap7" / nick / "base"
        copy = results / "1_2_yosys.v"
        if not copy.exists():
            return f"no layout run of {sub} ({sub_home})"
        clean = False
        run = sub_home / "run.json"
        if run.exists() and json.loads(run.read_text()).get("status") == "done":
            from pnr_report import block_failures
            clean = not block_failures(args.build, Path(args.out), sub)
        stages = [s for s in ABSTRACT_STAGES if (results / f"{s}.odb").exists()]
        stages = [s for s in stages if clean or s != "6_final"]
        if not stages:
            return f"{sub}: no finished stage to take an abstract from"
        stem = stages[0]
        design = flow_var(args.build, sub, "DESIGN_NAME")
        proc = subprocess.run(
            ["prlimit", f"--as={args.mem_mb * 1024 * 1024}", "make", "--no-print-directory",
             "-C", FLOW, f"DESIGN_CONFIG={ROOT}/syn/config.mk", f"STF_BUILD={args.build}",
             f"STF_BLOCK={sub}", f"STF_NETLIST={copy}", f"WORK_HOME={sub_home}",
             f"NUM_CORES={args.cores}", f"ABSTRACT_SOURCE={stem}", "do-generate_abstract"],
            capture_output=True, text=True, env=dict(flow_env(), TMPDIR="/tmp"))
        views = {".lef": results / f"{design}.lef", "_WC.lib": results / f"{design}_WC.lib",
                 "_BC.lib": results / f"{design}_BC.lib"}
        if proc.returncode or not all(v.exists() for v in views.values()):
            return f"{sub}: abstract from {stem} not written:\n{proc.stdout[-2000:]}"
        names = re.compile(rf"(?<![\w$]){re.escape(design)}(?![\w$])")
        for suffix, view in views.items():
            text = names.sub(sub, view.read_text())
            if suffix.endswith(".lib"):  # one library a corner
                text = text.replace(f"library ({sub})", f"library ({sub}{suffix[:-4]})", 1)
            dest = out / f"{sub}{suffix}"
            # rewritten only when changed, so that a resumed run keeps its finished steps
            if not dest.exists() or dest.read_text() != text:
                dest.write_text(text)
        info[sub] = {"stage": stem, "clean": clean and stem == "6_final",
                     "lef": sha1(out / f"{sub}.lef")}
        print(f"pnr_run: {block}: abstract of {sub} from {stem}"
              f"{'' if info[sub]['clean'] else ' (not a clean final layout)'}", flush=True)
    return info


def hashes(netlist, build, block, extra=()):
    """What the run is made from: RTL tree (git, '+' if edited since), config, netlist."""
    def git(*a):
        return subprocess.run(["git", "-C", str(ROOT), *a], capture_output=True,
                              text=True).stdout.strip()
    rtl = git("rev-parse", "--short=12", "HEAD:rtl") + ("+" if git("status", "--porcelain",
                                                               "rtl") else "")
    cfg = config_hash(build, block, extra)
    net = netlist_hash(netlist)
    return {"commit": git("rev-parse", "--short=12", "HEAD"), "rtl": rtl, "config": cfg,
            "netlist": net}


def mem_available_mb():
    for line in Path("/proc/meminfo").read_text().splitlines():
        if line.startswith("MemAvailable:"):
            return int(line.split()[1]) // 1024
    return 0


def start(block, args):
    nick = f"stf_{args.build}_{block}"
    netlist = Path(args.syn_dir).resolve() / nick / "results/asap7" / nick / "base/1_2_yosys.v"
    home = Path(args.out).resolve() / block
    home.mkdir(parents=True, exist_ok=True)
    if not netlist.exists():
        print(f"pnr_run: {block}: no netlist {netlist} (make synth BUILD={args.build})")
        (home / "run.json").write_text(json.dumps({"status": "no netlist"}))
        return None
    results = home / "results/asap7" / nick / "base"
    target = home / "logs/asap7" / nick / "base/6_report.log" if args.stage == "final" \
        else results / STAGE_ODB[args.stage]
    extra, abstracts = [], None
    if block in GLUE_UNITS:
        macros = glue_macros(netlist)
        abstracts = write_abstracts(block, args, home, macros)
        if isinstance(abstracts, str):
            print(f"pnr_run: {block}: {abstracts}")
            (home / "run.json").write_text(json.dumps({"status": "no abstract: " +
                                                       abstracts.splitlines()[0]}))
            return None
        extra = [f"STF_GLUE_MACROS={' '.join(macros)}", f"STF_ABSTRACT_DIR={home / 'abstracts'}"]
    cmd = ["prlimit", f"--as={args.mem_mb * 1024 * 1024}", "make", "--no-print-directory",
           "-C", FLOW, f"DESIGN_CONFIG={ROOT}/syn/config.mk", f"STF_BUILD={args.build}",
           f"STF_BLOCK={block}", f"STF_NETLIST={netlist}", f"WORK_HOME={home}",
           f"NUM_CORES={args.cores}", *extra, str(target)]
    # A stopped run resumes at its first unfinished step if its netlist is unchanged: the
    # flow's netlist copy has no canonicalize output, so make would redo every step. Its
    # finished steps keep the SDC and settings they ran with, so only on the same config.
    record = hashes(netlist, args.build, block, extra)
    copy = results / "1_2_yosys.v"
    if (results / "1_synth.odb").exists() and copy.exists() and \
            copy.read_bytes() == netlist.read_bytes():
        run = home / "run.json"
        last = json.loads(run.read_text()).get("config") if run.exists() else None
        if last != record["config"]:
            print(f"pnr_run: {block}: config {record['config']} is not the one of the run "
                  f"to resume ({last}); remove {home} to start afresh", flush=True)
            run.write_text(json.dumps({"status": "not resumed: config changed"}))
            return None
        cmd[3:3] = ["-o", str(results / "1_synth.odb"), "-o", str(results / "1_synth.sdc")]
        print(f"pnr_run: {block}: resuming after the last finished step", flush=True)
    log = open(home / "flow.log", "w")
    proc = subprocess.Popen(cmd, stdout=log, stderr=subprocess.STDOUT, start_new_session=True,
                            env=dict(flow_env(), TMPDIR="/tmp"))
    print(f"pnr_run: {block} started ({home / 'flow.log'})", flush=True)
    if abstracts is not None:
        record["abstracts"] = abstracts
    return {"block": block, "home": home, "proc": proc, "log": log, "start": time.time(),
            "hashes": record, "date": time.strftime("%Y-%m-%d %H:%M UTC", time.gmtime())}


def finish(run, status):
    run["log"].close()
    secs = int(time.time() - run["start"])
    (run["home"] / "run.json").write_text(json.dumps(dict(run["hashes"], status=status,
                                                          seconds=secs, date=run["date"])))
    print(f"pnr_run: {run['block']} {status} after {secs} s", flush=True)


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("build")
    ap.add_argument("syn_dir")
    ap.add_argument("out")
    ap.add_argument("--blocks", default="")
    ap.add_argument("--jobs", type=int, default=1)
    ap.add_argument("--cores", type=int, default=2)
    ap.add_argument("--mem-mb", type=int, default=8000, help="address-space cap of a run")
    ap.add_argument("--min-free-mb", type=int, default=3000, help="stop a run below this")
    ap.add_argument("--stage", default="final", choices=list(STAGE_ODB) + ["final"])
    ap.add_argument("--max-stops", type=int, default=6, help="resumes after a stop")
    ap.add_argument("--max-wait", type=int, default=3600, help="s to wait for memory")
    args = ap.parse_args()
    blocks = args.blocks.split() or BLOCKS
    unknown = [b for b in blocks if b not in BLOCKS]
    if unknown:
        sys.exit(f"pnr_run: not a block: {' '.join(unknown)}")
    waiting, running, failed = list(blocks), [], False
    stops = {b: 0 for b in blocks}
    low_samples, idle = 0, None
    while waiting or running:
        # a run starts (or resumes) with twice the floor free, a second one only while
        # another cap's worth is free too
        free = mem_available_mb()
        pending = waiting + [r["block"] for r in running]
        ready = [b for b in waiting if b not in GLUE_UNITS or not any(
            p.startswith(GLUE_UNITS[b] + "_") and p != b for p in pending)]
        if ready and len(running) < args.jobs and free > 2 * args.min_free_mb and \
                (not running or free > args.mem_mb + args.min_free_mb):
            # a glue starts after its unit's sub-blocks of this make pnr are done
            waiting.remove(ready[0])
            run = start(ready[0], args)
            if run is None:
                failed = True
            else:
                running.append(run)
            continue
        if waiting and not running:
            idle = idle or time.time()
            if time.time() - idle > args.max_wait:
                print(f"pnr_run: {waiting[0]}: under {2 * args.min_free_mb} MB free for "
                      f"{args.max_wait} s, not run", flush=True)
                home = Path(args.out) / waiting.pop(0)
                home.mkdir(parents=True, exist_ok=True)
                (home / "run.json").write_text(json.dumps({"status": "no memory to run"}))
                failed, idle = True, None
        else:
            idle = None
        time.sleep(5)
        # three samples in a row (15 s), so that another build's short peak does not count
        low_samples = low_samples + 1 if mem_available_mb() < args.min_free_mb else 0
        low = low_samples >= 3
        for run in reversed(list(running)):
            rc = run["proc"].poll()
            if rc is None and low:
                os.killpg(run["proc"].pid, signal.SIGTERM)
                run["proc"].wait()
                rc = "low memory"
                low, low_samples = False, 0  # the newest run goes first
            if rc is None:
                continue
            running.remove(run)
            if rc == "low memory" and stops[run["block"]] < args.max_stops:
                # resumes at its first unfinished step when memory is back
                stops[run["block"]] += 1
                finish(run, f"stopped ({stops[run['block']]}): free memory under "
                            f"{args.min_free_mb} MB, to resume")
                waiting.insert(0, run["block"])
                continue
            status = "done" if rc == 0 else ("stopped: free memory under "
                                             f"{args.min_free_mb} MB" if rc == "low memory"
                                             else f"flow failed (exit {rc})")
            failed |= status != "done"
            finish(run, status)
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
