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
| `rtl/` | `stf_top.sv`, `units/` (one folder of units), `common/` (package, RAM wrapper, SECDED, FIFO, arbiter), file lists `stf_<build>.f` |
| `dv/` | top-level environment and tests (`tb/`, `env/`, `tests/`), unit testbenches (`unit/`), mutants (`mutants/`: draw, table, runner, eqy proofs) |
| `doc/` | `interface.rst` (ports and registers), `microarchitecture.rst` (unit contracts), `design_review.rst`, `known_issues.rst` |
| `sw/stf_regs.h` | register header for software |
| `syn/` | elaboration check (Yosys with slang); OpenROAD flow config, SDC, slow-corner timing and synthesis report (`make synth`); black-box stubs of the ASAP7 macros |
| `formal/` | SymbiYosys harnesses of the free list and refcounts, run by `make formal` |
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
make sim TEST=unicast_all SEED=1     # the main simulation: default build, one test
make lint test elab mutants          # the checks CI runs on every landing (.ci/run adds -j)
make formal coverage                 # release checks, run before a release
```

Tools: Verilator 5.052, slang 11, Yosys 0.69 with `read_slang`, eqy and SymbiYosys with bitwuzla, Python 3, GNU make.
`.ci/run` (`make -j8 lint test elab mutants`) on a clean clone took 32 min 42 s on this 8-core machine with a synthesis run (2 jobs) beside it (147 tests on four builds and the unit testbenches, 30 mutants); in that run `incast_line_rate` passed the 900 s wall-clock limit of a test and failed, so the limit of `make test` is now 1,800 s (known issues). Not re-run after that change.

`make pnr` is to run the OpenROAD flow on ASAP7 at 4,096 cells (the reduced build); it is
not in the Makefile yet (see the known issues).

## Synthesis

`make synth [BUILD=reduced] [SYN_JOBS=3]` synthesizes bottom-up with the synthesis step
of the OpenROAD flow (OpenROAD-flow-scripts, `$FLOW_HOME`, Yosys with slang, ABC area
script, `syn/config.mk`) on ASAP7: each unit alone (`stf_ing`, `stf_sch`, `stf_rd` once
per pipe), then `stf_top` with the units as black boxes, then one netlist of the whole
design (`syn/synth_units.py`). OpenROAD's timer (OpenSTA) times that netlist at the slow
corner (`syn/sta.tcl`, `syn/constraints.sdc`: 2,353 ps, 30 % of the period for input and
output delays) as synthesized and again after `repair_design` (buffering and sizing for
slew, capacitance and fanout, no placement). `syn/synth_report.py` prints run time and
peak memory per unit, standard cells and area per unit, macros by type, worst and total
negative slack and the 20 worst paths; a missing or unparsed report fails it.
`make synth-timing` re-times an existing netlist; `SYN_ONLY="stf_adm"` reruns the units
named and reuses the other netlists. `make synth-unit UNIT=stf_csr [BUILD=reduced]
[PIPE=n]` runs one unit alone through the same step and times it with `syn/sta.tcl`
(`build/synth/<build>/unit/<unit>/report.txt`). RAMs over 4,096 bits are on fakeram macros
(tilings in `doc/microarchitecture.rst`).

Reduced build (4,096 cells, the `make pnr` build), `make synth BUILD=reduced` on the RTL
before the `stf_csr` and `stf_adm` reworks below: 1,749,872 standard cells, 211,963 µm² of standard cells, 242 macros
(255,375 µm²); the largest units `stf_qm` 470,581 cells (its 16 node write queues
290,000), `stf_adm` 278,344, `stf_csr` 232,060, `stf_mcr` 224,090. Slow corner:
**worst negative slack −798 ps** (as synthesized and after `repair_design`), total
−1,368,889 ps, 6,148 failing endpoints: `stf_csr` statistics read (APB address to the
mirror read, −798), `stf_adm` shared release sum (−540), `stf_qm` per-queue counters
and flags (−343 … −116), `stf_csr` mirror RAM read enable (−199), `stf_lnk` (−16); every
other unit meets 425 MHz. Run time 61 min 33 s for the flow synthesis (2 jobs; `stf_qm`
44 min, peak 3.0 GB) and 11 min 33 s for the timing.
`make synth BUILD=reduced` again after the `stf_csr` and `stf_adm` release-sum reworks
(before the `stf_adm_pg` rework below): worst negative slack −343.7 ps (as synthesized
and after `repair_design`), total −553,900 ps after repair; the 20 worst paths all run
from `stf_qm`'s queue-cut picker to its per-queue counters and flags (`o_q_ready`,
`ll_r`, `min_r`, `cells_r`, −343.7 … −310.9 ps); the flow synthesis took 49 min 54 s
(2 jobs, the machine shared with a CI run). The failing-endpoint count and the per-unit
report of that run were not read before this release.
In detail, the `stf_csr` statistics read is reworked; `make synth-unit UNIT=stf_csr
BUILD=reduced` times `stf_csr` alone at +671 ps worst slack, no failing endpoint (−798 ps
on the RTL before it); the whole design is not re-run. Likewise the `stf_adm` release and
per-PG sums: `make synth-unit UNIT=stf_adm BUILD=reduced` times `stf_adm` alone at
+379.5 ps, no failing endpoint (known issues).

Default build: `make synth` mapped every unit except `stf_adm` and `stf_qm` (1,787,831
standard cells in those twelve unit runs; `stf_fcm` 48 min and 4.7 GB, `stf_mcr` 23 min);
`stf_adm` and `stf_qm` did not finish within this release's time (`stf_adm` over 40 min
in ABC at 6.7 GB), so the default build has no whole-design netlist, slack or total
yet (known issues). A whole-design run without the bottom-up split stopped at 21 GB.

Not run: placement, routing, clock tree, hold and the fast corner. The timing is before
placement: ideal clock, no wire load, and the reset (one unbuffered net) is left out.

## Features

| feature | state |
|---|---|
| Two ingress pipes: skid FIFO, SOP admission, a cell per beat with its link word, EOP checks (error, runt, giant, malformed sideband and `tkeep`), rollback of cells and tallies | built, tested |
| Free-cell manager: per-bank free lists behind prefetch caches, 2 allocations and 4 frees a cycle, bank steering, ownership bitmap, audit | built, unit testbench |
| Cell buffer: single-port bank RAMs, per-bank read queues, bank schedule | built, tested |
| SECDED on link, NEXT, INFO and free-list words; counts, first-error logs, error injector | built, tested (single-bit in every memory, double-bit link word) |
| Buffer accounting: queue MIN (MIN-only frames stop at SHARED), shared pool with dynamic thresholds (alpha 1/64 … 8), LOSSLESS and HEADROOM pools with the bucket fixed per frame, SHFREE with fixed lags from accounted cells (MIN space, pool overruns, leaked cells, reclaim backlog), one drop reason per frame | built, tested (pool limits, headroom with a store-and-forward peer, leaks) |
| PFC: XOFF/XON per port and lossless class, pause mask by the head frame's TC | built, tested |
| Queue manager: 128 unicast + 32 multicast queues as linked lists, cached heads, posted node writes with forwarding | built, unit testbench |
| Scheduler: strict priority over DWRR per port, port calendar, credits | built, tested |
| Token-bucket shapers per queue and port: rate, burst, per-frame overhead, refresh wheel; eligibility and dequeue charge in the scheduler | built, unit testbench, top-level tests (`shaper_*` on default and mixed_b) |
| Cell reader: chain walk, ROB per pipe, egress stream, drain reads for disabled ports; a frame cut by a disable ends on a kept credit | built, tested |
| Multicast: replication two copies a cycle, suppression, refcounts, whole-packet release at a fixed lag after the last copy, 16-context reclaim walker | built, tested |
| WRED and ECN: per-queue profiles (min, max, slope, WRED/ECN enable), one LFSR per evaluation point, lossless frames marked only | built, unit testbench; top-level WRED test pending |
| PFC watchdog: storm timer per unicast queue on a prescaled tick, `WATCHDOG` drops at SOP, a drain context per pipe (no credit, no ROB slot, free cycles only), restore after the pause clears, entry and exit interrupts | built, tested against the model (`watchdog_storm`, `watchdog_restore`, `watchdog_zero_credit`, `watchdog_incast`; a port disable, `ENABLE` cleared, a map change and a queue cut in storm: `watchdog_port_disable`, `watchdog_enable_clear`, `watchdog_map_change`, `watchdog_cut`) and by directed tests (`wd_bringup`, `wd_bringup_rate`) |
| Registers (APB4), 64-bit statistics in counter RAMs (per queue, per port, PFC transitions), PG state and watermarks, error logs, interrupts; C header `sw/stf_regs.h` | built, tested (unit testbenches of stf_csr and its statistics; every per-queue and per-port counter against the model at the end of every top-level test) |

## Measured results

Simulation figures, default build unless named. Each names the make target and test that
measured it (`make test` runs them all; logs in `build/logs/`).

| target | requirement | measured | by |
|---|---|---|---|
| throughput, 64 B, all 16 ports, permutation | line rate, no drop | every port 25.00 Gb/s while backlogged, 0 starved cycles, worst gap 17 cycles (bound 50), no lag, no drop; window 399.97 Gb/s | `make test`: `unicast_64` |
| throughput, 129 B, permutation | line rate, no drop | every port 25.00 while backlogged, worst gap 20, no drop | `make test`: `unicast_129` |
| throughput, 9,216 B, permutation | line rate, no drop | every port 25.00 while backlogged, worst gap 16, no drop | `make test`: `unicast_9216` |
| throughput, uniform 64 … 9,216 B, permutation | line rate, no drop | every port 25.00 while backlogged, worst gap 18, no drop; window figure 24.74 is the sources' (lowest offers 24.70: burst slack lost waiting for the ingress bus) | `make test`: `unicast_all`, `perm_uniform` |
| throughput, balanced random full mesh, 64 / 129 / 9,216 B / uniform | line rate; drops only as the model predicts | every port 25.00 while backlogged except 24.99 on one port at 129 B (6 starved cycles, counted from 33 cycles of work in that run; the count now starts at the 40-cycle latency target, not re-run), worst gap 22 / 22 / 17 / 17 cycles (bound 50), lag never positive; no drop | `make test`: `mesh_64`, `mesh_129`, `mesh_9216`, `mesh_uniform` |
| throughput, all four builds | reported | every port 25.00 while backlogged in the permutation and mesh runs; mixed_a drops 9,216 B permutation frames DT_LIMIT at reset pools (known issues) | `make test`: `unicast_*`, `mesh_*` |
| throughput, uniform, reduced build (8 ports) | reported | 199.92 Gb/s, lowest port 24.94 | `make test`: `unicast_all` (reduced) |
| lossy TC of a port during a PFC watchdog drain of 480 cells on its TC 3 | line rate | 25.00 Gb/s during the drain (2,970 cycles) and after | `make test`: `wd_bringup_rate` |
| latency, idle port, last ingress beat to first egress beat | ≤ 40 cycles | 18 … 19 cycles | `make test`: `latency` |
| pause bound | ≤ 50 counted cycles | worst 2 | `make test`: `pause_tc` |
| bad input, 10 % errored / truncated / runt / giant | good frames intact and in order, drop counts equal the model's, all cells free after the drain | met | `make test`: `bad_input` |
| lossless incast 15-to-1, headroom ≤ 193 cells per port and class, no lossless drop | ≤ 193, no drop | MAC at 25 Gb/s, both lossless TCs, every source at full rate for at least 10 XOFF/XON cycles per PG (650,000 cycles, XOFF_TH 32): peak 105 cells (port 7, TC 3), HR_USED peak read 1,063 = model, no lossless drop (773 sent, 773 delivered), the lossy TC took 10,297 DT_LIMIT drops; port 25.00 Gb/s, worst gap 11 | `make test`: `incast_line_rate` |
| lossless incast, 200 cells a source | ≤ 193, no drop | peak 64 cells (port 5, TC 3), HR_USED peak read 213 = model, no lossless drop (incast MAC drains at 3× line rate) | `make test`: `incast_lossless` |
| headroom, one PG, store-and-forward peer: jumbo at XOFF, 850 cycles of 129 B frames, jumbo finished after the stop | ≤ 193, no drop | peak 156 cells, no drop | `make test`: `hr_two_jumbo` |
| shaper rate, 100 Mb/s … 25 Gb/s buckets (unit testbench, 300,000-cycle window) | ≤ 0.1 % error above 100 Mb/s | refill credited within 0.0156 % of the rate asked (seeds 1, 2); every window bound of the interface specification held | `make test`: `unit stf_sch_shp` |
| PFC watchdog storm: a lossless queue paused forever, traffic still arriving | entry as specified; drained; other TCs at line rate | entry cycle (from `o_irq`) equal to the model's; 44 frames drained (`DRAIN_WATCHDOG` as the model) in 2,259 cycles; the port's two lossy TCs 12.78 + 11.69 Gb/s during the drain | `make test`: `watchdog_storm` |
| PFC watchdog under 15-to-1 incast, egress paused forever | no lossless drop before DETECT, headroom ≤ 193 | no drop before the entry, peak headroom 81 cells (default, seed 76), 60 (mixed_b, seed 77); only `WATCHDOG` drops after (48, 35), 64 and 21 frames drained; counters as the model after the restore; free plus in use checked during the drain (up to 2,370 and 781 cells held by it) | `make test`: `watchdog_incast` |
| shaped queue rates, 1 / 5 / 12.5 Gb/s | within one frame plus the refresh bound | 0.993 / 5.037 / 12.56 Gb/s | `make test`: `shaper_queue_rate` |
| shaped port, 10 Gb/s | as above | 10.017 Gb/s; SP queue served, DWRR shares within 98 bytes | `make test`: `shaper_port_rate`, `shaper_sp_dwrr` |
| statistics at peak event rate: 64 B frames on 16 ports, 10 % bad, two-copy multicast | no counter event lost | every counter equal to the model's | `make test`: `counters_full_rate` |
| coverage of rtl/, all top-level tests merged | 90 % lines and branches, every cover point hit | 99.7 % lines, 97.5 % branches, 37 of 37 cover points, measured before the WRED, watchdog, shaper and statistics RTL; not re-run since | `make coverage` |
| mutants: 30 one-line RTL faults drawn across the eleven units, half in control logic | each killed by a test, or proved equivalent, at most two waived | 27 killed (each by its one test), 1 proved equivalent by eqy (`m03`), 2 waived as timing only within the stated bounds (`m12`, `m15`; known issues) | `make mutants` |
| formal, free list and refcounts at small sizes | proofs | refcounts proved (k-induction); free list bounded at depths 22 … 26 (see the known issues); last run before this release's RTL changes, not re-run since | `make formal` |
| 425 MHz, ASAP7 | no negative slack | not met: reduced build −343.7 ps worst, total −553,900 ps (after the `stf_csr` and `stf_adm` release-sum reworks, before the `stf_adm_pg` one; before placement), worst paths in `stf_qm`'s per-queue counters; −798 ps before those reworks (see Synthesis); default build not timed as a whole (`stf_adm`, `stf_qm` not mapped yet) | `make synth BUILD=reduced`, `make synth` |

## Known issues

See `doc/known_issues.rst`.
