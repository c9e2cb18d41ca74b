#!/usr/bin/env python3
"""Draw the mutant lines once: list every line of logic of each unit, share the 30
mutants among the units by their number of such lines, and pick each unit's lines with
shuf, half from control lines and half from data lines.

Run once; its output, dv/mutants/drawn.txt, is committed and is never redrawn. The
new text and the test of each drawn line are chosen by hand in dv/mutants/mutants.tsv.

Line of logic: a code line of rtl/units/ outside the module header, the assertion
blocks (`ifndef SYNTHESIS) and comments, that is not a declaration, an instance
connection, a block keyword (begin, end, else, always_*, for, function) or a case label
alone. Control line: one that decides: an if or case condition, a ternary, a case label
with its statement, a Boolean expression (&&, ||, !, ==, !=, <, >, <=, >= as
comparisons), or an assignment to a handshake, state, enable or request signal (by its
name: valid, ready, state, _en, req, grant, pend, hold, done, sel, push, pop, admit,
drop, full, empty, sop, eop, ...).
Data line: every other line of logic. Generate conditions and system tasks are left out.
"""
import collections
import glob
import hashlib
import os
import re
import subprocess
import sys
import tempfile

TOTAL = 30
SEED = "stonefish-mutants"
UNITS = ["stf_ing", "stf_fcm", "stf_buf", "stf_lnk", "stf_adm", "stf_qm", "stf_mcr",
         "stf_sch", "stf_rd", "stf_cng", "stf_csr"]   # the units of the architecture

STRUCT = re.compile(r"^(end\w*|begin|else|else\s+begin|fork|join|generate|endgenerate|"
                    r"always_ff\b.*|always_comb\b.*|always_latch\b.*|initial\b.*|"
                    r"for\s*\(.*|function\b.*|task\b.*|return\b.*;|default\s*:\s*(begin)?|"
                    r"\)\s*;|\);|\(|\)|[)}\]]+\s*[,;]?|end\s*else(\s+begin)?|"
                    r"(unique\s+|priority\s+)?case\s*\(.*\)\s*$|\w+\s*:\s*begin|"
                    r"`\w+.*)$")
DECL = re.compile(r"^(input|output|inout|localparam|parameter|typedef|genvar|import|"
                  r"automatic|logic|wire|reg|int|integer|bit|byte)\b")
TYPED_DECL = re.compile(r"^[\w:]+(\s*\[[^\]]*\])*\s+\w+(\s*\[[^\]]*\])*(\s*,\s*\w+(\s*\[[^\]]*\])*)*\s*;$")
INST = re.compile(r"^(\.\w+\s*\(|\w+\s*#\s*\(|\)\s*\w+\s*\(|\w+\s+u_\w+\s*\()")
CTRL = re.compile(r"\bif\s*\(|\bcase\s*\(|\?|&&|\|\||!(?!=)|==|!=|(?<![<>=!])[<>](?![<>=])|"
                  r"^\s*[\w']+\s*(,\s*[\w']+)*\s*:\s*\w")

SYSTASK = re.compile(r"\$(error|fatal|warning|info|display)\b")
GEN_LABEL = re.compile(r"begin\s*:\s*g_\w+$")   # generate conditions: structure, not logic
CTRL_NAME = re.compile(r"(valid|vld|ready|rdy|_en$|_en_|^en_|state|busy|req|gnt|grant|pend|"
                       r"armed|stall|hold|done|sel|_v$|take|push|pop|ack|start|stop|xoff|"
                       r"xon|pause|storm|active|mode|_we$|_re$|_ren$|_wen$|admit|drop|full|empty|"
                       r"first|last|sop|eop|hit|mark|fire|_ok$|_ok_|bad)")


def unit_of(path):
    name = os.path.basename(path)[:-3]
    return max((u for u in UNITS if name == u or name.startswith(u + "_")), key=len)


