# Stonefish-TM

A shared-buffer traffic manager IP in SystemVerilog: sixteen 25GbE ports in two pipes of
eight, 2 MiB of on-die buffer in 16,384 cells of 128 bytes, 128 unicast and 32 multicast
queues, two lossless classes with PFC, ECN marking, and multicast by reference count. One
clock, 425 MHz, ASAP7.

```
              APB4 ──► stf_csr ◄── events and counters from every unit; config to every unit

 ingress 0 ─► stf_ing[0] ─┐          ┌──────────── stf_fcm ◄──── frees (rd ×2, ing/mcr ×2)
 ingress 1 ─► stf_ing[1] ─┤ writes   │ pre-allocated cells
                          ▼          ▼
                      stf_buf: bank RAMs + bank schedule ◄── reads ── stf_rd[0] ─► egress 0
                          │ link word with every op                     stf_rd[1] ─► egress 1
                          ▼                                                ▲ jobs, grants
                      stf_lnk: cell link, node NEXT/INFO, SECDED ◄─ qm   stf_sch[0..1] ◄─ credits,
   SOP/cell/EOP ─► stf_adm ◄─ verdicts ─ stf_cng                               pause state
   EOP unicast ──► stf_qm ◄── copies ── stf_mcr ◄── EOP multicast
   o_pfc_xoff ◄── stf_adm
```

## Repository

| path | what |
|---|---|
| `rtl/` | `stf_top.sv`, `units/` (the units), `common/` (package, RAM wrappers, SECDED, FIFO, arbiter), file lists `stf_<build>.f` |
| `dv/` | top-level environment and tests (`tb/`, `env/`, `tests/`), unit testbenches (`unit/`), mutants (`mutants/`), coverage report (`coverage/`) |
| `doc/` | `interface.rst` (ports and registers: the specification), `microarchitecture.rst` (unit contracts), `layout.rst`, `design_review.rst`, `known_issues.rst` |
| `sw/stf_regs.h` | register header for software |
| `syn/` | elaboration check; OpenROAD flow config, SDC, synthesis, timing and layout scripts and reports; black-box stubs of the ASAP7 macros |
| `formal/` | SymbiYosys harnesses of the free list, the refcounts, queue order and the scheduler's pause and progress bounds |
| `lint/` | Verilator waivers, each with its reason |

## Builds

| build | ports per pipe | cells | queues per port | banks |
|---|---|---|---|---|
| default | 8 | 16,384 | 8 | 8 |
| reduced | 4 | 4,096 | 4 | 4 |
| mixed_a | 8 | 4,096 | 4 | 8 |
| mixed_b | 4 | 8,192 | 8 | 4 |

## Set-up

```
make sim TEST=unicast_all SEED=1     # one top-level test on the default build
make lint test elab mutants formal coverage   # the checks CI runs on every landing (.ci/run adds -j)
make soak N=20 [BUILD=reduced]       # fresh random seeds of the soak, printed
make synth [BUILD=reduced]           # synthesis and slow-corner timing of the whole design
make synth-unit UNIT=stf_qm BUILD=reduced [PIPE=0]   # one unit alone
make pnr [BUILD=reduced] [BLOCK=stf_cng]             # layout, block by block (doc/layout.rst)
```

Tools: Verilator 5.052, slang 11, Yosys 0.69 with `read_slang`, eqy and SymbiYosys with
bitwuzla, OpenROAD-flow-scripts with ASAP7 (`$FLOW_HOME`), Python 3, GNU make.

## Features

