Layout
======

``make pnr`` lays out the reduced build (4,096 cells) block by block with the stock
OpenROAD flow (OpenROAD-flow-scripts, ``$FLOW_HOME``, ASAP7), one flow run per block with
that module as top, from the netlist that ``make synth`` left for it.

Blocks
------

A block is one unit of the build, a per-pipe unit once per pipe (``stf_ing_p0``,
``stf_ing_p1``, ``stf_sch_p*``, ``stf_rd_p*``), as ``make synth`` synthesizes them.
Cells and macros from ``make synth BUILD=reduced`` (RTL tree bd1f075, before placement):

=========== ======= ====== ========= ==============================================
block       cells   macros port bits layout
=========== ======= ====== ========= ==============================================
stf_rd_p*   13,075  16     4,347     pin-limited, 40 %, pins on two layers
stf_cng     18,109  0      445       50 %, clean (below)
stf_ing_p*  29,008  1      4,369     pin-limited, 50 %, pins on two layers
stf_sch_p*  29,408  0      1,125     22 % (sized for the older 4,651 port bits)
stf_fcm     21,347  8      2,140     40 % (default), not run
stf_lnk     12,591  28     3,296     macro block, 30 %
stf_buf     75,359  64     4,522     over 40,000 cells: needs sub-blocks
stf_csr     105,384 26     5,014     over 40,000 cells: needs sub-blocks
stf_mcr     118,210 22     2,531     over 40,000 cells: needs sub-blocks
stf_adm     178,576 0      4,965     over 40,000 cells: needs sub-blocks
stf_qm      231,997 0      6,242     over 40,000 cells: needs sub-blocks
=========== ======= ====== ========= ==============================================

Units past about 40,000 cells take too long to route on this machine; their sub-blocks
(``stf_adm_pg``, ``stf_adm_q``, …) need their own netlists first, which ``make synth``
does not write yet.

The layout sub-blocks of ``stf_buf`` and ``stf_lnk`` (unit contracts, Layout blocks) are
blocks too. ``make synth`` cuts each one's netlist from its unit's (the module and what it
instantiates, top renamed to the RTL module name; ``syn/synth_units.py``, ``SUB_BLOCKS``)
and leaves the joined netlist as it was (same SHA-1 after the cut). ``stf_buf_bank`` is
``g_bank[0].g_slice[0]`` (the banks are the same module); ``stf_lnk_mem_<name>`` is the
instance ``u_<name>`` of ``stf_lnk_mem``. From ``make synth BUILD=reduced`` of this tree:

===================== ======= ====== ========= ===========================================
block                 cells   macros port bits layout
===================== ======= ====== ========= ===========================================
stf_buf_xbar          19,518  0      12,762    pin-limited: about 172 um a side with two
                                               pin layers; not run
stf_buf_bank          3,554   16     2,061     macro block, 40 % (default); not run
stf_lnk_mem_link      1,351   4      184       macro block, 40 % (default); not run
stf_lnk_mem_next      2,769   8      352       macro block, 40 % (default); not run
stf_lnk_mem_info_lo   3,708   8      504       macro block, 40 % (default); not run
stf_lnk_mem_info_hi   3,621   8      504       macro block, 40 % (default); not run
===================== ======= ====== ========= ===========================================

``stf_sch_p*`` is now sized by its cells at 50 % (it was 22 % for an older netlist's
4,651 port bits).

Running
-------

``make pnr [BUILD=reduced] [BLOCK="stf_cng stf_ing_p0"] [SYN_DIR=…] [PNR_STAGE=…]
[PNR_MEM_MB=…] [PNR_CORES=…] [PNR_MIN_FREE_MB=…]``
(``PNR_STAGE`` floorplan, pins, place, cts, grt or route stops after that stage; the
report then fails for the stages not run)

