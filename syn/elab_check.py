#!/usr/bin/env python3
"""Judge one elaboration: parse the check and latch reports and scan the flattened
netlist for undriven (x-driven) bits and for inferred memories over the synthesis flow's
limit. Any line it cannot classify is a failure."""
import re
import sys

out = sys.argv[1]
problems = []

# check report: every line must be one of these forms
check_ok = [
    re.compile(r"^$"),
    re.compile(r"^\d+(\.\d+)*\. Executing CHECK pass \(checking for obvious problems\)\.$"),
    re.compile(r"^Checking module \S+\.\.\.$"),
]
found = None
with open(f"{out}/check.log") as f:
    for line in f:
        line = line.rstrip("\n")
        m = re.match(r"^Found and reported (\d+) problems\.$", line)
        if m:
            found = int(m.group(1))
        elif not any(p.match(line) for p in check_ok):
            problems.append(f"check: {line}")
if found is None:
    problems.append("check: no summary line")
elif found:
    problems.append(f"check: {found} problems (loops, conflicting drivers, undriven used wires)")

# latch report: exactly one count line, which must be zero
counts = []
with open(f"{out}/latch.log") as f:
    for line in f:
        line = line.rstrip("\n")
        m = re.match(r"^(\d+) objects\.$", line)
        if m:
            counts.append(int(m.group(1)))
        elif line:
            problems.append(f"latch: unparsed line: {line}")
if len(counts) != 1:
    problems.append("latch: no count line")
elif counts[0]:
    problems.append(f"latch: {counts[0]} latch cells")

# netlist: slang drives a variable or net that nothing assigns with x, as a module-level
# connection to an x constant. x bits inside cells (don't-care mux inputs, out-of-range
# array reads, unclocked read ports) are not nets and are not counted.
undriven = []
# The flow refuses an inferred memory over SYNTH_MEMORY_MAX_BITS (its default, 4,096):
# larger arrays belong on macros behind the RAM wrappers
MEMORY_MAX_BITS = 4096
big_mems = []
in_cell = False
with open(f"{out}/stf_top.il") as f:
    for line in f:
        s = line.strip()
        if s.startswith("memory "):
            m = re.match(r"^memory .*\bwidth (\d+) .*\bsize (\d+) .*?(\S+)$", s)
            if not m:
                problems.append(f"netlist: unparsed memory line: {s[:160]}")
            elif int(m.group(1)) * int(m.group(2)) > MEMORY_MAX_BITS:
                big_mems.append(f"{m.group(3)} {m.group(2)} x {m.group(1)}")
        elif s.startswith("cell "):
            in_cell = True
        elif s == "end":
            in_cell = False
        elif not in_cell and s.startswith("connect "):
            rhs = s.split(None, 2)[2] if len(s.split(None, 2)) > 2 else ""
            if re.search(r"\d+'[01xz]*[xz]", rhs):
                undriven.append(s[:160])
if undriven:
    problems.append(f"netlist: {len(undriven)} nets with undriven bits, e.g.")
    problems.extend("  " + u for u in undriven[:20])

if big_mems:
    problems.append(f"netlist: {len(big_mems)} inferred memories over {MEMORY_MAX_BITS} bits:")
    problems.extend("  " + m for m in big_mems)

for p in problems:
    print(p)
print(f"elab {out}: {'FAIL' if problems else 'PASS'}")
sys.exit(1 if problems else 0)
