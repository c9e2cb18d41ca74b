#!/usr/bin/env python3
"""Summary of one make synth run: standard cells and area per unit (from the hierarchical
netlist and the Liberty areas), macros by type, and the slow-corner timing of OpenSTA
(as synthesized, and after repair_design).
Usage: synth_report.py <build/synth/BUILD> <BUILD> [<unit>]; with a unit, the run of
make synth-unit (netlist <dir>/<unit>.v). Any missing or unparsed section fails."""
import gzip
import re
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from synth_units import SUB_BLOCKS, block_copies, glue_paths  # noqa: E402

MACRO_RE = re.compile(r"^fake(ram|regfile)")
BLOCK_CELLS, BLOCK_MACROS = 40000, 16  # layout block limits (microarchitecture)
INST_RE = re.compile(r"^\s*(\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(")
KEYWORDS = {"module", "input", "output", "inout", "wire", "reg", "assign", "endmodule"}


def fail(msg):
    print(f"synth_report: {msg}", file=sys.stderr)
    sys.exit(1)


def unescape(name):
    return name[1:] if name.startswith("\\") else name


def lib_areas(lib_files):
    areas = {}
    for lib in lib_files:
        opener = gzip.open if lib.endswith(".gz") else open
        cell = None
        with opener(lib, "rt") as f:
            for line in f:
                m = re.match(r"^\s*cell\s*\(\s*\"?([\w$]+)\"?\s*\)", line)
                if m:
                    cell = m.group(1)
                    continue
                m = re.match(r"^\s*area\s*:\s*([\d.]+)", line)
                if m and cell is not None and cell not in areas:
                    areas[cell] = float(m.group(1))
                    cell = None
    if not areas:
        fail("no cell areas in the Liberty files")
    return areas


def parse_netlist(path, top):
    """Module -> list of (type, instance) for every instance statement."""
    modules = {}
    cur = None
    with open(path) as f:
        for line in f:
            if line.startswith("module "):
                m = re.match(r"^module\s+(\\\S+|[\w$]+)", line)
                if not m:
                    fail(f"unparsed module line: {line.strip()}")
                cur = unescape(m.group(1))
                modules[cur] = []
            elif line.startswith("endmodule"):
                cur = None
            elif cur is not None:
                m = INST_RE.match(line)
                if m and m.group(1) not in KEYWORDS:
                    modules[cur].append((unescape(m.group(1)), unescape(m.group(2))))
    if top not in modules:
        fail(f"no module {top} in the netlist")
    return modules


def tally(modules, areas, mod, memo):
    """(standard cells, standard-cell area, {macro: count}, macro area) of a module."""
    if mod in memo:
        return memo[mod]
    cells, area, macros, marea = 0, 0.0, {}, 0.0
    for typ, _ in modules[mod]:
        if typ in modules:
            c, a, m, ma = tally(modules, areas, typ, memo)
            cells, area, marea = cells + c, area + a, marea + ma
            for k, v in m.items():
                macros[k] = macros.get(k, 0) + v
        elif typ in areas:
            if MACRO_RE.match(typ):
                macros[typ] = macros.get(typ, 0) + 1
                marea += areas[typ]
            else:
                cells += 1
                area += areas[typ]
        else:
            fail(f"cell type {typ} in {mod} is neither a module nor a Liberty cell")
    memo[mod] = (cells, area, macros, marea)
    return memo[mod]


def read_value(path, key):
    text = path.read_text() if path.exists() else fail(f"missing {path}")
    m = re.search(rf"^{key}(?: max)?\s+(-?[\d.]+(?:e[-+]?\d+)?)\s*$", text, re.M)
    if not m:
        fail(f"no '{key}' line in {path}")
    return float(m.group(1))


def unit_of(pin, top_insts, top):
    head = pin.replace("\\", "").split("/")[0]
    return head if head in top_insts else top


