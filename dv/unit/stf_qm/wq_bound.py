#!/usr/bin/env python3
"""Worst level of one stf_qm node-bank write queue: exhaustive search over the enqueues
and bank reads the unit contracts allow, printing the worst level and the run that reaches it."""
import argparse

ap = argparse.ArgumentParser()
ap.add_argument("--depth", type=int, default=24, help="QM_WQ_DEPTH")
ap.add_argument("--near-free", type=int, default=16, help="QM_WQ_NEAR_FREE")
ap.add_argument("--uc-lag", type=int, default=7,
                help="o_near_full in cycle e - lag stops a unicast enqueue in e")
ap.add_argument("--cpy-lag", type=int, default=0, choices=(0, 1),
                help="o_near_full in cycle e - lag refuses a copy in e")
args = ap.parse_args()

near_level = args.depth - args.near_free  # near full (and drain ahead of reads) above this

# State at the start of a cycle: level (count_r), writes landing this cycle (staged last
# cycle), o_near_full of the last uc_lag cycles (oldest first).
# Per cycle: up to 2 unicast and 2 copy enqueues as allowed, each with one write to the
# bank (an enqueue to an empty queue writes none, so any number 0..2 is possible); one
# write drained, unless the level is at most near_level and a read takes the bank.
start = (0, 0, (False,) * args.uc_lag)
parent = {start: None}
frontier = [start]
worst, worst_state = 0, start
while frontier:
    nxt = []
    for state in frontier:
        level, landing, history = state
        near = level > near_level
        uc_ok = not history[0]
        cpy_ok = not (history[-1] if args.cpy_lag else near)
        for uc in range(3 if uc_ok else 1):
            for cpy in range(3 if cpy_ok else 1):
                for read in ((False, True) if level and not near else (False,)):
                    drained = 1 if level and not read else 0
                    new = (level - drained + landing, uc + cpy, history[1:] + (near,))
                    if new not in parent:
                        parent[new] = (state, uc, cpy, read)
                        nxt.append(new)
                        if new[0] > worst:
                            worst, worst_state = new[0], new
    frontier = nxt

run = []
state = worst_state
while parent[state] is not None:
    prev, uc, cpy, read = parent[state]
    run.append((prev, uc, cpy, read))
    state = prev
print("level  near  landing  read  unicast  copies")
for (level, landing, _), uc, cpy, read in reversed(run[:14]):
    print(f"{level:5d}  {int(level > near_level):4d}  {landing:7d}  {int(read):4d}  {uc:7d}  {cpy:6d}")
print(f"worst level {worst} of depth {args.depth} (near full above {near_level})")
raise SystemExit(0 if worst <= args.depth else 1)
