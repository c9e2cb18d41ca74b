Layout
======

``make pnr`` lays out the reduced build (4,096 cells) block by block with the stock
OpenROAD flow (OpenROAD-flow-scripts, ``$FLOW_HOME``, ASAP7), one flow run per block with
that module as top, from the netlist that ``make synth`` left for it.

Blocks
------

A block is one unit of the build, a per-pipe unit once per pipe (``stf_ing_p0``,
``stf_ing_p1``, ``stf_sch_p*``, ``stf_rd_p*``), as ``make synth`` synthesizes them.
Cells and macros from ``make synth BUILD=reduced`` (this tree, before placement):

=========== ======= ====== ========= ====================================
block       cells   macros port bits layout
=========== ======= ====== ========= ====================================
stf_lnk     17,322  68     3,296     macro block, 30 % utilization
stf_cng     35,014  0      4,655     pin-limited, 20 % (run, below)
stf_ing_p*  37,488  0      4,369     pin-limited, 30 %
stf_sch_p*  38,981  0      4,651     pin-limited, 22 %
stf_buf     75,423  64     4,522     over 40,000 cells: needs sub-blocks
stf_rd_p*   83,799  0      4,347     over 40,000 cells: needs sub-blocks
stf_adm     168,139 0      4,965     over 40,000 cells: needs sub-blocks
=========== ======= ====== ========= ====================================

stf_qm, stf_mcr, stf_csr and stf_fcm had not finished synthesis when these were read.

Units past about 40,000 cells take too long to route on this machine (about 30,000
cells route in an hour, 60,000 take 18 GB; stf_cng's 35,014 already ran out of memory in
detailed route, below); their sub-blocks (``stf_adm_pg``, ``stf_adm_q``, …) need their
own netlists first, which ``make synth`` does not write yet.

Running
-------

``make pnr [BUILD=reduced] [BLOCK="stf_cng stf_ing_p0"] [SYN_DIR=…] [PNR_STAGE=…]``
(``PNR_STAGE`` floorplan, pins, place, cts, grt or route stops after that stage; the
report then fails for the stages not run)

* ``syn/pnr_run.py`` starts one flow run per block (``build/pnr/<build>/<block>``,
  ``flow.log``) to the final report (``6_report``), on ``PNR_CORES`` threads (2) under an
  address-space cap of ``PNR_MEM_MB`` (8,000). A run starts with 6 GB free, a second one
  beside it (``PNR_JOBS``, 1) only while another cap's worth is free too. When free memory
  (``MemAvailable``) stays under 3 GB for 15 s the newest run is stopped and later resumed
  at its first unfinished step (up to six times); a block that finds no 6 GB free within an
  hour is not run and fails. A rerun of ``make pnr`` also resumes a block whose netlist is
  unchanged; remove ``build/pnr/<build>/<block>`` to start it afresh.
* ``syn/config.mk`` takes the block as ``STF_BLOCK`` and the build as ``STF_BUILD``; the
  flow skips synthesis and reads ``SYNTH_NETLIST_FILES``.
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
floorplan      square core, 2 um margin; utilization per block, 40 % by default
pins           M4 left and right, M5 top and bottom, one every two tracks (0.096 um, about
               41 slots per um of die side); none on an edge stretch that a macro's pin
               side faces within 30 um (``syn/pnr_pins.tcl``, after macro placement)
pin-limited    die sized for the port bits at about 80 % of the slots
macros         5 um halo (10 um channels: about 200 M5 and 270 M3 tracks across for the 138
               pins on a fakeram edge), rows 2 um short of the macros
clock tree     macro clock pins clustered (30 within 50 um) as the flops are; the balance
               of the macro and flop trees is not yet run on a macro block
repair         setup and hold margin 20 ps
routing        M2–M7 (the fakerams block M1–M4), clock from M4
============== ===========================================================================

Runs
----

``make pnr BUILD=reduced BLOCK=stf_cng SYN_DIR=<make synth BUILD=reduced of this
commit's RTL> PNR_MEM_MB=7000`` (2 threads), the only block run so far: stf_cng has the
fewest cells of the blocks without macros (stf_lnk has fewer cells but 68 macros, and its
RAM tiling is being changed). Slack in ps after each step (``make pnr-report``):

========= ====== ========= ======== ======== ======== ======== ===== =====
stage     cells  overflow  WC setup BC setup WC hold  BC hold  s     MB
========= ====== ========= ======== ======== ======== ======== ===== =====
floorplan 35,030           +242.2   +603.6   +98.0    +47.0    72    483
place     35,505           +17.2    +485.5   +102.7   +49.6    689   917
cts       35,805           +34.2    +496.6   +92.9    +40.4    259   850
grt       35,807 0         +27.4    +486.6   +95.1    +42.6    847   1,230
========= ====== ========= ======== ======== ======== ======== ===== =====

The run is of commit 809de10 (RTL tree 7747058fc574, config 979113987a22, netlist
7ca3bc53fbb9, as ``make pnr-report`` prints them); its floorplan, placement and clock
tree ran on the config of 593524c, which differed for this block only in an obsolete
``-balance_levels`` that this OpenROAD ignores. No total negative slack at any step. Die 144.8 × 144.8 um, core 19,758 um², 20.1 %
utilization, 4,655 pins in 5,868 slots; global route 9.1 % of the M2–M7 resources, no
overflow, 218,411 um of wire.

Detailed route (709 s, 6,767 MB peak) ran out of the 7,000 MB cap (``Error: out of
memory``) at 20 % of its first pass with no violation so far, growing about 1.9 GB per
10 % (4,740 MB at 10 %, 6,605 MB at 20 %); at that rate the pass needs about 20 GB, more
than this machine has free. So there is no detailed route, DRC count, routed-net count
or final timing yet, and ``make pnr`` fails. The run was also stopped twice by the memory
guard while other builds filled the machine (in CTS and in global route) and resumed; a
step's time is that of its finished attempt.

Of stf_cng's 4,655 port bits 4,229 reach no cell in its netlist (``PPL-0004``): 1,826 of
the 1,834 bits of ``i_cfg``, 2,368 of the 2,496 of ``i_q_head``, 19 of ``i_csr_req`` and 16
of ``i_q_ready``; the die is sized for those pins.

The worst setup path after global route runs from ``i_csr_req`` to ``o_csr_rsp``
through the block without a flop: it has the 40 % of the period left between the two
port budgets.

``make pnr BUILD=reduced BLOCK=stf_lnk PNR_STAGE=pins`` (same netlist source) took
stf_lnk through macro and pin placement only: 17,854 cells and 68 macros on a 362.9 um
die (30.1 %), WC setup +762.0 ps, BC hold +28.9 ps after the floorplan. The macro placer
left at least 9.98 um between macros and put the edge macros 7 um from the die edge with
their pins turned inward, so no edge stretch was excluded; 3,125 of the 3,298 pins then
lie within 30 um of a macro's back. Excluding every edge stretch behind a macro left
3,079 slots for 3,296 pins (``PPL-0024``); a 10 um halo left no room for the cells
(``MPL-0065``). Not placed, routed or timed further.
