#!/usr/bin/env python3
"""Table of the layout runs of make pnr, one row per block and flow stage, from the flow's
metrics, logs and the per-corner reports of syn/pnr_corners.tcl. Fails on a missing or
unparsed report, an unrouted net, a DRC violation or negative slack at either corner, and a
glue block whose sub-blocks' abstracts are not from clean final layouts."""
import json
import re
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from pnr_run import BLOCKS  # noqa: E402

# stage, metrics file and prefix, corner report (None: none at that stage), logs
STAGES = [
    ("floorplan", "2_1_floorplan", "floorplan", "floorplan", "2_"),
    ("place", "3_5_place_dp", "detailedplace", "detail_place", "3_"),
    ("cts", "4_1_cts", "cts", "cts", "4_"),
    ("grt", "5_1_grt", "globalroute", "global_route", "5_1_"),
    ("drt", "5_2_route", "detailedroute", None, "5_2_"),
    ("final", "6_report", "finish", "final_report", "6_"),
]
CORNER_RE = re.compile(r"^(WC|BC) setup_ws (\S+) setup_tns (\S+) hold_ws (\S+) hold_tns (\S+)$")
LOG_RE = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\..*"
                    r"Peak memory: (\d+)KB")
GRT_RE = re.compile(r"^Total\s+\d+\s+\d+\s+\S+%\s+\d+\s*/\s*\d+\s*/\s*(\d+)\s*$", re.M)


