#!/usr/bin/env python3
"""Timing of each layout block's netlist under the block constraints (syn/pnr.sdc) before
layout (make pnr-sta): syn/sta.tcl at WC and BC, ideal clock; a row per block and the worst
failing paths. Fails on negative setup slack, a missing report or a crash; hold before the
clock tree is printed, not checked (the layout's hold repair comes after CTS)."""
import argparse
import re
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from pnr_run import BLOCKS, FLOW, GLUE_UNITS, ROOT, flow_env  # noqa: E402
from pnr_report import CORNER_RE  # noqa: E402

FLOW_VARS = ["WC_LIB_FILES", "BC_LIB_FILES", "TECH_LEF", "SC_LEF", "ADDITIONAL_LEFS",
             "DONT_USE_CELLS", "DESIGN_NAME"]
# a path of a report_checks -format summary table: startpoint, endpoint (each with its
# cell or direction in brackets), slack
SUMMARY_RE = re.compile(r"^(\S+)(?: \([^)]*\))?\s+(\S+)(?: \([^)]*\))?\s+(-?[\d.]+)\s*$", re.M)


def flow_vars(build, block):
    """The flow variables that sta.tcl needs, as the flow resolves them for the block."""
    names = FLOW_VARS
    proc = subprocess.run(["make", "--no-print-directory", "-C", FLOW,
                           f"DESIGN_CONFIG={ROOT}/syn/config.mk", f"STF_BUILD={build}",
                           f"STF_BLOCK={block}"] + [f"print-{n}" for n in names],
                          capture_output=True, text=True, env=flow_env())
    values = {}
    for line in proc.stdout.splitlines():
        name, _, value = line.partition(": ")
        if name in names:
            values[name] = value.strip()
    if proc.returncode or set(values) != set(names):
        sys.exit(f"pnr_sta: {block}: flow variables not resolved")
    return values


def run_block(build, syn_dir, out, block):
    nick = f"stf_{build}_{block}"
    netlist = syn_dir / nick / "results/asap7" / nick / "base/1_2_yosys.v"
    rpt = out / block
    rpt.mkdir(parents=True, exist_ok=True)
    for old in rpt.glob("*.rpt"):
        old.unlink()
    if not netlist.exists():
        return block, f"no netlist {netlist}"
    v = flow_vars(build, block)
    env = dict(flow_env(), TMPDIR="/tmp", STF_NETLIST=str(netlist), STF_RPT=str(rpt),
               STF_LIBS=v["WC_LIB_FILES"], STF_BC_LIBS=v["BC_LIB_FILES"],
               STF_LEFS=f"{v['TECH_LEF']} {v['SC_LEF']} {v['ADDITIONAL_LEFS']}",
               STF_DONT_USE=v["DONT_USE_CELLS"], STF_SDC=str(ROOT / "syn/pnr.sdc"),
               STF_SDC_SHARED=str(ROOT / "syn/constraints.sdc"), STF_TOP=v["DESIGN_NAME"])
    with open(rpt / "sta.log", "w") as log:
        rc = subprocess.run(["openroad", "-no_init", "-threads", "2", "-exit",
                             str(ROOT / "syn/sta.tcl")], stdout=log, stderr=subprocess.STDOUT,
                            env=env).returncode
    return block, None if rc == 0 else f"openroad exit {rc} (see {rpt / 'sta.log'})"


def worst(path):
    """Slack, startpoint and endpoint of the first path of a summary report, or None."""
    m = SUMMARY_RE.search(path.read_text()) if path.exists() else None
    return (float(m.group(3)), m.group(1), m.group(2)) if m else None


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("build")
    ap.add_argument("syn_dir")
    ap.add_argument("out")
    ap.add_argument("--blocks", default="")
    ap.add_argument("--jobs", type=int, default=2)
    args = ap.parse_args()
    # a glue netlist holds its sub-blocks as black boxes, which OpenSTA cannot time through
    blocks = args.blocks.split() or [b for b in BLOCKS if b not in GLUE_UNITS]
    glue = [b for b in blocks if b in GLUE_UNITS]
    if glue:
        sys.exit(f"pnr_sta: glue blocks are not timed alone: {' '.join(glue)}")
    out = Path(args.out).resolve()
    with ThreadPoolExecutor(args.jobs) as pool:
        errors = dict(pool.map(lambda b: run_block(args.build, Path(args.syn_dir).resolve(),
                                                   out, b), blocks))
    print(f"make pnr-sta BUILD={args.build}: block netlists under syn/pnr.sdc, after "
          "repair_design, ideal clock, slack in ps (hold not checked before the clock tree)")
    print(f"{'block':<20} {'WC setup':>9} {'WC tns':>10} {'BC setup':>9} {'WC hold':>8} "
          f"{'BC hold':>8} {'BC tns':>10}")
    failures, paths = [], []
    for block in blocks:
        rpt = out / block
        if errors[block]:
            failures.append(f"{block}: {errors[block]}")
            continue
        corners = {}
        text = (rpt / "corners.rpt").read_text() if (rpt / "corners.rpt").exists() else ""
        for line in text.splitlines():
            c = CORNER_RE.match(line)
            if c:
                corners[c.group(1)] = [float(x) for x in c.groups()[1:]]
            else:
                failures.append(f"{block}: unparsed line in corners.rpt: {line}")
        if set(corners) != {"WC", "BC"}:
            failures.append(f"{block}: corners.rpt missing or incomplete")
            continue
        wc, bc = corners["WC"], corners["BC"]
        print(f"{block:<20} {wc[0]:>9.1f} {wc[1]:>10.1f} {bc[0]:>9.1f} {wc[2]:>8.1f} "
              f"{bc[2]:>8.1f} {bc[3]:>10.1f}")
        setup, hold = worst(rpt / "worst20.rpt"), worst(rpt / "hold20_bc.rpt")
        if setup is None or hold is None:
            failures.append(f"{block}: no worst path in worst20.rpt or hold20_bc.rpt")
            continue
        if min(wc[0], bc[0]) < 0:
            failures.append(f"{block}: setup {min(wc[0], bc[0])} ps")
            paths.append(f"{block} setup {setup[0]:.1f}: {setup[1]} -> {setup[2]}")
        if min(wc[2], bc[2]) < 0:
            paths.append(f"{block} hold {hold[0]:.1f}: {hold[1]} -> {hold[2]}")
    if paths:
        print("worst paths with negative slack:")
        for p in paths:
            print(f"  {p}")
    for f in failures:
        print(f"FAIL {f}")
    print("pnr-sta: " + ("FAIL" if failures else "PASS"))
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
