#!/usr/bin/env python3
"""Bottom-up synthesis of one build with the OpenROAD flow's synthesis step: each unit alone
(the per-pipe units once per pipe), then stf_top with every unit a black box, then one
netlist of the whole design for timing, and the layout sub-blocks' and glue netlists.
Usage: synth_units.py <build> <work dir> <jobs> [<unit> [<pipe>]]; with a unit, that unit
alone (netlist <work dir>/<unit>.v, glue <work dir>/<unit>_glue.v). STF_SYN_ONLY names
units to rerun, the others' netlists are reused."""
import os
import re
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
FLOW = os.environ.get("FLOW_HOME", "/opt/orfs/flow")
PIPE_UNITS = ["stf_ing", "stf_sch", "stf_rd"]
# the two largest first, so that the long runs start first; the per-pipe units after
# the first three
UNITS = ["stf_adm", "stf_qm", "stf_lnk", "stf_cng", "stf_buf", "stf_mcr", "stf_csr",
         "stf_fcm"]
NUM_PIPES = 2
# Layout sub-blocks (microarchitecture, Layout blocks): block, its unit, and the module
# of the instance in the unit's netlist (kept by syn/keep_units.tcl). Each gets a netlist
# of its own cut from the unit's, top renamed to the RTL module name, for make pnr; the
# joined netlist is made from the unit netlists as before.
SUB_BLOCKS = [
    ("stf_buf_xbar", "stf_buf", "stf_buf_xbar$stf_buf.u_xbar"),
    ("stf_buf_bank", "stf_buf", "stf_buf_bank$stf_buf.g_bank[0].g_slice[0].u_bank"),
    ("stf_lnk_mem_link", "stf_lnk", "stf_lnk_mem$stf_lnk.u_link"),
    ("stf_lnk_mem_next", "stf_lnk", "stf_lnk_mem$stf_lnk.u_next"),
    ("stf_lnk_mem_info_lo", "stf_lnk", "stf_lnk_mem$stf_lnk.u_info_lo"),
    ("stf_lnk_mem_info_hi", "stf_lnk", "stf_lnk_mem$stf_lnk.u_info_hi"),
    ("stf_adm_q", "stf_adm", "stf_adm_q$stf_adm.u_q"),
    ("stf_adm_pg", "stf_adm", "stf_adm_pg$stf_adm.u_pg"),
    ("stf_qm_cnt", "stf_qm", "stf_qm_cnt$stf_qm.u_cnt"),
    ("stf_qm_node_next", "stf_qm", "stf_qm_node$stf_qm.u_next"),
    ("stf_qm_wq_info", "stf_qm", "stf_qm_wq$stf_qm.u_info.u_wq"),
    ("stf_qm_qstate0", "stf_qm", "stf_qm_qstate$stf_qm.g_qstate[0].u_qstate"),
    ("stf_qm_qstate1", "stf_qm", "stf_qm_qstate$stf_qm.g_qstate[1].u_qstate"),
    ("stf_csr_ctr_eq0", "stf_csr", "stf_csr_ctr$stf_csr.u_stats.g_pipe_lane[0].u_eq"),
    ("stf_csr_ctr_fq0", "stf_csr", "stf_csr_ctr$stf_csr.u_stats.g_pipe_lane[0].u_fq"),
    ("stf_csr_ctr_eq1", "stf_csr", "stf_csr_ctr$stf_csr.u_stats.g_pipe_lane[1].u_eq"),
    ("stf_csr_ctr_fq1", "stf_csr", "stf_csr_ctr$stf_csr.u_stats.g_pipe_lane[1].u_fq"),
    ("stf_csr_cq", "stf_csr", "stf_csr_cq$stf_csr.u_stats.u_cq"),
    ("stf_csr_pfc", "stf_csr", "stf_csr_pfc$stf_csr.u_stats.u_pfc"),
    ("stf_csr_sweep", "stf_csr", "stf_csr_sweep$stf_csr.u_stats.u_sweep"),
    ("stf_mcr_rc_tbl0", "stf_mcr", "stf_ram_tp$stf_mcr.u_rc.g_tbl[0].u_tbl"),
    ("stf_mcr_rc_tbl1", "stf_mcr", "stf_ram_tp$stf_mcr.u_rc.g_tbl[1].u_tbl"),
    ("stf_mcr_out", "stf_mcr", "stf_fifo$stf_mcr.u_out"),
]
GLUE_UNITS = sorted({unit for _, unit, _ in SUB_BLOCKS})
YOSYS = os.environ.get("YOSYS_EXE", "yosys")


