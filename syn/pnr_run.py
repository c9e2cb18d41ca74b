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
          "stf_qm_cnt", "stf_qm_llsum", "stf_qm_node_next", "stf_qm_wq_info", "stf_qm_qstate0",
          "stf_qm_qstate1", "stf_csr_ctr_eq0", "stf_csr_ctr_fq0", "stf_csr_ctr_eq1",
          "stf_csr_ctr_fq1", "stf_csr_cq", "stf_csr_pfc", "stf_csr_sweep", "stf_mcr_rc_tbl0",
          "stf_mcr_rc_tbl1"]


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


def flow_settings(build, block):
    """'NAME: value' lines of the variables syn/config.mk exports, as the flow resolves them
    for the block, with the repository path written as '.'."""
    names = sorted(set(EXPORT_RE.findall((ROOT / "syn/config.mk").read_text())) - SOURCE_VARS)
    proc = subprocess.run(["make", "--no-print-directory", "-C", FLOW,
                           f"DESIGN_CONFIG={ROOT}/syn/config.mk", f"STF_BUILD={build}",
                           f"STF_BLOCK={block}"] + [f"print-{n}" for n in names],
                          capture_output=True, text=True, env=flow_env())
    lines = [line for line in proc.stdout.splitlines() if line.split(":")[0] in names]
    if proc.returncode or len(lines) != len(names):
        sys.exit(f"pnr_run: {block}: flow settings not resolved (make print-*, exit "
                 f"{proc.returncode}):\n{proc.stderr[-2000:]}")
    return [line.replace(str(ROOT), ".") for line in lines]


def config_hash(build, block):
    text = "\n".join(flow_settings(build, block)) + "\n"
    data = text.encode() + b"".join((ROOT / f).read_bytes() for f in CONFIG_FILES)
    return hashlib.sha1(data).hexdigest()[:12]


def hashes(netlist, build, block):
    """What the run is made from: RTL tree (git, '+' if edited since), config, netlist."""
    def git(*a):
        return subprocess.run(["git", "-C", str(ROOT), *a], capture_output=True,
                              text=True).stdout.strip()
    rtl = git("rev-parse", "--short=12", "HEAD:rtl") + ("+" if git("status", "--porcelain",
                                                               "rtl") else "")
    cfg = config_hash(build, block)
    net = hashlib.sha1(netlist.read_bytes()).hexdigest()[:12]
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
    cmd = ["prlimit", f"--as={args.mem_mb * 1024 * 1024}", "make", "--no-print-directory",
           "-C", FLOW, f"DESIGN_CONFIG={ROOT}/syn/config.mk", f"STF_BUILD={args.build}",
           f"STF_BLOCK={block}", f"STF_NETLIST={netlist}", f"WORK_HOME={home}",
           f"NUM_CORES={args.cores}", str(target)]
    # A stopped run resumes at its first unfinished step if its netlist is unchanged: the
    # flow's netlist copy has no canonicalize output, so make would redo every step.
    copy = results / "1_2_yosys.v"
    if (results / "1_synth.odb").exists() and copy.exists() and \
            copy.read_bytes() == netlist.read_bytes():
        cmd[3:3] = ["-o", str(results / "1_synth.odb"), "-o", str(results / "1_synth.sdc")]
        print(f"pnr_run: {block}: resuming after the last finished step", flush=True)
    log = open(home / "flow.log", "w")
    proc = subprocess.Popen(cmd, stdout=log, stderr=subprocess.STDOUT, start_new_session=True,
                            env=dict(flow_env(), TMPDIR="/tmp"))
    print(f"pnr_run: {block} started ({home / 'flow.log'})", flush=True)
    return {"block": block, "home": home, "proc": proc, "log": log, "start": time.time(),
            "hashes": hashes(netlist, args.build, block), "date": time.strftime("%Y-%m-%d %H:%M UTC", time.gmtime())}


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
        if waiting and len(running) < args.jobs and free > 2 * args.min_free_mb and \
                (not running or free > args.mem_mb + args.min_free_mb):
            run = start(waiting.pop(0), args)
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
