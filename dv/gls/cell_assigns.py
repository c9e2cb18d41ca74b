#!/usr/bin/env python3
"""The netlist for the Verilator gate-level build: an assign per combinational cell output (the
gate primitives of the platform's model folded), a reg and an always block per flop; and an
Icarus bench that checks each rewritten cell kind against the platform's model."""
import re
import sys
from collections import Counter
from pathlib import Path

MODULE_RE = re.compile(r"^module\s+(\w+)\s*\(([^)]*)\);(.*?)^endmodule", re.M | re.S)
GATE_RE = re.compile(r"^\s*(and|or|not|buf)\s*\(([^)]*)\);", re.M)
PIN_NAME_RE = re.compile(r"\b[A-Z][A-Z0-9]*\b")
# Yosys writes a cell instance as "  TYPE NAME (", one ".PIN(net)" a line, then "  );"
INST_RE = re.compile(r"^  (\w+_ASAP7_75t_[RLS]\w*)\s+(\\\S+ |\S+)\s*\($")
CONN_RE = re.compile(r"^\s*\.(\w+)\((.*)\),?$")
OPS = {"and": " & ", "or": " | "}
# Rising-edge flops without set or reset: output pin and whether it is inverted (D, CLK on
# each). Any other cell stays an instance, which the Verilator build has no model for.
FLOPS = {"DFFHQx4_ASAP7_75t_R": ("Q", False), "DFFHQNx1_ASAP7_75t_R": ("QN", True),
         "DFFHQNx2_ASAP7_75t_R": ("QN", True), "DFFHQNx3_ASAP7_75t_R": ("QN", True)}


def fail(msg):
    sys.exit(f"cell_assigns: {msg}")


def decl(body, kind):
    return [pin.strip() for names in re.findall(rf"^\s*{kind}\s+([^;]*);", body, re.M)
            for pin in names.split(",")]


def fold(name, body):
    """Output pin -> expression over the input pins, from the Function section."""
    func = body.split("// Function", 1)[1].split("specify", 1)[0]
    drive = {}
    for gate, pins in GATE_RE.findall(func):
        out, *ins = [pin.strip() for pin in pins.split(",")]
        if out in drive:
            fail(f"{name}: {out} driven twice")
        drive[out] = (gate, ins)

    def expr(net, depth=0):
        if net not in drive:
            return net
        if depth > 50:
            fail(f"{name}: loop through {net}")
        gate, ins = drive[net]
        terms = [expr(i, depth + 1) for i in ins]
        if gate == "not":
            return f"~{terms[0]}" if terms[0] in ins else f"~({terms[0]})"
        if gate == "buf":
            return terms[0]
        return "(" + OPS[gate].join(terms) + ")"

    outs = decl(body, "output")
    for out in outs:
        if out not in drive:
            fail(f"{name}: output {out} has no driver")
    return {out: expr(out) for out in outs}, decl(body, "input")


def cell_functions(libs):
    cells = {}
    for lib in libs:
        for name, _, body in MODULE_RE.findall(Path(lib).read_text()):
            if "// Function" in body:
                cells[name] = fold(name, body)
    if not cells:
        fail("no cells in the libraries given")
    return cells


def rewrite(text, cells):
    """The netlist with the combinational cells as assigns, and the count of each kind."""
    lines = text.splitlines(keepends=True)
    out, done, kept = [], Counter(), Counter()
    i = 0
    while i < len(lines):
        head = INST_RE.match(lines[i].rstrip("\n"))
        if not head or (head.group(1) not in cells and head.group(1) not in FLOPS):
            if head:
                kept[head.group(1)] += 1
            out.append(lines[i])
            i += 1
            continue
        cell, inst = head.group(1), head.group(2).strip()
        funcs, ins = cells[cell] if cell in cells else ({FLOPS[cell][0]: None}, ["D", "CLK"])
        conns = {}
        i += 1
        while lines[i].strip() != ");":
            conn = CONN_RE.match(lines[i].rstrip("\n"))
            if not conn:
                fail(f"instance {inst} of {cell}: cannot read {lines[i].strip()!r}")
            conns[conn.group(1)] = conn.group(2)
            i += 1
        i += 1
        unknown = set(conns) - set(ins) - set(funcs)
        if unknown:
            fail(f"instance {inst} of {cell}: unknown pins {sorted(unknown)}")
        missing = [pin for pin in ins if not conns.get(pin, "").strip()]
        if missing:
            fail(f"instance {inst} of {cell}: inputs {missing} not connected")
        if cell in FLOPS:
            out += flop(cell, inst, conns)
            done[cell] += 1
            continue
        for pin, expr in funcs.items():
            net = conns.get(pin, "").strip()
            if not net:
                continue  # output left open
            # a space after each net: an escaped name ends at white space
            rhs = PIN_NAME_RE.sub(lambda ref: f"({conns[ref.group(0)]} )"
                                  if ref.group(0) in ins else ref.group(0), expr)
            out.append(f"  assign {conns[pin]} = {rhs};  // {cell} {inst}\n")
        done[cell] += 1
    return "".join(out), done, kept


