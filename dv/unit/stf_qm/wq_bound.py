#!/usr/bin/env python3
"""Worst level of one stf_qm write ring (one enqueue source, one node memory): exhaustive
search over the pushes and drains the unit contracts allow, printing the worst level and
the run that reaches it."""
import argparse

ap = argparse.ArgumentParser()
ap.add_argument("--depth", type=int, default=16, help="QM_WQ_DEPTH")
ap.add_argument("--near-free", type=int, default=10, help="QM_WQ_NEAR_FREE")
ap.add_argument("--uc-lag", type=int, default=7,
                help="o_near_full in cycle e - lag stops a unicast enqueue in e")
ap.add_argument("--copy", action="store_true",
                help="a copy ring: o_near_full in cycle e refuses the copy in e")
args = ap.parse_args()

near_level = args.depth - args.near_free  # near full (and drain ahead of reads) above this

# State at the start of a cycle: level (count_r), write landing this cycle (staged last
# cycle), o_near_full of the last uc_lag cycles (oldest first). o_near_full of a cycle is
# level > near_level of that cycle (registered from the last cycle's count_nxt); any other
# ring may hold it high too, so it may be high at any level.
# Per cycle: at most one enqueue of the source as allowed (an enqueue may write nothing);
# at most one drain, or none (the bank read or taken by another ring's head).
start = (0, 0, (False,) * args.uc_lag)
parent = {start: None}
frontier = [start]
worst, worst_state = 0, start
while frontier:
    nxt = []
    for state in frontier:
        level, landing, history = state
        for near in ((True,) if level > near_level else (False, True)):
            ok = not (near if args.copy else history[0])
            for push in ((0, 1) if ok else (0,)):
                for drain in ((0, 1) if level else (0,)):
                    new = (level - drain + landing, push, history[1:] + (near,))
                    if new not in parent:
                        parent[new] = (state, push, drain, near)
                        nxt.append(new)
                        if new[0] > worst:
                            worst, worst_state = new[0], new
    frontier = nxt

run = []
state = worst_state
while parent[state] is not None:
    prev, push, drain, near = parent[state]
    run.append((prev, push, drain, near))
    state = prev
print("level  near  landing  drain  enqueue")
for (level, landing, _), push, drain, near in reversed(run[:14]):
    print(f"{level:5d}  {int(near):4d}  {landing:7d}  {drain:5d}  {push:7d}")
kind = "copy" if args.copy else "unicast"
print(f"{kind} ring: worst level {worst} of depth {args.depth} (near full above {near_level})")
raise SystemExit(0 if worst <= args.depth else 1)