def logic_lines(path):
    """(line number, text, 'control'|'data') of each line of logic of one file."""
    out, in_header, in_assert, in_block = [], False, False, False
    for n, raw in enumerate(open(path), 1):
        line = raw.rstrip("\n")
        code = line
        if in_block:
            if "*/" not in code:
                continue
            code, in_block = code.split("*/", 1)[1], False
        code = re.sub(r"/\*.*?\*/", "", code)
        if "/*" in code:
            code, in_block = code.split("/*", 1)[0], True
        code = code.split("//", 1)[0].strip()
        if re.match(r"^module\b", code):
            in_header = True
        if in_header:
            if re.search(r"\)\s*;\s*$", code) and not re.match(r"^(input|output|inout)\b", code):
                in_header = False
            continue
        if code.startswith("`ifndef SYNTHESIS"):
            in_assert = True
        if in_assert:
            in_assert = not code.startswith("`endif")
            continue
        if (not code or STRUCT.match(code) or DECL.match(code) or TYPED_DECL.match(code)
                or INST.match(code) or SYSTASK.search(code) or GEN_LABEL.search(code)):
            continue
        # An assignment's '<=' is not a comparison
        expr = re.sub(r"^[\w\[\]\.\:\+\-\*' ]+?<=", "=", code, count=1)
        target = re.match(r"^(assign\s+)?([\w\.]+)", code)
        ctrl = CTRL.search(expr) or (target and CTRL_NAME.search(target.group(2)) and
                                     re.search(r"<?=", code))
        out.append((n, line.strip(), "control" if ctrl else "data"))
    return out


def random_source(seed):
    """A file of pseudo-random bytes from the seed, for shuf --random-source."""
    f = tempfile.NamedTemporaryFile(delete=False)
    for i in range(4096):
        f.write(hashlib.sha256(f"{seed}:{i}".encode()).digest())
    f.close()
    return f.name


def shuf(lines, k, src):
    text = "".join(l + "\n" for l in lines)
    res = subprocess.run(["shuf", "-n", str(k), f"--random-source={src}"], input=text,
                         capture_output=True, text=True, check=True)
    return res.stdout.splitlines()


def main():
    root = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..")
    pool = collections.defaultdict(lambda: {"control": [], "data": []})
    for path in sorted(glob.glob(os.path.join(root, "rtl", "units", "*.sv"))):
        rel = os.path.relpath(path, root)
        for n, text, cls in logic_lines(path):
            pool[unit_of(path)][cls].append(f"{rel}:{n}\t{text}")
    sizes = {u: len(pool[u]["control"]) + len(pool[u]["data"]) for u in UNITS}
    total = sum(sizes.values())
    # Largest-remainder share of TOTAL by size
    share = {u: TOTAL * sizes[u] // total for u in UNITS}
    for u in sorted(UNITS, key=lambda u: -(TOTAL * sizes[u] % total))[:TOTAL - sum(share.values())]:
        share[u] += 1
    # Half control: each unit takes half its share of each class, the odd ones
    # alternate, largest unit first, so that the totals are TOTAL/2 each
    want, flip = {}, 0
    for u in sorted(UNITS, key=lambda u: -sizes[u]):
        c = share[u] // 2
        if share[u] % 2:
            c += 1 - flip
            flip ^= 1
        want[u] = {"control": c, "data": share[u] - c}
    src = random_source(SEED)
    out = [f"# Generated by dv/mutants/draw.py (shuf, random source from seed '{SEED}'),",
           "# run once; not redrawn. unit, class, file:line, text of the line drawn.",
           "# lines of logic per unit (control + data) and share:"]
    for u in UNITS:
        out.append(f"#   {u:8s} {len(pool[u]['control']):5d} + {len(pool[u]['data']):5d}"
                   f"  share {share[u]:2d} ({want[u]['control']} control, {want[u]['data']} data)")
    for u in UNITS:
        for cls in ("control", "data"):
            for pick in shuf(pool[u][cls], want[u][cls], src):
                out.append(f"{u}\t{cls}\t{pick}")
    os.unlink(src)
    if "--list" in sys.argv:
        for u in UNITS:
            for cls in ("control", "data"):
                for l in pool[u][cls]:
                    print(f"{u}\t{cls}\t{l}")
        return
    print("\n".join(out))


if __name__ == "__main__":
    main()
