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
| `dv/` | top-level environment and tests (`tb/`, `env/`, `tests/`), unit testbenches (`unit/`) |
| `doc/` | `interface.rst` (ports and registers), `microarchitecture.rst` (unit contracts), `design_review.rst`, `known_issues.rst` |
| `sw/stf_regs.h` | register header for software |
| `syn/` | elaboration check (Yosys with slang) |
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
make lint test elab                  # all checks, as CI runs them (.ci/run)
```

Tools: Verilator 5.052, slang 11, Yosys 0.69 with `read_slang`, Python 3, GNU make.

`make pnr` is to run the OpenROAD flow on ASAP7 at 4,096 cells (the reduced build); it is
not in the Makefile yet (see the known issues).

## Features

FEATURES_TABLE

## Measured results

RESULTS_TABLE

## Known issues

See `doc/known_issues.rst`.