* ``syn/pnr_run.py`` starts one flow run per block (``build/pnr/<build>/<block>``,
  ``flow.log``) to the final report (``6_report``), on ``PNR_CORES`` threads (2) under an
  address-space cap of ``PNR_MEM_MB`` (8,000). When free memory (``MemAvailable``) stays
  under ``PNR_MIN_FREE_MB`` (3,000) for 15 s, the newest run is stopped and resumed later
  at its first unfinished step, up to six times (a stopped detailed route starts again
  from pin access). A run starts with twice that floor free, a second one beside it
  (``PNR_JOBS``, 1) only while another cap's worth is free too; a block that does not
  find that within an hour is not run and fails. A rerun of ``make pnr`` also resumes a
  block whose netlist is unchanged; remove ``build/pnr/<build>/<block>`` to start afresh.
* ``syn/config.mk`` takes the block as ``STF_BLOCK`` and the build as ``STF_BUILD``; the
  flow skips synthesis and reads ``SYNTH_NETLIST_FILES``.
* A run records, at its start, the commit, the RTL tree, the netlist's SHA-1 and a config
  hash of its block, which ``make pnr-report`` prints: one SHA-1 over the variables
  ``syn/config.mk`` exports, as the flow resolves them for that block (the repository
  path written as ``.``; the netlist and RTL sources left out, as they have hashes of
  their own), and over the SDCs and hook scripts. A setting for one block changes that
  block's hash only. Runs before this hash recorded one SHA-1 over the config files
  (below, Runs: the two for each such run).
* ``syn/pnr.sdc`` sources ``syn/constraints.sdc`` (one clock of 2,353 ps, 30 % of it for
  each port) and adds an input drive and an output load; a block's I/O budgets are the
  shared SDC's, so each side of a block-to-block wire has 30 % and the top-level route
  40 %. There are no timing exceptions.
* ``syn/pnr_corners.tcl`` writes the worst and total slack at WC and BC after the
  floorplan, detailed placement, CTS, global route and final report, and the nets without
  wires after detailed route.
* ``make pnr-report`` (run by ``make pnr``) prints one table (``syn/pnr_report.py``): a row
  per block and stage with cells, macros, pins, core area, utilization, global-route
  overflow or unrouted nets, DRC violations, setup WNS/TNS and hold WNS at both corners,
  run time and peak memory. It fails on a stage not reached, a missing or unparsed
  report, an unrouted net, a DRC violation, or negative setup or hold slack at either
  corner after the final report.

Settings
--------

============== ===========================================================================
floorplan      square core, 2 um margin; utilization per block, 40 % by default; a die no
               larger than its cells and port bits need (detailed-route memory, below);
               stf_lnk_mem_link 58 % on a core 1.4 times as high as wide (its four
               fakerams in a row)
pins           M4 left and right, M5 top and bottom, one every two tracks (0.096 um, about
               41 slots per um of die side); stf_rd and stf_ing add M6 and M7 (about 74
               slots per um); none on an edge stretch that a macro's pin side faces within
               30 um, 5 um on stf_rd (``syn/pnr_pins.tcl``, after macro placement)
macros         5 um halo (10 um channels: about 200 M5 and 270 M3 tracks across for the 138
               pins on a fakeram edge), 3 um on stf_rd's fakeregfiles (each of their 208
               pins has an M4 track of its own); rows 2 um short of the macros
clock tree     macro clock pins clustered (30 within 50 um) as the flops are, stf_fcm's 12
               in groups of up to 12 (30 crashed CTS: index out of range in
               ``SinkClustering::findBestMatching``); the balance of the macro and flop
               trees is not yet measured on a routed macro block
repair         setup and hold margin 20 ps
routing        M2–M7 (the fakerams block M1–M4), clock from M4
============== ===========================================================================

Detailed-route memory
---------------------

The first pass of detailed route makes a worker for each 7 × 7 gcell tile, runs them in
four checkerboard groups, and writes back and frees a group's workers only when the whole
group has run (``FlexDR::optimizationFlow``). Each worker keeps its nets, routes and check
shapes until then, power rails and vias included, so the first quarter of the pass takes
a quarter of the die's worth of workers at once, whatever the progress of routing. The
later groups mostly reuse that memory, but not all of it: on stf_rd_p0 the pass grew
again by 0.75 GB between 70 % and 80 % (violations 1,818 to 2,442) and then passed the
7 GB cap. The die, what lies on it and the violations it collects set the peak.