def fail(msg):
    print(f"synth_units: {msg}", file=sys.stderr)
    sys.exit(1)


def nickname(build, top, pipe):
    if top == "stf_top":
        return f"stf_{build}"
    return f"stf_{build}_{top}" + ("" if pipe is None else f"_p{pipe}")


def log_figures(ylog):
    """Run time (s) and peak memory (MB) of the flow's Yosys step, from its log."""
    text = ylog.read_text() if ylog.exists() else ""
    t = re.findall(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)", text)
    m = re.findall(r"Peak memory: (\d+)KB", text)
    if not t or not m:
        return 0, "?"
    h, mi, se = t[-1]
    return int((int(h or 0) * 60 + int(mi)) * 60 + float(se)), f"{int(m[-1]) // 1024}"


def run_flow(build, work, top, pipe, only):
    nick = nickname(build, top, pipe)
    home = work / nick
    home.mkdir(parents=True, exist_ok=True)
    netlist = home / "results/asap7" / nick / "base/1_2_yosys.v"
    ylog = home / "logs/asap7" / nick / "base/1_2_yosys.log"
    if only and top not in only:
        if not netlist.exists():
            return nick, None, 0, "-", f"no netlist of {nick} to reuse"
        secs, peak = log_figures(ylog)
        return nick, netlist, secs, peak, "reused"
    netlist.unlink(missing_ok=True)
    # the flow remakes the canonical design only when a source is newer, not when
    # syn/keep_units.tcl changed: always from the sources
    (netlist.parent / "1_1_yosys_canonicalize.rtlil").unlink(missing_ok=True)
    cmd = ["make", "--no-print-directory", "-C", FLOW, f"DESIGN_CONFIG={ROOT}/syn/config.mk",
           f"STF_BUILD={build}", f"STF_TOP={top}", f"WORK_HOME={home}", "NUM_CORES=1",
           str(netlist)]
    if pipe is not None:
        cmd.append(f"STF_PIPE={pipe}")
    start = time.time()
    with open(home / "flow.log", "w") as log:
        rc = subprocess.run(cmd, stdout=log, stderr=subprocess.STDOUT,
                            env=dict(os.environ, TMPDIR="/tmp")).returncode
    secs = int(time.time() - start)
    peak = log_figures(ylog)[1]
    if rc != 0 or not netlist.exists():
        tail = (home / "flow.log").read_text().splitlines()[-15:]
        return nick, None, secs, peak, "\n".join(tail)
    return nick, netlist, secs, peak, ""


MODULE_RE = re.compile(r"^module\s+(\\\S+|[\w$]+)", re.M)


def rename_modules(text, suffix):
    """Every module defined in text, and every instance of it, gets the suffix."""
    new = {n: n + suffix for n in MODULE_RE.findall(text)}
    out = []
    for line in text.splitlines(keepends=True):
        m = re.match(r"^(module\s+|\s*)(\\\S+|[\w$]+)[\s(]", line)
        if m and m.group(2) in new:
            line = m.group(1) + new[m.group(2)] + line[m.end(2):]
        out.append(line)
    return "".join(out)


def split_modules(text):
    """Module name (no leading backslash) -> its text, from 'module' to 'endmodule'."""
    mods = {}
    for m in re.finditer(r"^module\s+(\\\S+|[\w$]+)\s*\(.*?^endmodule\n?", text, re.M | re.S):
        mods[m.group(1).lstrip("\\")] = m.group(0)
    return mods


def sub_netlist(text, module, top):
    """The module and the netlist modules under it, the module renamed to top."""
    mods = split_modules(text)
    if module not in mods:
        return None
    order, todo = [], [module]
    while todo:
        name = todo.pop()
        if name in order:
            continue
        order.append(name)
        for inst in re.findall(r"^\s+(\\\S+|[\w$]+)\s+(?:\\\S+|[\w$]+)\s*\(", mods[name], re.M):
            if inst.lstrip("\\") in mods:
                todo.append(inst.lstrip("\\"))
    head = re.match(r"^module\s+(\\\S+|[\w$]+)", mods[module])
    first = f"module {top}" + mods[module][head.end():]
    return "".join([first] + [mods[n] for n in order[1:]])