def flop(cell, inst, conns):
    """A flop as a reg of its own (named after the instance) and an always block."""
    pin, invert = FLOPS[cell]
    reg = "\\" + inst.lstrip("\\") + "$q "
    data = f"~({conns['D']} )" if invert else conns["D"]
    lines = [f"  reg {reg};  // {cell} {inst}\n",
             f"  always @(posedge {conns['CLK']} ) {reg} <= {data};\n"]
    if conns.get(pin, "").strip():
        lines.append(f"  assign {conns[pin]} = {reg};\n")
    return lines


def check_bench(cells, names):
    """Icarus bench, platform model against rewrite: every 0/1/x input pattern of each
    combinational cell; each flop over FLOP_CYCLES clock edges with 0/1/x on D."""
    out = ["// The rewritten cells of cell_assigns.py against the platform's cell models",
           "// (written by dv/gls/cell_assigns.py).", "", "`timescale 1ns / 10ps",
           "module tb_cell_check;", "  integer errors = 0;", "  integer patterns = 0;",
           "  integer n;", "  integer k;", "  integer digit;", "  reg clk = 1'b0;", ""]
    runs = []

    def mismatch(name, pin, model, rewrite, inputs):
        return (f"if ({model} !== {rewrite}) begin errors = errors + 1; $display(\"CELL "
                f"MISMATCH {name}.{pin} inputs %b: model %b rewrite %b\", {inputs}, {model}, "
                f"{rewrite}); end")

    for idx, name in enumerate(names):
        if name in FLOPS:
            pin, invert = FLOPS[name]
            out += [f"  reg d{idx};", f"  reg q{idx}_r;", f"  wire q{idx};",
                    f"  {name} u{idx} (.D(d{idx}), .CLK(clk), .{pin}(q{idx}));",
                    f"  always @(posedge clk) q{idx}_r <= {'~' if invert else ''}d{idx};"]
            runs += [f"    for (n = 0; n < FLOP_CYCLES; n = n + 1) begin",
                     f"      d{idx} = (n % 7 == 3) ? 1'bx : $random(seed);",
                     f"      #1 clk = 1'b1;",
                     f"      #1 clk = 1'b0;",
                     f"      patterns = patterns + 1;",
                     f"      {mismatch(name, pin, f'q{idx}', f'q{idx}_r', f'd{idx}')}",
                     f"    end"]
            continue
        funcs, ins = cells[name]
        width = max(len(ins), 1)
        pins = [f".{pin}(in{idx}[{k}])" for k, pin in enumerate(ins)]
        pins += [f".{pin}(out{idx}_{pin})" for pin in funcs]
        out.append(f"  reg [{width - 1}:0] in{idx};")
        for pin, expr in funcs.items():
            rhs = PIN_NAME_RE.sub(lambda ref: f"in{idx}[{ins.index(ref.group(0))}]"
                                  if ref.group(0) in ins else ref.group(0), expr)
            out.append(f"  wire out{idx}_{pin};")
            out.append(f"  wire fold{idx}_{pin} = {rhs};")
        out.append(f"  {name} u{idx} ({', '.join(pins)});")
        checks = " ".join(mismatch(name, pin, f"out{idx}_{pin}", f"fold{idx}_{pin}", f"in{idx}")
                          for pin in funcs)
        runs += [f"    for (n = 0; n < {3 ** len(ins)}; n = n + 1) begin",
                 f"      digit = n;",
                 f"      for (k = 0; k < {len(ins)}; k = k + 1) begin",
                 f"        in{idx}[k] = (digit % 3 == 2) ? 1'bx : digit % 3;",
                 f"        digit = digit / 3;",
                 f"      end",
                 f"      #1 patterns = patterns + 1;",
                 f"      {checks}",
                 f"    end"]
    out += ["", "  localparam integer FLOP_CYCLES = 64;", "  integer seed = 1;", "",
            "  initial begin", *runs,
            f"    if (errors == 0 && patterns > 0) $display(\"CELL CHECK PASS {len(names)} "
            f"cells, %0d patterns\", patterns);",
            "    else $display(\"CELL CHECK FAIL %0d mismatches in %0d patterns\", errors, "
            "patterns);",
            "    $finish;", "  end", "endmodule", ""]
    return "\n".join(out)


def main():
    if len(sys.argv) < 5:
        fail("usage: cell_assigns.py <netlist> <out netlist> <out check bench> <cell library .v>...")
    netlist, out_net, out_bench, libs = sys.argv[1], sys.argv[2], sys.argv[3], sys.argv[4:]
    cells = cell_functions(libs)
    text, done, kept = rewrite(Path(netlist).read_text(), cells)
    if not done:
        fail(f"no combinational cells in {netlist}")
    Path(out_net).write_text(f"// {Path(netlist).name} with its cells as assigns and regs "
                             f"(written by dv/gls/cell_assigns.py)\n" + text)
    Path(out_bench).write_text(check_bench(cells, sorted(done)))
    flops = sum(count for cell, count in done.items() if cell in FLOPS)
    print(f"cell_assigns: {sum(done.values()) - flops} combinational cells as assigns, {flops} "
          f"flops as regs ({len(done)} kinds); cell instances kept: " +
          (", ".join(f"{count} {cell}" for cell, count in sorted(kept.items())) or "none"))


if __name__ == "__main__":
    main()