Measured growth in the first pass (resident MB at 10 %, 20 %, 30 % … of the workers, as
the router prints it):

==================================== ======= ======= ======= ======= =====================
run                                  start   10 %    20 %    30 %    later
==================================== ======= ======= ======= ======= =====================
gcd, 137.6 um die, 0.2 % used        450     662     1,311   1,401   1,810 at 60 %
gcd, same, power grid removed        114     328     410     329     (first group freed)
stf_cng, older netlist, 144.8 um die 1,436   4,740   6,605   –       out of the 7 GB cap
stf_rd_p0, 123.1 um die (below)      900     2,103   4,424   5,242   6,519 at 80 %; out of the cap
stf_cng, 68.6 um die (below)         787     1,884   3,164   3,483   4,385 at 100 %, 4,647 peak
==================================== ======= ======= ======= ======= =====================

The gcd rows are hand runs of ``detailed_route -droute_end_iter 1`` (2 threads) on the
flow's gcd example laid out on a 137.6 um die (``CORE_UTILIZATION=0.2``); the others are
``make pnr``. glibc's ``MALLOC_MMAP_THRESHOLD_`` and ``MALLOC_TRIM_THRESHOLD_`` left the gcd
growth as it was (881 / 1,460 MB at 10 / 20 % against 903 / 1,482, in the flow's own
step), and so did ``-output_maze`` (649 / 1,261 with it): the memory is held, not
fragmented. ``-droute_end_iter`` (``DETAILED_ROUTE_ARGS``) shortens only the later
passes. The thread count (``NUM_CORES``), the routing layers (M2–M7) and
``ROUTING_LAYER_ADJUSTMENT`` were not varied.

stf_cng's older die had been sized for 4,655 port bits, 4,229 of which reached no cell, at
20 % utilization: a quarter of that die held more than the 7 GB cap. Its netlist now has
445 port bits and the die is sized by its cells. The pin-limited blocks (stf_rd, stf_ing)
take pins on two layers a side, which halves the die their port bits need.

Gate-level simulation
---------------------

``make gls [GLS_BUILD=reduced] [GLS_SYN_DIR=…]`` (outside CI) simulates the joined netlist
that ``make synth`` left (``build/synth/<build>/stf_<build>.v``) with the platform's
standard-cell models (``$FLOW_HOME/platforms/asap7/verilog/stdcell``) and models of the
RAM macros (``dv/gls``); it fails when the netlist or a tool is missing.

* Macro models: ``dv/gls/macro_models.py`` writes one module per black-box stub of
  ``syn/macros`` (same name and pins as the netlist's macro instances, which the
  platform's ``fakeram*.v`` do not all have) on ``stf_gls_ram_sp`` (one port: read data
  the next cycle, held over writes and idle cycles) or ``stf_gls_ram_rf`` (fakeregfile:
  write mask, a read of the row written in the same cycle returns the old word), the
  behavior the synthesis views of the RAM wrappers assume. An unknown enable, write
  enable or address loses the array.
* ``gls-smoke``: the top-level bench (``tb_top``) and test ``GLS_TEST`` (``smoke``: unicast
  traffic on both pipes, six multicast frames, an errored and a runt frame; expected
  values from the reference model) under Verilator, the netlist in place of the RTL. The
  SEQ library is built on UDPs, which Verilator does not take: the flow's ``dff.v`` and
  ``dv/gls/asap7_dffhqx4.sv`` model the flops (the netlist uses ``DFFHQx4`` only).
* ``gls-reset``: ``dv/gls/tb_gls_reset.sv`` under Icarus, the whole SEQ library with its
  UDPs, so every flop and macro starts at X. Reset is held 16 cycles with idle inputs;
  every control output (``o_ig_tready``, ``o_eg_tvalid``, ``o_pfc_xoff``, ``o_pready``,
  ``o_pslverr``, ``o_init_done``, ``o_irq``) must be 0 or 1 from the last reset cycle
  on, ``o_init_done`` must rise within NC / NB + 200 cycles, and two APB reads after it
  (``ID``, ``STATUS``) must complete with known data, the ID value and the init bit.
  Timing checks and delays are off (zero-delay models).