def main():
    if len(sys.argv) not in (3, 4):
        fail("usage: synth_report.py <synth dir> <build> [<unit>]")
    base = Path(sys.argv[1])
    timing = base / "timing"
    top = sys.argv[3] if len(sys.argv) == 4 else "stf_top"
    netlist = base / (f"{top}.v" if len(sys.argv) == 4 else f"stf_{sys.argv[2]}.v")
    target = "make synth-unit" if len(sys.argv) == 4 else "make synth"
    if not netlist.exists():
        fail(f"missing {netlist}")
    libs_file = timing / "libs"
    if not libs_file.exists():
        fail(f"missing {libs_file}")
    areas = lib_areas(libs_file.read_text().split())
    modules = parse_netlist(netlist, top)

    print(f"Synthesis of {top}, {sys.argv[2]} build ({netlist})")
    secs = []
    for name in ("synth_seconds", "timing_seconds"):
        path = timing / name
        if not path.exists():
            fail(f"missing {path}")
        secs.append(int(path.read_text().strip()))
    tot = sum(secs)
    print(f"{target} run time: {tot // 60} min {tot % 60} s (flow synthesis {secs[0]} s, "
          f"timing {secs[1]} s)\n")

    units_txt = base / "units.txt"
    if not units_txt.exists():
        fail(f"missing {units_txt}")
    print("flow synthesis per unit (run time, peak memory):")
    print(units_txt.read_text())

    memo = {}
    top_insts = {}
    rows = []
    top_cells, top_area, top_marea = 0, 0.0, 0.0
    for typ, inst in modules[top]:
        if typ in modules:
            top_insts[inst] = typ.split("$")[0]
            c, a, _, ma = tally(modules, areas, typ, memo)
            rows.append((inst, top_insts[inst], c, a, ma))
        elif typ in areas and MACRO_RE.match(typ):
            top_marea += areas[typ]
        elif typ in areas:
            top_cells += 1
            top_area += areas[typ]
        else:
            fail(f"unexpected cell {typ} {inst} at the top level")
    rows.append(("(top glue)", top, top_cells, top_area, top_marea))
    tot_c, tot_a, macros, tot_ma = tally(modules, areas, top, memo)

    print(f"{'instance':<22} {'unit':<10} {'std cells':>10} {'std area um2':>13} "
          f"{'macro area um2':>15}")
    for inst, unit, c, a, ma in sorted(rows, key=lambda r: -r[3]):
        print(f"{inst:<22} {unit:<10} {c:>10,} {a:>13,.1f} {ma:>15,.1f}")
    print(f"{'total':<22} {'':<10} {tot_c:>10,} {tot_a:>13,.1f} {tot_ma:>15,.1f}\n")

    if not macros and len(sys.argv) == 3:
        fail("no macros in the netlist")
    if macros:
        print(f"{'macro':<22} {'count':>6} {'area um2':>12}")
        for m in sorted(macros):
            print(f"{m:<22} {macros[m]:>6} {macros[m] * areas[m]:>12,.1f}")
        print(f"{'total':<22} {sum(macros.values()):>6} {tot_ma:>12,.1f}\n")
    else:
        print("macros: none in this unit\n")  # a unit without RAMs (stf_adm)

    print_blocks(modules, areas, memo, top, base, sys.argv[2])

    raw_wns = read_value(timing / "raw_wns.rpt", "worst slack")
    raw_tns = read_value(timing / "raw_tns.rpt", "tns")
    wns = read_value(timing / "wns.rpt", "worst slack")
    tns = read_value(timing / "tns.rpt", "tns")
    ends = timing / "failing_endpoints.rpt"
    if not ends.exists():
        fail(f"missing {ends}")
    fail_units = {}
    for line in ends.read_text().splitlines():
        if line.endswith("(VIOLATED)"):
            unit = unit_of(line.split()[0], top_insts, top)
            fail_units[unit] = fail_units.get(unit, 0) + 1
    n_fail = sum(fail_units.values())
    print("Slow corner (WC), 2,353 ps clock, before placement (no wire load), data pins only")
    print(f"as synthesized:      worst negative slack {min(raw_wns, 0.0):.1f} ps, "
          f"total {min(raw_tns, 0.0):.1f} ps")
    print(f"after repair_design: worst negative slack {min(wns, 0.0):.1f} ps, "
          f"total {min(tns, 0.0):.1f} ps, failing endpoints {n_fail}")
    print(f"worst slack {wns:.1f} ps")
    if fail_units:
        print("failing endpoints per unit: " +
              ", ".join(f"{u} {n}" for u, n in sorted(fail_units.items(), key=lambda r: -r[1])))
    else:
        print("failing endpoints per unit: none")

    corners_rpt = timing / "corners.rpt"
    if not corners_rpt.exists():
        fail(f"missing {corners_rpt}")
    corners = {}
    for line in corners_rpt.read_text().splitlines():
        m = re.match(r"^(WC|BC) setup_ws (\S+) setup_tns (\S+) hold_ws (\S+) hold_tns (\S+)$", line)
        if not m:
            fail(f"unparsed line in {corners_rpt}: {line}")
        corners[m.group(1)] = [float(v) for v in m.groups()[1:]]
    if set(corners) != {"WC", "BC"}:
        fail(f"{corners_rpt}: WC and BC rows expected")
    print("\nAfter repair_design, both corners (ideal clock: hold before the clock tree)")
    print(f"{'corner':<7} {'setup WNS ps':>13} {'setup TNS ps':>13} {'hold WNS ps':>12} "
          f"{'hold TNS ps':>12}")
    for corner in ("WC", "BC"):
        sw, st, hw, ht = corners[corner]
        print(f"{corner:<7} {sw:>13.1f} {st:>13.1f} {hw:>12.1f} {ht:>12.1f}")
    print()

    print("20 worst setup paths at WC")
    print_paths(timing / "worst20.rpt", wns, top_insts, top)

    hold_ends = timing / "hold_failing_bc.rpt"
    if not hold_ends.exists():
        fail(f"missing {hold_ends}")
    hold_units = {}
    for line in hold_ends.read_text().splitlines():
        if line.endswith("(VIOLATED)"):
            unit = unit_of(line.split()[0], top_insts, top)
            hold_units[unit] = hold_units.get(unit, 0) + 1
    print("\nhold at BC (ideal clock), failing endpoints per unit: " +
          (", ".join(f"{u} {n}" for u, n in sorted(hold_units.items(), key=lambda r: -r[1]))
           or "none"))
    print("20 worst hold paths at BC")
    print_paths(timing / "hold20_bc.rpt", corners["BC"][2], top_insts, top)


