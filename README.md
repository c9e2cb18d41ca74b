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
| `dv/` | top-level environment and tests (`tb/`, `env/`, `tests/`), unit testbenches (`unit/`), mutants (`mutants/`), coverage report (`coverage/`), gate-level benches (`gls/`) |
| `doc/` | `interface.rst` (ports and registers: the specification), `microarchitecture.rst` (unit contracts), `layout.rst` (synthesis, layout and gate-level notes), `design_review.rst`, `known_issues.rst` |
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
make pnr [BUILD=reduced] [BLOCK=stf_cng]             # layout, block by block
make pnr-sta [BUILD=reduced]         # each block's netlist under the block budgets, before layout
make gls [GLS_BUILD=reduced]         # gate-level smoke and reset runs on the make synth netlist
```

Tools: Verilator 5.052, slang 11, Yosys 0.69 with `read_slang`, eqy and SymbiYosys with
bitwuzla, OpenROAD-flow-scripts with ASAP7 (`$FLOW_HOME`), Icarus Verilog 13.0 (gate-level
reset run), Python 3, GNU make.

## Features

| feature | state |
|---|---|
| Two ingress pipes: one-beat skid register, SOP admission, a cell per beat with its link word, EOP checks (error, runt, giant, malformed sideband and `tkeep`), rollback of cells and tallies from a RAM ring | built, tested |
| Free-cell manager: per-bank free lists behind prefetch caches, 2 allocations and 4 frees a cycle, bank steering, ownership bitmap in a RAM per bank (read-modify-write), audit | built, tested; formal: proved (8 cells), bounded (32) |
| Cell buffer: single-port bank RAMs, per-bank read queues, bank schedule; a crossbar block and one block a data bank for layout | built, tested |
| SECDED on link, NEXT, INFO and free-list words; counts, first-error logs, error injector | built, tested |
| Buffer accounting (counters updated by one lane per event source, banked by pipe): queue MIN, shared pool with dynamic thresholds (alpha 1/64 … 8), LOSSLESS and HEADROOM pools, SHFREE from accounted cells with fixed lags, one drop reason per frame; reset pools that carry line-rate traffic in every build | built, tested |
| PFC: XOFF/XON per port and lossless class, pause mask by the head frame's TC | built, tested |
| Queue manager: 128 unicast + 32 multicast queues as linked lists, cached heads, posted node writes in one ring per enqueue source; a queue cut walks the cut queue back by PREV and releases each frame or ends each copy | built, tested; formal: bounded |
| Scheduler: strict priority over DWRR per port (the queue at each port's pointer evaluated), port calendar, credits; token-bucket shapers per queue and port | built, tested; formal: proved (pause), bounded (progress) |
| Cell reader: chain walk, ROB per pipe in a two-port RAM, egress stream, drain reads for disabled ports; whole frames and re-enable at a port disable as specified | built, tested |
| Multicast: replication two copies a cycle, suppression, refcounts of ended packets in 1R1W tables (the packet in replication in registers), whole-packet release, 16-context reclaim walker | built, tested; formal: proved |
| WRED and ECN: eight shared profiles and a profile index per queue, one LFSR per evaluation point, lossless frames marked only | built, tested |
| PFC watchdog: a storm timer per port and lossless TC, `WATCHDOG` drops, drain without credits, restore after the pause clears | built, tested |
| Registers (APB4), 64-bit statistics in counter RAMs with software preload and clear, PG state and watermarks, error logs, interrupts; C header `sw/stf_regs.h` | built, tested |
| Layout flow, block by block (`make pnr`), synthesis bottom-up (`make synth`) | built |

## Measured results

Default build unless named; a test's figures are from its run in `make test` (logs in
`build/logs/`). Gaps count cycles with the pipe's `tready` high.

| target | requirement | measured | make target |
|---|---|---|---|
| throughput, permutation of all 16 ports, 64 / 129 / 9,216 B / uniform 64 … 9,216 B | line rate, no drop | 25.00 Gb/s on every port while backlogged, except 24.98 on port 9 at 129 B; worst work gap 19 / 31 / 19 / 20 cycles (proposed bound 50); no drop | `make test`: `unicast_64`, `unicast_129`, `unicast_9216`, `unicast_all`, `perm_uniform` |
| throughput, balanced random full mesh, 64 / 129 / 9,216 B / uniform | line rate; drops only as the model predicts | 25.00 Gb/s on every port while backlogged, except 24.99 on port 12 at 64 B and 24.97 on port 8 at 129 B; worst gap 25 / 30 / 21 / 19; no drop | `make test`: `mesh_64`, `mesh_129`, `mesh_9216`, `mesh_uniform` |
| throughput, other builds | reported | reduced uniform 200.00 Gb/s (8 ports); mixed_a 9,216 B permutation 400.00 Gb/s from the reset configuration | `make test`: `unicast_*`, `mesh_*` on reduced, mixed_a, mixed_b |
| latency, idle port, last ingress beat to first egress beat | ≤ 40 cycles | 18 … 21 cycles | `make test`: `latency` (fails above 40) |
| pause bound | ≤ 50 counted cycles | worst 2 | `make test`: `pause_tc` |
| bad input, 10 % errored / truncated / runt / giant | good frames intact and in order, drop counts as the model, all cells free after the drain | met | `make test`: `bad_input`, `mesh_bad` |
| lossless incast 15-to-1, MAC at 25 Gb/s, peer stops 850 cycles after XOFF | no lossless drop, headroom ≤ 193 cells per port and class, lossy classes take the drops | 10 or more XOFF/XON cycles per PG (650,000 cycles, XOFF_TH 32): peak 86 cells (port 5, TC 4); 797 lossless frames sent, 797 delivered; the lossy TC took 10,286 `DT_LIMIT` drops; HR_USED peak 1,049 = model | `make test`: `incast_line_rate` |
| headroom, store-and-forward peer: a jumbo at XOFF, 850 cycles of 129 B frames, a jumbo finished after the stop | ≤ 193 cells, no drop | peak 156 cells = model, no drop | `make test`: `hr_two_jumbo` |
| PFC watchdog storm, a lossless queue paused forever | entry as specified, drained, other TCs served | entry cycle equal to the model's; 37 frames drained in 2,579 cycles; the port's lossy TCs 11.60 + 12.86 Gb/s meanwhile | `make test`: `watchdog_storm` |
| PFC watchdog under 15-to-1 incast | no lossless drop before the entry | storm entry and exit at the model's cycles; only `WATCHDOG` drops after the entry; pools as the model after the drain | `make test`: `watchdog_incast` |
| lossy TC during a watchdog drain of 480 cells | line rate | 25.00 Gb/s during and after the drain | `make test`: `wd_bringup_rate` |
| shaper refill, 100 Mb/s … 25 Gb/s buckets (unit testbench) | ≤ 0.1 % error above 100 Mb/s | within 0.0320 % of the rate asked (seeds 1, 2), every window bound held | `make test`: `unit stf_sch_shp` |
| shaped queues 1 / 5 / 12.5 Gb/s; shaped port 10 Gb/s | within a frame plus the refresh bound | 1.031 / 5.016 / 12.447 Gb/s (each within its bound); 9.947 Gb/s; SP/DWRR shares within 1,291 bytes | `make test`: `shaper_queue_rate`, `shaper_port_rate`, `shaper_sp_dwrr` |
| statistics at peak event rate (64 B on 16 ports, 10 % bad, two-copy multicast) | no event lost | every counter equal to the model's | `make test`: `counters_full_rate` |
| 64-bit counter read across the 2^32 carry | one snapshot | two carries read across under traffic (preloaded counters) | `make test`: `counter_read_atomic` |
| mutants: 30 one-line RTL faults across the eleven units, half in control logic (deliberate test bugs, each in a copy) | killed, or proved equivalent, at most two waived | 27 killed, each by its one test; `m03` proved equivalent by eqy; `m12`, `m15` waived as timing only within the stated bounds | `make mutants` |
| formal: free list, refcounts, queue order, scheduler at small sizes | proofs | free-list properties and their invariants proved (k-induction 2, 8 cells in 2 banks of 4 rows, and again with the banks' spill and fill levels at 1 so freed cells go through the RAM stacks; a cell allocated, freed and allocated again is covered at step 15, through a stack at step 21) and bounded on 32 cells (depth 15); refcounts and the stf_sch pause bound proved (k-induction, 8 and 6); stf_qm order bounded (depth 6), stf_sch progress (depth 50, bound 42) | `make formal` |
| coverage | 90 % of lines and branches, every cover point | 99.2 % of lines, 96.8 % of branches, 49 of 49 cover points (191 runs of `make test`'s pass, four builds and unit benches) | `make coverage` |
| soak, fresh seeds | clean | not rerun on this tree; before its block-budget registers and queue-cut walk: 10 of 10 on each of the four builds (seeds 210000 … 210009, plain bench) and mixed_a 29 of 30 (200000 … 200029; 200014 failed, and passes in `make test` now) | `make soak N=10 SOAK_BASE=210000 B=build_plain TB_COV=0`, `make soak N=30 BUILD=mixed_a SOAK_BASE=200000 B=build_plain TB_COV=0` |
| CI time, clean clone, empty `HOME`, cold compiler cache, 8 cores | ≤ 200 core-minutes | 269.1 core-minutes (over), 35 min 15 s wall, on a1b7b9d with a unit synthesis beside it for most of the run; lint, elab, formal (406 s) and mutants (27 killed, 1 proved, 2 waived) passed, `make test` 212 passed and failed on `mixed_b mc_node_limit` (listed known since), so `make coverage` did not start and was run on its data after: 99.2 % of lines, 96.8 % of branches, 49 of 49 points; not measured on an idle machine (steps: verification notes, CI time) | `.ci/run` (`make -j8 lint test elab mutants formal coverage`) |
| synthesis, default build, before placement | 425 MHz at WC; 1,000,000 standard cells | 1,245,974 standard cells (over) and 392 macros; WC setup +71.2 ps, 0 failing; BC setup +1,182.4 ps; hold +47.3 / −2.3 ps at WC / BC with an ideal clock, on the earlier top-level constraints (no minimum delay, reset not timed) and earlier RTL (before the last two trees' unit changes) | `make synth` |
| synthesis, reduced build, before placement | 425 MHz at WC; 530,000 standard cells | the RTL before this tree's block-budget registers and queue-cut walk: 587,783 standard cells (over) and 195 macros, on this tree's constraints (minimum delay 0, reset timed) WC setup +334.8 ps, 0 failing, BC setup +1,201.5 ps, hold −17.4 / −7.9 ps at WC / BC with an ideal clock (inputs into `stf_ing` and `stf_rd` flops and macro pins with no gate between); this tree's RTL: the units alone (`syn/synth_units.py`) as in Layout below, the whole design not synthesized | `make synth BUILD=reduced`, `make synth-timing BUILD=reduced` |
| layout, reduced build, block by block | every block clean: 0 unrouted, 0 DRC, no negative slack at WC and BC, with the block budgets on all ports | 7 of 37 blocks clean on this config; of the 31 blocks other than glue, 10 fail setup before layout under the block budgets and 2 are over a block's cells (`stf_qm_wq_info`, `stf_adm_q`) (Layout below); no glue block run | `make pnr BUILD=reduced`, `make pnr-report`, `make pnr-sta BUILD=reduced` |
| gate level, netlist of `make synth BUILD=reduced` of earlier RTL (590,017 cells, 195 macros, SHA-1 ecb8f4adc46b); not rerun on this tree's netlist | `smoke` passes; no unknown control output from reset | `gls-smoke` passes on the netlist under Verilator (each of its 70 cell kinds checked against the platform's model); `gls-reset` from X under Icarus: 0 unknown control outputs, `o_init_done` at cycle 1,025 (Layout, Gate-level simulation) | `make gls` |

Synthesis method, cells per unit against the area budgets, and the CI time by step are in
the layout notes (Synthesis) and the verification notes (CI time).

## Layout

`make pnr BUILD=reduced [BLOCK=…]` lays out the reduced build block by block (a unit, or a
layout sub-block or the glue of a unit that is cut); `make pnr-report` prints the table and
fails on an unrouted net, a DRC violation, negative slack at WC or BC, or a missing report.
A result holds while the block's config hash (the flow settings it resolves, the SDC and
hooks) and netlist hash (of `make synth BUILD=reduced`, source paths left out) are
unchanged. Each block's ports are budgeted 30 % for the driving block, 40 % for the
top-level route and 30 % for the receiving one (layout notes, Block budgets); `make
pnr-sta` times each block's netlist under them before layout. Latest state of the 37
blocks against this tree's netlists; each run's figures and command are in the layout
notes (Latest results, Runs):

| block | state on this tree | run | config | netlist |
|---|---|---|---|---|
| `stf_ing_p0` | fails setup before layout: −1,315.8 ps (its netlist of this tree's RTL, `syn/synth_units.py`) | – | 276355ecbb01 | e4a43f88d7ba |
| `stf_ing_p1` | fails setup before layout: −1,315.8 ps (its netlist of this tree's RTL) | – | c2698425ef36 | 66eafa39f8d9 |
| `stf_fcm` | fails setup before layout: −1,345.7 ps | – | 01ad5bd0bfa1 | f0cea6f6a019 |
| `stf_sch_p0` | fails setup before layout: −1,502.5 ps (its netlist of this tree's RTL; clean on the earlier budgets) | – | 40273c6f3002 | feda37ec1a2b |
| `stf_sch_p1` | fails setup before layout: −1,490.7 ps (its netlist of this tree's RTL; clean on the earlier budgets) | – | 5b5fab472c98 | 5c887c2042dc |
| `stf_rd_p0` | passes before layout: +76.3 ps (its netlist of this tree's RTL); not laid out | – | 9eb551a0c81a | e1f52b747a94 |
| `stf_rd_p1` | passes before layout: +70.4 ps (its netlist of this tree's RTL); not laid out | – | b27eed11f94b | 7fff60773d02 |
| `stf_cng` | passes before layout: +107.5 ps (its netlist of this tree's RTL); not laid out (clean on the earlier budgets) | – | 9546275ea173 | c73cb7a1a740 |
| `stf_buf_xbar` | passes before layout: +232.5 ps (its netlist of this tree's RTL); not laid out | – | 1644072f6f2f | 3bef70bf865f |
| `stf_buf_bank` | passes before layout (+227.9 ps); not run: detailed route about 14 GB | – | b0fcc22d091a | a6130cdd4efe |
| `stf_lnk_mem_link` | passes before layout: +89.3 ps (its netlist of this tree's RTL); not laid out (clean on the earlier budgets) | – | e571bf8697f9 | a91a9e1858ec |
| `stf_lnk_mem_next` | passes before layout: +415.8 ps (its netlist of this tree's RTL); not laid out (clean on the earlier budgets) | – | 96bfb2d4c667 | 1ddac17b7ac6 |
| `stf_lnk_mem_info_lo` | passes before layout: +238.9 ps (its netlist of this tree's RTL); not laid out | – | 2561d9828f90 | 697da2b1221e |
| `stf_lnk_mem_info_hi` | passes before layout: +313.7 ps (its netlist of this tree's RTL); not laid out | – | f70dc2ade955 | cd35b1b9fe19 |
| `stf_adm_q` | passes before layout: +66.5 ps (its netlist of this tree's RTL), but 41,536 cells, over a block's 40,000: not laid out | – | cfc083eaa3d8 | 1afa96f338d1 |
| `stf_adm_pg` | passes before layout: +62.7 ps (its netlist of this tree's RTL); not laid out | – | d5ce4c5af489 | 0634ad62430b |
| `stf_qm_cnt` | failed setup before layout on the netlist before the queue-cut walk: −2,430.8 ps; this tree's not timed | – | 8da29b582656 | cfd5688dcaf5 |
| `stf_qm_node_next` | failed setup before layout on the netlist before the queue-cut walk: −1,923.9 ps; this tree's not timed | – | 95e22754eaf0 | 7827d810d643 |
| `stf_qm_wq_info` | failed setup before layout on the netlist before the queue-cut walk: −1,449.7 ps; this tree's not timed, and 50,603 cells, over a block's 40,000 | – | 7179c3d71ea2 | c865282774c6 |
| `stf_qm_qstate0` | failed setup before layout on the netlist before the queue-cut walk: −1,451.5 ps; this tree's not timed | – | 0c97f9e6b08c | 660dbb04f308 |
| `stf_qm_qstate1` | failed setup before layout on the netlist before the queue-cut walk: −1,391.8 ps; this tree's not timed | – | 4e39b5de3ade | 6b7a7e6b14c4 |
| `stf_csr_ctr_eq0` | clean | 2026-12-21 | 3c10277427b3 | 8d81bb4fd58b |
| `stf_csr_ctr_fq0` | clean | 2026-12-21 | a431e4a2c76e | 82f8025a0c10 |
| `stf_csr_ctr_eq1` | clean | 2026-12-21 | 80176f2cebe9 | 08baea557736 |
| `stf_csr_ctr_fq1` | clean | 2026-12-21 | f02d2575dd3b | abd4f2a9e8d2 |
| `stf_csr_cq` | passes before layout: +86.6 ps (its netlist of this tree's RTL); not laid out (clean on the earlier budgets) | – | 9585625c891b | 4e7e49f5ab63 |
| `stf_csr_pfc` | passes before layout (+18.0 ps); global route clean, detailed route not run (clean on the earlier budgets) | 2026-12-21 | b7ca455ec637 | ea1febd96014 |
| `stf_csr_sweep` | passes before layout: +10.9 ps (its netlist of this tree's RTL); not laid out (clean on the earlier budgets) | – | 851e54c07751 | 03e338a2c906 |
| `stf_mcr_rc_tbl0` | clean | 2026-12-21 | 0cf19a310f7b | 2869fffc7b1f |
| `stf_mcr_rc_tbl1` | clean | 2026-12-21 | 7d0d89a8aa95 | 6cafdfc758c4 |
| `stf_mcr_out` | clean | 2026-12-21 | fc81d5322e93 | 2ffa42ec101d |
| `stf_buf_glue` | not run (no cells: the sub-blocks joined) | – | 5168a9f11c8c | a9020b967c42 |
| `stf_lnk_glue` | not run | – | ae20b16e9b8f | 506af964f9a1 |
| `stf_adm_glue` | not run | – | acdad189bcd3 | 24829f800598 |
| `stf_qm_glue` | not run | – | 550f03090597 | fae244407984 |
| `stf_csr_glue` | not run | – | d501d2d73d59 | 86c36dd0b1a9 |
| `stf_mcr_glue` | not run on these budgets (trials on the earlier ones and an earlier netlist) | – | 69e3d677ea6e | 226a69ecb6f6 |

Clean: 7 of 37. The netlist column is the hash of `make synth BUILD=reduced` of the RTL before this tree's block-budget registers and queue-cut walk, the one the clean runs were made from; the RTL of the clean blocks (`stf_csr_ctr`, `stf_mcr_rc`'s tables and `stf_mcr_out`) is unchanged here, and this tree's whole netlist was not made, so their hashes are not checked against it.

## Release status

Release 1.0 is not declared on this tree. It is to contain the features above in the four
builds, the register header, and the reduced build laid out block by block.

| check | state on this tree |
|---|---|
| `make lint`, `make test`, `make elab`, `make mutants`, `make formal`, `make coverage` | in `.ci/run` on a1b7b9d (the RTL and CI scripts of this tree): all passed but `make test`'s `mixed_b mc_node_limit`, now listed known; coverage, which follows `make test`, run on that run's data: passed |
| `make synth`, default build | measured on earlier RTL and the earlier constraints: 425 MHz met at WC before placement; area over (1,245,974 cells against 1,000,000); not rerun on this tree |
| `make synth BUILD=reduced` | runs; measured on the RTL before this tree's block-budget registers and queue-cut walk (425 MHz met at WC before placement, hold −17.4 / −7.9 ps before the clock tree, area over: 587,783 cells against 530,000); the whole design of this tree's RTL not synthesized |
| area budgets | open: four units and both totals over (layout notes, Synthesis) |
| `make pnr BUILD=reduced` | open: 7 of 37 blocks clean on this config; 10 fail setup before layout under the block budgets and 2 are over a block's cells (`stf_qm_wq_info`, `stf_adm_q`) (known issues); no glue block clean |
| `make gls` (outside CI) | passed on the reduced netlist ecb8f4adc46b of earlier RTL; not rerun on this tree |

Not run: `make pnr` of the default build; `make gls` of the default build; on this tree's
layout config, the blocks that fail setup before layout and the glue blocks. The failing
tests, missed targets and limits are listed in the known issues.

## Known issues

Open items, one line and a reason each, are listed in Known issues (`doc/` above).