Runs on this tree (``make synth BUILD=reduced SYN_JOBS=2``: 30 min 35 s, 2.75 GB peak,
601,751 cells, 195 macros; ``make gls`` with a machine shared by other builds):

=================== ============================================ ==========================
step                result                                       time, peak memory
=================== ============================================ ==========================
gls-reset           pass: 0 unknown samples from the last reset  iverilog 1,045 s, 6.75 GB
                    cycle to 1,129 cycles after it;              (machine short of memory;
                    ``o_init_done`` at cycle 1,025 (NC / NB =    118 s on the same netlist
                    1,024); ID and STATUS read as specified      earlier); vvp 415 s, 2.45 GB
gls-smoke           not finished: Verilator still verilating     35 min wall (18 min CPU),
                    the netlist, stopped to give the memory to   5.96 GB, no C++ yet
                    a layout run
=================== ============================================ ==========================

So ``make gls`` does not pass yet: ``gls-reset`` passes, ``gls-smoke`` has not run.
Verilator took about 15 KB a netlist cell on ``stf_ing_p0`` alone (0.33 GB for 17,682
cells), about 9 GB for the whole reduced netlist by that rate; its build does not fit
beside the other builds on this machine. Icarus needs 6.7 GB to elaborate the netlist.

Runs
----

stf_cng and stf_ing_p0 are clean; stf_rd_p0 is not (out of memory in detailed route).
stf_ing_p1, stf_sch_p*, stf_fcm and the macro blocks were not run.

stf_ing_p0, clean on its second attempt (``make pnr BUILD=reduced BLOCK=stf_ing_p0
PNR_JOBS=1 PNR_CORES=2 PNR_MEM_MB=11000 PNR_MIN_FREE_MB=1500``, run of 2026-12-20 13:15
UTC: commit 6784bbf454b8, RTL 2772ddea58ed, config 3ad03ed3efee, netlist c114826e8d1d, as
``make pnr-report`` prints them; the memory guard stopped it once in detailed route and
it resumed there). The first attempt, with a 7 GB cap, ran out of memory in detailed
route at 6.85 GB; this one peaked at 7.36 GB (7.54 GB in the flow log), its first pass
leaving 1,646 violations and the last none:

========== ====== ========= ======== ======== ======== ======== ===== =====
stf_ing_p0 cells  overflow  WC setup BC setup WC hold  BC hold  s     MB
========== ====== ========= ======== ======== ======== ======== ===== =====
floorplan  17,835           +518.2   +735.6   +91.6    +16.0    227   404
place      20,522           +433.1   +696.0   +96.9    +31.1    544   636
cts        21,103           +431.9   +695.5   +81.9    +26.1    210   617
grt        21,103 0         +412.7   +687.9   +87.7    +36.3    1,949 829
drt        –      0         –        –        –        –        2,933 7,360
final      21,103           +425.5   +702.9   +86.5    +23.9    150   941
========== ====== ========= ======== ======== ======== ======== ===== =====

Core 6,844 um² at 50.3 % (55.0 % after CTS), 4,369 pins on M4–M7, one macro; 0 DRC
violations, no unrouted net, no total negative slack at either corner.

Each run is
``make pnr BUILD=reduced BLOCK=<block> SYN_DIR=<make synth BUILD=reduced of RTL tree
bd1f075> PNR_MEM_MB=7000 PNR_CORES=2``; slack in ps, from ``make pnr-report``; at drt
the overflow column holds the unrouted nets:

========= ====== ========= ======== ======== ======== ======== ===== =====
stf_rd_p0 cells  overflow  WC setup BC setup WC hold  BC hold  s     MB
========= ====== ========= ======== ======== ======== ======== ===== =====
floorplan 14,167           +553.7   +896.7   +99.6    +43.0    228   391
place     20,903           +278.8   +788.4   +78.8    +19.8    307   648
cts       21,171           +574.4   +788.1   +86.2    +24.2    124   573
grt       21,173 0         +461.0   +808.1   +85.6    +20.1    550   910
drt       –      –         –        –        –        –        1,038 6,772
========= ====== ========= ======== ======== ======== ======== ===== =====