def write_sub_blocks(build, work, results):
    """Netlists of the layout sub-blocks, where make pnr looks for a block's netlist."""
    for block, unit, module in SUB_BLOCKS:
        netlist = next((n for (top, _), _, n, *_ in results if top == unit), None)
        top = module.split("$")[0]
        text = sub_netlist(netlist.read_text(), module, top) if netlist else None
        if text is None:
            fail(f"no module {module} in the netlist of {unit} for layout block {block}")
        nick = f"stf_{build}_{block}"
        out = work / nick / "results/asap7" / nick / "base/1_2_yosys.v"
        out.parent.mkdir(parents=True, exist_ok=True)
        out.write_text(f"// {nick}: module {module} of {unit}'s netlist, as {top}\n{text}")
        print(f"netlist of layout block {block}: {out}")


def block_copies(module, names, named):
    """The modules among names that are the sub-block module or a copy of it (the same path
    but for array indices), less those another block names (stf_buf_bank's copies)."""
    like = re.compile(re.sub(r"\\\[\d+\\\]", r"\\[\\d+\\]", re.escape(module)) + "$")
    return [m for m in names if m == module or (like.match(m) and m not in named)]


def glue_paths(build, work, unit, alone):
    """The glue netlist of a unit and its black-box file: beside the unit's netlist for
    make synth-unit, where make pnr looks for block <unit>_glue for make synth."""
    if alone:
        return work / f"{unit}_glue.v", work / f"{unit}_glue_blackboxes.v"
    nick = f"stf_{build}_{unit}_glue"
    base = work / nick / "results/asap7" / nick / "base"
    return base / "1_2_yosys.v", base / "1_2_yosys_blackboxes.v"


def write_glue(build, work, unit, netlist, alone):
    """The unit's netlist less its sub-blocks (a Yosys step): each instance of a sub-block
    module, or of a copy of it, becomes an instance of a black box named after its block,
    which make pnr reads as a macro from the block's abstract. The black boxes (ports only)
    go to a file of their own, as a macro's model would: in the netlist OpenROAD would link
    them as empty modules, not macros."""
    names = [n.lstrip("\\") for n in MODULE_RE.findall(netlist.read_text())]
    named = {module for _, _, module in SUB_BLOCKS}
    out, boxes = glue_paths(build, work, unit, alone)
    out.parent.mkdir(parents=True, exist_ok=True)
    script = [f"read_verilog {netlist}"]
    blocks = []
    for block, owner, module in SUB_BLOCKS:
        if owner != unit:
            continue
        if module not in names:
            fail(f"no module {module} in the netlist of {unit} for layout block {block}")
        blocks.append(block)
        script += [f"copy {module} {block}", f"blackbox {block}"]
        script += [f"chtype -map {m} {block}" for m in block_copies(module, names, named)]
    # hierarchy drops the sub-block modules and what only they instantiate
    script += [f"hierarchy -top {unit}", f"write_verilog -noattr {out}.tmp",
               f"write_verilog -noattr -blackboxes {boxes}"]
    ys = out.parent / f"{unit}_glue.ys"
    ys.write_text("\n".join(script) + "\n")
    log = out.parent / f"{unit}_glue.log"
    rc = subprocess.run([YOSYS, "-q", "-l", str(log), "-s", str(ys)],
                        stdout=subprocess.DEVNULL, stderr=subprocess.STDOUT).returncode
    tmp = Path(f"{out}.tmp")
    if rc != 0 or not tmp.exists():
        fail(f"glue netlist of {unit} not written (Yosys exit {rc}, {log})")
    name = f"{unit}_glue" if alone else f"stf_{build}_{unit}_glue"
    tmp.write_text(f"// {name}: {unit}'s netlist less its sub-blocks, {' '.join(blocks)} as "
                   f"black boxes ({boxes.name})\n" + tmp.read_text())
    tmp.replace(out)
    print(f"glue netlist of {unit}: {out}")