def glue_count(path, unit, areas):
    """(standard cells, macros, black boxes) of a glue netlist: the black boxes are the
    sub-blocks, instances of a block name."""
    if not path.exists():
        fail(f"missing glue netlist {path}")
    modules = parse_netlist(path, unit)
    blocks = {block for block, _, _ in SUB_BLOCKS}
    boxes = 0
    for mod in modules:
        for typ, _ in modules[mod]:
            boxes += typ in blocks
        modules[mod] = [(t, i) for t, i in modules[mod] if t not in blocks]
    cells, _, macros, _ = tally(modules, areas, unit, {})
    return cells, sum(macros.values()), boxes


def print_blocks(modules, areas, memo, top, base, build):
    """Layout blocks: each sub-block of SUB_BLOCKS (with the copies of its module that no
    other block names) and each unit's glue (the unit less its sub-blocks), against the
    block limits; a glue's own netlist must hold the same cells and macros."""
    units = [(typ, inst) for typ, inst in modules[top] if typ in modules]
    if top != "stf_top":
        units = [(top, top)]
    named = {module for _, _, module in SUB_BLOCKS}
    rows, glues = [], []
    for mod, inst in units:
        tree, todo = set(), [mod]
        while todo:
            name = todo.pop()
            tree.add(name)
            todo += [t for t, _ in modules[name] if t in modules and t not in tree]
        cells, _, macros, _ = tally(modules, areas, mod, memo)
        glue_cells, glue_macros, copies_all = cells, sum(macros.values()), 0
        for block, unit, module in SUB_BLOCKS:
            if unit != mod:
                continue
            if module not in modules:
                fail(f"no module {module} in the netlist for layout block {block}")
            copies = block_copies(module, tree, named)
            for copy in copies:
                c, _, m, _ = tally(modules, areas, copy, memo)
                glue_cells -= c
                glue_macros -= sum(m.values())
            copies_all += len(copies)
            c, _, m, _ = tally(modules, areas, module, memo)
            rows.append((block, module.split("$", 1)[1], c, sum(m.values()), len(copies)))
        if copies_all:
            rows.append((f"{mod}_glue", f"{inst} less its sub-blocks", glue_cells,
                         glue_macros, 1))
            path = glue_paths(build, base, mod, top != "stf_top")[0]
            got = glue_count(path, mod, areas)
            glues.append((f"{mod}_glue", path, got))
            if got != (glue_cells, glue_macros, copies_all):
                fail(f"glue netlist {path}: {got[0]:,} cells, {got[1]} macros, {got[2]} "
                     f"black boxes; {glue_cells:,}, {glue_macros} and {copies_all} expected")
        else:
            rows.append((mod, inst, cells, glue_macros, 1))
    print(f"Layout blocks (at most {BLOCK_CELLS:,} std cells and {BLOCK_MACROS} macros each)")
    print(f"{'block':<34} {'std cells':>10} {'macros':>6} {'copies':>6}  instance")
    for block, inst, c, m, n in rows:
        over = "  OVER" if c > BLOCK_CELLS or m > BLOCK_MACROS else ""
        print(f"{block:<34} {c:>10,} {m:>6} {n:>6}  {inst}{over}")
    for block, path, (c, m, n) in glues:
        print(f"{block} netlist: {c:,} std cells, {m} macros, {n} sub-blocks as black boxes "
              f"(as above): {path}")
    print()


def print_paths(worst, ws, top_insts, top):
    """Summary rows of report_checks: startpoint (cell) endpoint (cell) slack."""
    if not worst.exists():
        fail(f"missing {worst}")
    paths = []
    in_table = False
    for line in worst.read_text().splitlines():
        m = re.match(r"^(\S+) \([^)]*\)\s+(\S+) \([^)]*\)\s+(-?[\d.]+)$", line)
        if line.startswith("----"):
            in_table = True
        elif in_table and m:
            paths.append(m.groups())
        elif in_table and line.strip():
            fail(f"unparsed line in {worst}: {line}")
    if not paths and ws < 0:
        fail(f"no paths parsed from {worst}")
    print(f"{'slack ps':>9}  {'start unit':<16} {'end unit':<16} startpoint -> endpoint")
    for start, end, slack in paths[:20]:
        print(f"{float(slack):>9.1f}  {unit_of(start, top_insts, top):<16} "
              f"{unit_of(end, top_insts, top):<16} {start} -> {end}")


if __name__ == "__main__":
    main()