| feature | state |
|---|---|
| Two ingress pipes: one-beat skid register, SOP admission, a cell per beat with its link word, EOP checks (error, runt, giant, malformed sideband and `tkeep`), rollback of cells and tallies from a RAM ring | built, tested |
| Free-cell manager: per-bank free lists behind prefetch caches, 2 allocations and 4 frees a cycle, bank steering, ownership bitmap in a RAM per bank (read-modify-write), audit | built, unit testbench, formal (proved on 8 cells, bounded on 32) |
| Cell buffer: single-port bank RAMs, per-bank read queues, bank schedule; a crossbar block and one block a data bank for layout | built, tested |
| SECDED on link, NEXT, INFO and free-list words; counts, first-error logs, error injector | built, tested |
| Buffer accounting (counters updated by one lane per event source, banked by pipe): queue MIN, shared pool with dynamic thresholds (alpha 1/64 … 8), LOSSLESS and HEADROOM pools, SHFREE from accounted cells with fixed lags, one drop reason per frame; reset pools that carry line-rate traffic in every build | built, tested |
| PFC: XOFF/XON per port and lossless class, pause mask by the head frame's TC | built, tested |
| Queue manager: 128 unicast + 32 multicast queues as linked lists, cached heads, posted node writes in one ring per enqueue source | built, unit testbench, formal (order bounded) |
| Scheduler: strict priority over DWRR per port (the queue at each port's pointer evaluated), port calendar, credits; token-bucket shapers per queue and port | built, tested, formal (pause bound proved, progress bounded) |
| Cell reader: chain walk, ROB per pipe in a two-port RAM, egress stream, drain reads for disabled ports; whole frames and re-enable at a port disable as specified | built, tested |
| Multicast: replication two copies a cycle, suppression, refcounts of ended packets in 1R1W tables (the packet in replication in registers), whole-packet release, 16-context reclaim walker | built, tested, formal (refcounts proved) |
| WRED and ECN: eight shared profiles and a profile index per queue, one LFSR per evaluation point, lossless frames marked only | built, tested |
| PFC watchdog: a storm timer per port and lossless TC, `WATCHDOG` drops, drain without credits, restore after the pause clears | built, tested |
| Registers (APB4), 64-bit statistics in counter RAMs with software preload and clear, PG state and watermarks, error logs, interrupts; C header `sw/stf_regs.h` | built, tested |
| Layout flow, block by block (`make pnr`, `doc/layout.rst`) | built; six blocks clean, the others open |

## Measured results

Simulation, default build unless named; each figure is from the named test of `make test`
on this tree (logs in `build/logs/`). Gaps count cycles with the pipe's `tready` high.

| target | requirement | measured | by |
|---|---|---|---|
| throughput, permutation of all 16 ports, 64 / 129 / 9,216 B / uniform 64 … 9,216 B | line rate, no drop | 25.00 Gb/s on every port while backlogged; worst work gap 26 / 25 / 20 / 19 cycles (proposed bound 50); no drop | `unicast_64`, `unicast_129`, `unicast_9216`, `unicast_all`, `perm_uniform` |
| throughput, balanced random full mesh, 64 / 129 / 9,216 B / uniform | line rate; drops only as the model predicts | 25.00 Gb/s on every port while backlogged, except 24.99 on one port at 129 B; worst gap 32 / 21 / 19 / 18; no drop | `mesh_64`, `mesh_129`, `mesh_9216`, `mesh_uniform` |
| throughput, other builds | reported | reduced uniform 200.00 Gb/s (8 ports); mixed_a 9,216 B permutation 400.00 Gb/s from the reset configuration | `unicast_*`, `mesh_*` on reduced, mixed_a, mixed_b |
| latency, idle port, last ingress beat to first egress beat | ≤ 40 cycles | 17 … 20 cycles | `latency` |
| pause bound | ≤ 50 counted cycles | worst 2 | `pause_tc` |
| bad input, 10 % errored / truncated / runt / giant | good frames intact and in order, drop counts as the model, all cells free after the drain | met | `bad_input`, `mesh_bad` |
| lossless incast 15-to-1, MAC at 25 Gb/s, peer stops 850 cycles after XOFF | no lossless drop, headroom ≤ 193 cells per port and class, lossy classes take the drops | 10 or more XOFF/XON cycles per PG (650,000 cycles, XOFF_TH 32): peak 86 cells (port 5, TC 4); 797 lossless frames sent, 797 delivered; the lossy TC took 10,286 `DT_LIMIT` drops; HR_USED peak 1,049 = model | `incast_line_rate` |
| headroom, store-and-forward peer: a jumbo at XOFF, 850 cycles of 129 B frames, a jumbo finished after the stop | ≤ 193 cells, no drop | peak 156 cells = model, no drop | `hr_two_jumbo` |
| PFC watchdog storm, a lossless queue paused forever | entry as specified, drained, other TCs served | entry cycle equal to the model's; 37 frames drained in 2,231 cycles; the port's lossy TCs 11.60 + 12.86 Gb/s meanwhile | `watchdog_storm` |
| PFC watchdog under 15-to-1 incast | no lossless drop before the entry | storm entry and exit at the model's cycles; only `WATCHDOG` drops after the entry; pools as the model after the drain | `watchdog_incast` |
| lossy TC during a watchdog drain of 480 cells | line rate | 25.00 Gb/s during and after the drain | `wd_bringup_rate` |
| shaper refill, 100 Mb/s … 25 Gb/s buckets (unit testbench) | ≤ 0.1 % error above 100 Mb/s | within 0.0320 % of the rate asked (seeds 1, 2), every window bound held | `unit stf_sch_shp` |
| shaped queues 1 / 5 / 12.5 Gb/s; shaped port 10 Gb/s | within a frame plus the refresh bound | 1.031 / 5.016 / 12.447 Gb/s (each within its bound); 9.947 Gb/s; SP/DWRR shares within 1,291 bytes | `shaper_queue_rate`, `shaper_port_rate`, `shaper_sp_dwrr` |
| statistics at peak event rate (64 B on 16 ports, 10 % bad, two-copy multicast) | no event lost | every counter equal to the model's | `counters_full_rate` |
| 64-bit counter read across the 2^32 carry | one snapshot | two carries read across under traffic (preloaded counters) | `counter_read_atomic` |
| mutants: 30 one-line RTL faults across the eleven units, half in control logic (deliberate test bugs, each in a copy) | killed, or proved equivalent, at most two waived | 27 killed, each by its one test; `m03` proved equivalent by eqy; `m12`, `m15` waived as timing only within the stated bounds | `make mutants` |
| formal, free list, refcounts, queue order, scheduler at small sizes | proofs | free-list properties and their invariants proved (k-induction 2, 8 cells in 2 banks of 4 rows, and again with the banks' spill and fill levels at 1 so freed cells go through the RAM stacks; a cell allocated, freed and allocated again is covered at step 15, through a stack at step 21) and bounded on 32 cells (depth 15); refcounts and the stf_sch pause bound proved (k-induction, 8 and 6); stf_qm order bounded (depth 6), stf_sch progress (depth 50, bound 42); 349 s and 11.8 core-minutes inside `.ci/run` before the stack tasks, 13.4 core-minutes with them (3 jobs, outside `.ci/run`, at load 40 to 45) | `make formal` |
| coverage: 90 % of lines and branches, every cover point | met | 99.3 % of lines, 96.7 % of branches, 49 of 49 cover points (170 runs of `make test`'s pass, four builds and unit benches) | `make coverage` |
| soak, fresh seeds | clean | mixed_a: 29 of 30 plain (200000 … 200029; 200014 fails, listed in known issues); default, reduced, mixed_b: 20 of 20 each on the plain and the coverage benches (seeds 190000 … 190019), run before the model's open-admission change and not since | `make soak N=30 BUILD=mixed_a SOAK_BASE=200000 B=build_plain TB_COV=0`, `make soak N=20 SOAK_BASE=190000` (and with `B=build_plain TB_COV=0`) |

`.ci/run` (`make -j8 lint test elab mutants formal coverage`) on a clean clone of
2d5a1c0 (this tree before its last documentation commits), with an empty `HOME` and a
cold compiler cache, on this 8-core machine with a layout run beside it (detailed route,
three threads, 9.6 GB): every check passed; `make test` 191 passed, 0 failed, 4 listed
known failures; formal 749 s; mutants 27 killed, 1 proved, 2 waived, 0 survived; coverage
99.3 % of lines, 96.7 % of branches, 49 of 49 points; 49 min 50 s wall, **237.2
core-minutes** (user and system, `/usr/bin/time`; by `.ci/time_shell` and
`.ci/coretime.py`: test runs 97.5, mutants 75.0, bench builds 32.8, formal 15.4, unit
benches 10.1, elab 4.5, lint 1.9), over the 200 budget on the loaded machine (known
issues). Verilator builds compile the run-once code at `-O0` and the rest at `-O1`,
through ccache (`build/ccache`, installed by `.ci/run`). At `-O2` the default bench had
taken 25 core-minutes and was not done when it was stopped
(`make build/o2/dv/default/Vtb_top B=build/o2 COPT=-O2 VGROUPS=4 VJOBS=2`; the whole `-O1`
build, `VJOBS=2`, took 8.8, both under load); the `stf_qm` unit bench at `-O0` builds in
1.6 core-minutes against 2.6 but runs its eight tests in 2.5 against 0.3
(`make build/uq0/unit/stf_qm/Vtb B=build/uq0 COPT=-O0 COPT_SLOW=-Og VGROUPS=8 VJOBS=1` and
the same at `-O1`, then `dv/run_tests.py --only "unit stf_qm"` on each), so both stay at
`-O1`. Mutant copies join their generated files into 8 groups (`run_mutants.py --groups`)
behind a first copy of each binary that fills the cache: one by one, each compile loaded
the 127 MB precompiled header. Side by side under load (`run_mutants.py --only` on the
reduced bench's mutants, timed by `.ci/time_shell`), the eight reduced copies took 14.3
core-minutes in groups against 26.0 one by one (the first 3.9 against 7.8, the full
rebuilds of `m08` and `m25` 3.6 and 2.5 against 7.4 and 6.7, the five that reuse the cache
4.2 against 4.0); the first default copy (`--only m16`) took 4.6, against 8.9 for `m02`
one by one in a whole `.ci/run` of 01a1023 the same hour. The first copy of each top-level
bench and each copy whose fault adds or removes a model variable (a header every generated
file includes) build in full: `m02`, `m06`, `m08`, `m18`, `m25`; `m30`, one of the latter,
runs on the `stf_csr` unit bench now (its copy 0.2, the bench's first 0.6). These cuts
were measured alone; CI has not been run as a whole since.

## Synthesis and timing

`make synth [BUILD=reduced]` synthesizes bottom-up with the OpenROAD flow's synthesis step
(Yosys with slang, `syn/config.mk`, ASAP7): each unit alone, then `stf_top` with the units
as black boxes, then one netlist, timed by OpenSTA (`syn/sta.tcl`, `syn/constraints.sdc`:
2,353 ps, 30 % of the period for input and output delays) at WC and BC, as synthesized
and after `repair_design`; before placement (ideal clock, no wire load, reset left out).
`syn/synth_report.py` prints cells per unit, macros, failing endpoints per unit, both
corners, the 20 worst paths by unit, and run time and peak memory per step, and fails on
a missing section; the reports of the figures below are in `syn/reports/`. `make
synth-unit UNIT=… [PIPE=n]` runs one unit alone the same way. Both write each unit's glue
netlist (the unit with its layout sub-blocks as black boxes, for `make pnr`), whose cells
the report checks against the unit's (Layout, Glue blocks).

| `make synth` | std cells | macros | WC setup WNS | BC setup WNS | hold WNS WC / BC | run time, peak memory |
|---|---|---|---|---|---|---|
| `BUILD=default` | 1,232,407 | 392 | +43.0 ps, 0 failing | +1,182.4 ps | +47.3 / −2.3 ps | 95 min, 6.6 GB |
| `BUILD=reduced` | 580,533 | 195 | +319.9 ps, 0 failing | +1,205.8 ps | +47.3 / −2.3 ps | 67 min, 3.3 GB |

Figures after `repair_design`. Run time and peak memory are of the whole run from
scratch (3 and 2 jobs on a machine shared with other runs). The reduced cells and slacks
are of `make synth BUILD=reduced SYN_ONLY="stf_qm stf_adm stf_csr stf_mcr"` on this tree
(those four with their layout sub-blocks kept, 24 min and 3.3 GB; the other units'
netlists reused, their sources unchanged); the default ones of the rerun of `stf_mcr`
before the sub-blocks were kept (`BUILD=default` not rerun since). Default worst paths: `stf_qm`'s lossless-sum enqueue lane
(`stf_qm_llsum`), short of the +150 ps aim; reduced: `stf_adm`'s charge answer into
`stf_fcm`'s bank steering. Hold at BC with an ideal clock fails by 2.3 ps where a flop drives a
RAM macro's pins with no gate between (reduced: 2,048 of the 2,084 failing endpoints are
`stf_buf`'s read response into the two `stf_rd` ROB macros); the layout's hold repair
after the clock tree is where these close (known issues).

Cells per unit (the `make synth` runs above) against the area budgets:

| unit | reduced | budget | default | budget |
|---|---|---|---|---|
| `stf_qm` | 177,695 | 60,000 | 459,738 | 150,000 |
| `stf_adm` | 80,441 | 80,000 | 221,162 | 200,000 |
| `stf_csr` | 99,559 | 75,000 | 199,025 | 100,000 |
| `stf_sch` (a pipe) | 22,009 / 21,886 | 20,000 | 56,956 / 57,638 | 40,000 |
| `stf_fcm` | 21,869 | 30,000 | 46,022 | 70,000 |
| `stf_mcr` | 36,047 | 50,000 | 41,660 | 70,000 |
| `stf_buf` | 33,734 | 55,000 | 34,662 | 140,000 |
| `stf_cng` | 14,059 | 15,000 | 26,153 | 30,000 |
| `stf_rd` (a pipe) | 13,075 / 13,170 | 20,000 | 18,954 / 18,941 | 25,000 |
| `stf_ing` (a pipe) | 17,682 | 25,000 | 17,894 | 25,000 |
| `stf_lnk` | 11,625 | — | 15,708 | — |
| **total** | **580,533** | **530,000** | **1,232,407** | **1,000,000** |

## Layout

`make pnr [BUILD=reduced] [BLOCK=…]` lays out the reduced build (4,096 cells) block by block
with the stock OpenROAD flow from one config (`syn/config.mk`, `STF_BLOCK`) and one SDC, a
block being one unit, a layout sub-block of one (unit contracts, Layout blocks), or a
unit's glue (`<unit>_glue`: the unit less its sub-blocks, which it takes as macros from
the abstracts of their own runs), as `make synth` synthesizes it; `make pnr-report` prints
the table (`doc/layout.rst`; a glue is not clean while an abstract is not from a clean
final layout). Latest results, each on the sources named:

| block | date | sources | result |
|---|---|---|---|
| `stf_cng` | 2026-12-20 | RTL ea0ae7a428da (this tree), config 885ae7f5c9c3, netlist of `make synth BUILD=reduced` | clean: 0 unrouted, 0 DRC; WC / BC setup +172.6 / +574.4 ps, hold +94.9 / +46.5 ps; 14,457 cells, 469 pins, 51.4 % of 3,224 µm²; 1,541 s, 4,260 MB (`make pnr BUILD=reduced BLOCK=stf_cng`) |
| `stf_ing_p0` | 2026-12-20 | RTL 2772ddea58ed (`stf_ing` unchanged since), config 3ad03ed3efee, netlist c114826e8d1d of `make synth BUILD=reduced` | clean (second attempt): 0 unrouted, 0 DRC; WC / BC setup +425.5 / +702.9 ps, hold +86.5 / +23.9 ps; 21,103 cells, 4,369 pins, 55.0 % of 6,844 µm²; 6,013 s, 7,360 MB (`make pnr BUILD=reduced BLOCK=stf_ing_p0 PNR_MEM_MB=11000 PNR_MIN_FREE_MB=1500`) |
| `stf_rd_p0` | 2026-12-20 | RTL 743e56d12b0c (earlier sources, `stf_rd` unchanged since), config 885ae7f5c9c3 | global route clean (WC +461.0 ps, hold +85.6 / +20.1 ps); detailed route out of its 7 GB cap at 80–90 % of the first pass: fails |
| `stf_sch_p0` | 2026-12-20 | RTL 95a290513a71 (this tree), config a8469da166e6 (block hash 4d67cfaabef4), netlist 7a02ac6fb91c of `make synth-unit UNIT=stf_sch PIPE=0 BUILD=reduced` | clean: 0 unrouted, 0 DRC; WC / BC setup +62.8 / +520.5 ps, hold +97.8 / +25.3 ps; 23,970 cells, 1,125 pins, 52.6 % of 6,327 µm²; 6,947 s, 6,721 MB (`make pnr BUILD=reduced BLOCK=stf_sch_p0 PNR_MEM_MB=9000 PNR_MIN_FREE_MB=1500`) |
| `stf_lnk_mem_link` | 2026-12-20 | RTL 95a290513a71 (this tree), config 855a268304db, netlist 8168a83b0ed5 of `make synth BUILD=reduced` | clean (second attempt, core cut to its row of macros): 0 unrouted, 0 DRC; WC / BC setup +708.4 / +832.6 ps, hold +104.5 / +50.9 ps; 8,238 cells, 184 pins, 59.1 % of 23,663 µm²; 1,571 s, 4,366 MB (`make pnr BUILD=reduced BLOCK=stf_lnk_mem_link PNR_MEM_MB=8000 PNR_MIN_FREE_MB=1500`) |
| `stf_fcm` | 2026-12-20 | RTL 95a290513a71 (this tree), config dc3ac9af4044, netlist 6d8a7f8a12a6 of `make synth-unit UNIT=stf_fcm BUILD=reduced` | second attempt (the first crashed in CTS): global route clean, no overflow; WC / BC setup +24.8 / +661.2 ps, hold +78.2 / +20.0 ps; 31,150 cells, 2,140 pins, 41.0 % of 41,819 µm²; 1,879 s, 1,167 MB to global route (`make pnr BUILD=reduced BLOCK=stf_fcm PNR_STAGE=grt`); detailed route not run |
| `stf_sch_p1` | 2026-12-20 | RTL 95a290513a71 (this tree), config 0b50f4e1a326, netlist 733d6bac5af6 of `make synth BUILD=reduced` | clean: 0 unrouted, 0 DRC; WC / BC setup +57.1 / +496.6 ps, hold +94.2 / +26.8 ps; 23,852 cells, 1,125 pins, 52.7 % of 6,280 µm²; 6,000 s, 7,078 MB (`make pnr BUILD=reduced BLOCK=stf_sch_p1 PNR_MEM_MB=9000 PNR_MIN_FREE_MB=1500`, detailed route resumed from global route) |
| `stf_lnk_mem_next` | 2026-12-20 | RTL 95a290513a71 (this tree), config e6e9e3bb8a53, netlist 66371114d5a7 of `make synth BUILD=reduced` | clean (second run, core cut to two rows of four macros): 0 unrouted, 0 DRC; WC / BC setup +533.9 / +748.6 ps, hold +100.8 / +48.6 ps; 16,816 cells, 352 pins, 57.1 % of 49,029 µm²; 3,239 s, 9,852 MB (`make pnr BUILD=reduced BLOCK=stf_lnk_mem_next PNR_MEM_MB=11500 PNR_MIN_FREE_MB=1500`, detailed route resumed from global route) |
| `stf_lnk_mem_info_lo` | 2026-12-20 | RTL 95a290513a71 (this tree), config 704a83ee7f1d, netlist 5930e5ed5220 of `make synth BUILD=reduced` | second attempt (the first found no macro placement), core cut to two rows of four macros: global route clean, no overflow; WC / BC setup +179.9 / +541.0 ps, hold +103.3 / +50.8 ps; 18,119 cells, 504 pins, 57.1 % of 49,292 µm²; detailed route out of its 10 GB cap at 80–90 % of the first pass (9,683 MB; `make pnr BUILD=reduced BLOCK=stf_lnk_mem_info_lo PNR_MEM_MB=10000 PNR_MIN_FREE_MB=1500`): fails |
| `stf_lnk_mem_info_hi` | 2026-12-20 | RTL 95a290513a71 (this tree), config 59a8efb1929d, netlist 08232ab40b45 of `make synth BUILD=reduced` | core cut to two rows of four macros: global route clean, no overflow; WC / BC setup +337.9 / +637.1 ps, hold +75.2 / +42.3 ps; 17,711 cells, 504 pins, 57.1 % of 49,257 µm²; 404 s, 872 MB to global route (`make pnr BUILD=reduced BLOCK=stf_lnk_mem_info_hi PNR_STAGE=grt`); detailed route not run |
| `stf_buf_bank` | 2026-12-20 | RTL 95a290513a71 (this tree), config 4bd63cdfb72a, netlist 8e88f115614b of `make synth BUILD=reduced` | second attempt (the first crashed in CTS), core cut to four rows of four macros: global route clean, no overflow; WC / BC setup +27.0 / +602.9 ps, hold +247.0 / +121.6 ps; 28,079 cells, 2,061 pins, 57.2 % of 81,938 µm²; 4,005 s, 1,569 MB to global route (`make pnr BUILD=reduced BLOCK=stf_buf_bank PNR_STAGE=grt`); detailed route not run (about 14 GB by the estimate of Layout, Detailed-route memory) |
| `stf_mcr_rc_tbl0` | 2026-12-21 | RTL 95a290513a71 (this tree), config 674b622b1185, netlist c0d49ef31a5a of `make synth BUILD=reduced` | clean (second attempt: the first crashed in CTS), core cut to two rows of four macros: 0 unrouted, 0 DRC; WC / BC setup +947.5 / +1,218.4 ps, hold +136.3 / +66.1 ps; 4,349 cells, 49 pins, 32.0 % of 7,576 µm²; 2,155 s, 2,819 MB (`make pnr BUILD=reduced BLOCK=stf_mcr_rc_tbl0 PNR_MEM_MB=3500 PNR_MIN_FREE_MB=1500`, detailed route resumed from global route) |
| `stf_mcr_rc_tbl1` | 2026-12-21 | RTL 95a290513a71 (this tree), config 84e49fb54859, netlist 651cbaf3f68c of `make synth BUILD=reduced` | clean (second attempt: the first crashed in CTS), core cut to two rows of four macros: 0 unrouted, 0 DRC; WC / BC setup +947.5 / +1,218.4 ps, hold +136.3 / +66.1 ps; 4,349 cells, 49 pins, 32.0 % of 7,576 µm²; 1,942 s, 2,887 MB (`make pnr BUILD=reduced BLOCK=stf_mcr_rc_tbl1 PNR_MEM_MB=3500 PNR_MIN_FREE_MB=1500`, detailed route resumed from global route) |
| `stf_csr_ctr_eq0` | 2026-12-21 | RTL 95a290513a71 (this tree), config adfd25dced4f, netlist 3cb6d9909111 of `make synth BUILD=reduced` | clean: 0 unrouted, 0 DRC; WC / BC setup +907.4 / +1,417.8 ps, hold +68.3 / +18.6 ps; 7,216 cells, 397 pins, 35.3 % of 4,534 µm²; 2,007 s, 3,110 MB (`make pnr BUILD=reduced BLOCK=stf_csr_ctr_eq0 PNR_MEM_MB=3500 PNR_MIN_FREE_MB=1500`, detailed route resumed from global route) |
| `stf_mcr_glue` | 2026-12-21 | RTL 95a290513a71 (this tree), config 423fa2f60b88 (the abstracts' folder aside), glue netlist 4bacf87343ec (`make synth BUILD=reduced`'s stf_mcr before `u_out` was cut out: 35,543 cells, 13 macros, the two release tables as black boxes) | trials, not clean (Layout, Runs): on the tables' placement abstracts global route has no overflow (52,000 cells, 2,613 pins, 41.1 % of 79,046 µm², 1,847 MB), but their clock pin is the unbuffered clock net and the paths into them fail (WC setup −896.9 ps, BC hold −1,545.5 ps); on their global-route abstracts clean to CTS (48,238 cells, WC / BC setup +37.3 / +686.2 ps, hold +27.9 / +19.7 ps; global route not run); on the tables' clean final layouts the power grid fails (`PDN-0006`: the tables route on M7, where the glue's straps would reach their M6 pins) (`make pnr BUILD=reduced BLOCK=stf_mcr_glue PNR_STAGE=grt` / `=cts`) |

The config hash is the block's own since `make pnr` records one per block (`doc/layout.rst`,
Running; the table there maps the earlier runs' hashes). `stf_ing_p1` is not run: its
netlist differs from `stf_ing_p0`'s in one connection. `stf_rd_p1` is run to global route only
(clean: WC setup +448.3 ps, hold +93.5 / +21.5 ps, no overflow; config 98803cf322da,
netlist 926d15472ffa; `make pnr BUILD=reduced BLOCK=stf_rd_p1 PNR_STAGE=grt`).
`stf_buf_xbar` is not run yet.

## Gate-level simulation

`make gls` (outside CI) runs the joined netlist of `make synth BUILD=reduced` with the
platform's cell models and the RAM macro models of `dv/gls` (Layout, Gate-level
simulation), each build and run under an 8,000 MB address-space cap. On this tree's netlist
(580,533 cells, 195 macros, SHA-1 10d7ccb1779e; 2026-12-20) both parts pass
(`make gls GLS_SYN_DIR=… VJOBS=6`): `gls-smoke`, test `smoke` under Verilator on the
netlist with its cells rewritten as assigns and regs (each of its 70 cell kinds checked
against the platform's model), verilated in 448 s at 4.93 GB peak, compiled in 126 s
with 6 jobs (605 s of CPU) at 1.62 GB and ran in 44 s (about 380 cycles a second);
`gls-reset`, the Icarus bench from X on the netlist as synthesized, 0 unknown control
outputs through `o_init_done` at cycle 1,025 (iverilog 89 s, 6.51 GB; vvp 211 s,
2.35 GB).

## Release status

Release 1.0 is not declared. On this tree `make lint`, `make test`, `make elab`, `make
mutants`, `make formal` and `make coverage` pass (`.ci/run`, above), and `make synth`
meets 425 MHz at WC before placement on both builds (default not rerun since the layout
sub-blocks were kept). Still open: `make pnr` (six of the
reduced build's blocks clean; `stf_adm`, `stf_csr` and `stf_mcr` cut into layout
sub-blocks, not laid out yet; `stf_qm` cut too, its glue 14,698 cells in `make synth-unit
UNIT=stf_qm BUILD=reduced`), the area budgets of four units and both totals, the
CI core-time budget, and the failing tests and limits listed in `doc/known_issues.rst`.

## Known issues

See `doc/known_issues.rst`.