def top_netlist(text, units):
    """stf_top as synthesized with black boxes: drop the parameter lists of the unit
    instances (the unit netlists are elaborated already) and point each per-pipe
    instance at its pipe's netlist."""
    lines = text.splitlines(keepends=True)
    out = []
    i = 0
    while i < len(lines):
        m = re.match(r"^(\s*)(stf_\w+) #\($", lines[i].rstrip("\n"))
        if m and m.group(2) in units:
            pipe = None
            j = i + 1
            while not re.match(r"^\s*\) (\\\S+|\w+)\s+\($", lines[j].rstrip("\n")):
                p = re.match(r"^\s*\.PIPE\((\d+)'b([01]+)\)", lines[j])
                if p:
                    pipe = int(p.group(2), 2)
                j += 1
                if j >= len(lines):
                    fail(f"unterminated parameter list of {m.group(2)}")
            inst = re.match(r"^\s*\) (\\\S+|\w+)\s+\($", lines[j].rstrip("\n")).group(1)
            name = m.group(2) + ("" if m.group(2) not in PIPE_UNITS else f"_p{pipe}")
            out.append(f"{m.group(1)}{name} {inst} (\n")
            i = j + 1
            continue
        out.append(lines[i])
        i += 1
    return "".join(out)


def one_unit(build, work, top, pipe):
    nick, netlist, secs, peak, tail = run_flow(build, work, top, pipe, [])
    line = f"{nick:<28} {secs:>6} s {peak:>7} MB"
    (work / "units.txt").write_text(line + "\n")
    print(line)
    if netlist is None:
        fail(f"flow synthesis failed:\n{nick}:\n{tail}")
    out = work / f"{top}.v"
    out.write_text(netlist.read_text())
    print(f"netlist of {nick}: {out}")
    if top in GLUE_UNITS:
        write_glue(build, work, top, out, True)


def main():
    if len(sys.argv) not in (4, 5, 6):
        fail("usage: synth_units.py <build> <work dir> <jobs> [<unit> [<pipe>]]")
    build, work, jobs = sys.argv[1], Path(sys.argv[2]).resolve(), int(sys.argv[3])
    if len(sys.argv) > 4:
        top = sys.argv[4]
        if top not in PIPE_UNITS + UNITS:
            fail(f"{top} is not a unit")
        if (top in PIPE_UNITS) != (len(sys.argv) == 6):
            fail(f"{top}: a pipe is given for the per-pipe units only, and needed for them")
        work.mkdir(parents=True, exist_ok=True)
        one_unit(build, work, top, int(sys.argv[5]) if len(sys.argv) == 6 else None)
        return
    runs = [(u, None) for u in UNITS[:3]]
    runs += [(u, p) for u in PIPE_UNITS for p in range(NUM_PIPES)]
    runs += [(u, None) for u in UNITS[3:]] + [("stf_top", None)]
    only = os.environ.get("STF_SYN_ONLY", "").split()
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        results = list(pool.map(lambda r: (r,) + run_flow(build, work, *r, only), runs))
    table = []
    bad = []
    for (top, pipe), nick, netlist, secs, peak, tail in results:
        note = "  (netlist of an earlier run, Yosys step)" if tail == "reused" else ""
        table.append(f"{nick:<28} {secs:>6} s {peak:>7} MB{note}")
        if netlist is None:
            bad.append(f"{nick}:\n{tail}")
    (work / "units.txt").write_text("\n".join(table) + "\n")
    print("\n".join(table))
    if bad:
        fail("flow synthesis failed:\n" + "\n".join(bad))

    units = set(PIPE_UNITS + UNITS)
    parts = []
    defined = {}
    for (top, pipe), nick, netlist, *_ in results:
        text = netlist.read_text()
        if top == "stf_top":
            text = top_netlist(text, units)
        elif pipe is not None:
            text = rename_modules(text, f"_p{pipe}")
        for name in MODULE_RE.findall(text):
            if name in defined:
                fail(f"module {name} defined by {defined[name]} and {nick}")
            defined[name] = nick
        parts.append(f"// {nick}\n{text}")
    for u in units:
        names = [u] if u not in PIPE_UNITS else [f"{u}_p{p}" for p in range(NUM_PIPES)]
        for n in names:
            if n not in defined:
                fail(f"no netlist module {n}")
    out = work / f"stf_{build}.v"
    out.write_text("".join(parts))
    print(f"netlist of the whole design: {out}")
    write_sub_blocks(build, work, results)
    for (top, _), _, netlist, *_ in results:
        if top in GLUE_UNITS:
            write_glue(build, work, top, netlist, False)


if __name__ == "__main__":
    main()