stf_rd_p0 (2026-12-20, RTL tree 743e56d12b0c, config 885ae7f5c9c3, netlist 181cc364c819
as the report prints them): die 123.1 × 123.1 um, core 14,146 um², 40.5 % utilization
(19.0 % cells, 16 fakeregfile_64x64); 4,347 pins in 8,684 slots on M4–M7; no total
negative slack at any step; global route 13.4 % of the M2–M7 resources, no overflow.
Detailed route ran out of the 7,000 MB cap (``Error: out of memory``, 6,935 MB peak) at
80–90 % of its first pass, with 2,442 violations counted at 80 %. Three earlier tries of
that step were stopped by the memory guard at 30–60 % of the pass while other builds
filled the machine (the last run used ``PNR_MIN_FREE_MB=1500``). The first attempt at
the block stopped at pin placement: its macros sit 9 um from the left and right edges
with their pins outward, and the 30 um keepout left 4,342 slots for 4,347 pins
(``PPL-0024``); the 5 um keepout of ``syn/config.mk`` is the fix.

========= ====== ========= ======== ======== ======== ======== ===== =====
stf_cng   cells  overflow  WC setup BC setup WC hold  BC hold  s     MB
========= ====== ========= ======== ======== ======== ======== ===== =====
floorplan 18,125           +354.6   +655.4   +98.0    +47.1    24    391
place     18,307           +192.2   +584.1   +101.8   +48.9    119   601
cts       18,476           +192.0   +583.9   +100.4   +46.2    46    516
grt       18,476 0         +163.8   +566.7   +97.4    +48.3    245   848
drt       –      0         –        –        –        –        1,255 4,989
final     18,476           +172.8   +586.4   +95.4    +46.4    62    817
========= ====== ========= ======== ======== ======== ======== ===== =====

stf_cng, clean (``make pnr BUILD=reduced BLOCK=stf_cng … PNR_MIN_FREE_MB=1500``, run of
2026-12-20 05:19 UTC: commit db9b0eb39f61, RTL tree 743e56d12b0c, config 885ae7f5c9c3,
netlist e27010c67b46, as ``make pnr-report`` prints them; 1,751 s, 4,989 MB peak): die
68.6 × 68.6 um, core 4,143 um², 50.3 % utilization, 445 pins in 2,692 slots; no total negative slack at any
step; global route 17.0 % of the M2–M7 resources, no overflow. Detailed route's first
pass peaked at 4,647 MB and left 3,559 violations, the second 339; the fourth pass left
none (0 DRC), and all 18,037 nets are routed. Final WC setup +172.8 ps, BC setup
+586.4 ps, hold +95.4 / +46.4 ps, no total negative slack at either corner.
That netlist is of RTL tree bd1f075. On this tree (a watchdog timer per port and lossless
TC), ``make pnr BUILD=reduced BLOCK=stf_cng PNR_MEM_MB=7000 PNR_CORES=2
PNR_MIN_FREE_MB=1500`` from this tree's ``make synth BUILD=reduced`` (run of 2026-12-20
05:52 UTC: RTL ea0ae7a428da, config 885ae7f5c9c3, netlist 4306952bd507) is clean too:
14,457 cells, 469 pins, core 3,224 um² at 51.4 %, 0 unrouted, 0 DRC, WC / BC setup
+172.6 / +574.4 ps, hold +94.9 / +46.5 ps, no total negative slack; 1,541 s, 4,260 MB
peak (detailed route).

The older stf_cng netlist (35,014 cells, 4,655 port bits, 144.8 um die at 20 %) reached
global route clean (WC setup +27.4 ps, hold +95.1 / +42.6 ps at WC / BC) and ran out of
the 7 GB cap at 20 % of detailed route's first pass (table above). stf_lnk was taken
through pin placement only, on an older netlist.