def step_logs(logs, prefix):
    """Run time (s) and peak memory (MB) over the stage's step logs; None if one is unparsed."""
    secs, peak, files = 0, 0, sorted(logs.glob(prefix + "*.log"))
    for f in files:
        if f.name.endswith(".tmp.log"):
            return None
        m = LOG_RE.findall(f.read_text(errors="replace"))
        if not m:
            return None
        h, mi, se, kb = m[-1]
        secs += (int(h or 0) * 60 + int(mi)) * 60 + float(se)
        peak = max(peak, int(kb) // 1024)
    return (int(secs), peak) if files else None


def read_stage(base, reports, logs, stage):
    name, metrics, prefix, corners, log_prefix = stage
    row, errors = {"stage": name}, []
    mfile = logs / f"{metrics}.json"
    if not mfile.exists():
        # a step that ran and did not finish: its time and peak memory, if logged
        t = step_logs(logs, log_prefix)
        if t is None:
            return None, []
        row["stage"] = name + "!"
        row["secs"], row["peak"] = t
        return row, [f"{name}: did not finish (see {log_prefix}* logs)"]
    try:
        m = json.loads(mfile.read_text())
    except ValueError:
        return row, [f"{name}: {mfile.name} does not parse"]
    row["cells"] = m.get(f"{prefix}__design__instance__count__stdcell")
    row["macros"] = m.get(f"{prefix}__design__instance__count__macros")
    row["util"] = m.get(f"{prefix}__design__instance__utilization")
    if name == "drt":
        row["drc"] = m.get("detailedroute__route__drc_errors")
        if row["drc"] is None:
            errors.append("drt: no DRC count in 5_2_route.json")
        rpt = reports / "stf_detail_route.rpt"
        text = rpt.read_text() if rpt.exists() else ""
        u = re.search(r"^unrouted (\d+)$", text, re.M)
        row["unrouted"] = int(u.group(1)) if u else None
        if u is None:
            errors.append("drt: stf_detail_route.rpt missing or unparsed")
    if name == "grt":
        # nets left on overflowing edges: the overflow total of the final congestion table
        log = logs / "5_1_grt.log"
        g = GRT_RE.findall(log.read_text()) if log.exists() else []
        row["overflow"] = int(g[-1]) if g else None
        if not g:
            errors.append("grt: no congestion total in 5_1_grt.log")
    if corners:
        rpt = reports / f"stf_{corners}.rpt"
        lines = rpt.read_text().splitlines() if rpt.exists() else []
        for line in lines:
            c = CORNER_RE.match(line)
            if not c:
                errors.append(f"{name}: unparsed line in {rpt.name}: {line}")
                continue
            row[c.group(1)] = [float(v) for v in c.groups()[1:]]
        for corner in ("WC", "BC"):
            if corner not in row:
                errors.append(f"{name}: no {corner} slack (stf_{corners}.rpt)")
    t = step_logs(logs, log_prefix)
    if t is None:
        errors.append(f"{name}: run time or peak memory missing from a {log_prefix}* log")
    else:
        row["secs"], row["peak"] = t
    return row, errors


def fmt(v, spec):
    if v is None:
        return format("-", re.match(r"[<>]?\d+", spec).group(0))
    return format(v, spec)


def report_block(build, pnr_dir, block, out=print):
    """The rows of one block (printed with out) and its failures."""
    failures = []
    nick = f"stf_{build}_{block}"
    home = pnr_dir / block
    logs = home / "logs/asap7" / nick / "base"
    reports = home / "reports/asap7" / nick / "base"
    run = home / "run.json"
    info = json.loads(run.read_text()) if run.exists() else {}
    status = info.get("status", "not run")
    if status != "done":
        failures.append(f"{block}: {status}")
    if info.get("commit"):
        out(f"{block:<11} run of {info.get('date')}: commit {info['commit']}, rtl "
            f"{info['rtl']}, config {info['config']}, netlist {info['netlist']}, "
            f"{status}")
    # a glue's layout is clean only on clean final layouts of its sub-blocks
    if block.endswith("_glue") and info.get("commit") and not info.get("abstracts"):
        failures.append(f"{block}: no sub-block abstracts recorded")
    for sub, abstract in info.get("abstracts", {}).items():
        note = "" if abstract["clean"] else ", not a clean final layout"
        out(f"{block:<11} abstract of {sub}: {abstract['stage']}, LEF {abstract['lef']}{note}")
        if not abstract["clean"]:
            failures.append(f"{block}: abstract of {sub} from {abstract['stage']}{note}")
    fp = logs / "2_1_floorplan.json"
    fpm = json.loads(fp.read_text()) if fp.exists() else {}
    pins, core = fpm.get("floorplan__design__io"), fpm.get("floorplan__design__core__area")
    last, total_secs, peak, printed = None, 0, 0, False
    for stage in STAGES:
        row, errors = read_stage(home, reports, logs, stage)
        failures += [f"{block}: {e}" for e in errors]
        if row is None:
            failures.append(f"{block}: {stage[0]} not reached")
            continue
        last = None if row["stage"].endswith("!") else row
        printed = True
        total_secs += row.get("secs", 0)
        peak = max(peak, row.get("peak", 0))
        wc, bc = row.get("WC", [None] * 4), row.get("BC", [None] * 4)
        unrouted = row.get("unrouted", row.get("overflow"))
        util = None if row.get("util") is None else 100 * row["util"]
        out(f"{block:<11} {row['stage']:<9} {fmt(row.get('cells'), '>7')} "
            f"{fmt(row.get('macros'), '>6')} {fmt(pins, '>5')} {fmt(core, '>9.0f')} "
            f"{fmt(util, '>5.1f')} {fmt(unrouted, '>8')} {fmt(row.get('drc'), '>5')} "
            f"{fmt(wc[0], '>8.1f')} {fmt(wc[1], '>10.1f')} {fmt(bc[0], '>8.1f')} "
            f"{fmt(bc[1], '>10.1f')} {fmt(wc[2], '>8.1f')} {fmt(bc[2], '>8.1f')} "
            f"{fmt(row.get('secs'), '>7')} {fmt(row.get('peak'), '>7')}")
        for v, what in ((row.get("unrouted"), "unrouted nets"), (row.get("drc"),
                        "DRC violations"), (row.get("overflow"), "global-route overflow")):
            if v:
                failures.append(f"{block}: {row['stage']}: {v} {what}")
    if printed:
        out(f"{block:<11} {'total':<9} {'':>7} {'':>6} {'':>5} {'':>9} {'':>5} {'':>8} "
            f"{'':>5} {'':>8} {'':>10} {'':>8} {'':>10} {'':>8} {'':>8} "
            f"{total_secs:>7} {peak:>7}")
    if last is not None and last["stage"] == "final":
        for corner in ("WC", "BC"):
            ws, tns, hold, _ = last.get(corner, [0, 0, 0, 0])
            if ws < 0 or hold < 0:
                failures.append(f"{block}: final: {corner} setup {ws} ps, hold {hold} ps")
    return failures


def block_failures(build, pnr_dir, block):
    """What keeps a block's layout from being clean (none: clean to the final report)."""
    return report_block(build, pnr_dir, block, out=lambda *a: None)


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: pnr_report.py <build> <pnr dir> [<block> ...]")
    build, pnr_dir = sys.argv[1], Path(sys.argv[2])
    blocks = sys.argv[3:] or BLOCKS
    head = (f"{'block':<11} {'stage':<9} {'cells':>7} {'macros':>6} {'pins':>5} "
            f"{'core um2':>9} {'util':>5} {'unrouted':>8} {'drc':>5} "
            f"{'WC wns':>8} {'WC tns':>10} {'BC wns':>8} {'BC tns':>10} "
            f"{'WC hold':>8} {'BC hold':>8} {'time s':>7} {'peak MB':>7}")
    print(f"make pnr BUILD={build}: slack in ps after each stage; unrouted is "
          "global-route overflow at grt; a stage marked ! did not finish")
    print(head)
    failures = []
    for block in blocks:
        failures += report_block(build, pnr_dir, block)
    for f in failures:
        print(f"FAIL {f}")
    print("pnr: " + ("FAIL" if failures else "PASS"))
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
